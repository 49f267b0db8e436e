module kmap_dep_obuf_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       slot_hold,
    input logic       buf_wr,
    input logic [1:0] buf_count,
    input logic [1:0] dep_last_c11
);

  // output lengths and the hold of a full buffer
  c_out_three_beats :
  cover property (@(posedge clk) disable iff (!rst_n) buf_wr && dep_last_c11 == 2'd2);
  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) slot_hold);

endmodule
