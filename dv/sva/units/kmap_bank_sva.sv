module kmap_bank_sva #(
    parameter string BANK = "bank",
    parameter int    W    = 1
) (
    input logic         clk,
    input logic         rst_n,
    input logic         bank_en,
    input logic [W-1:0] bank_q
);

  // a register of a closed bank keeps its value
  a_closed_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_en |=> $stable(bank_q))
  else $error("%s: register changed while its enable was low", BANK);

endmodule
