module kmap_kx_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       kx_vld_c1,
    input logic [1:0] kx_sel0_c1,
    input logic [1:0] kx_sel1_c1
);

  // a polynomial other than the first
  c_poly_other :
  cover property (@(posedge clk) disable iff (!rst_n) kx_vld_c1 && (kx_sel0_c1 != 2'd0 || kx_sel1_c1 != 2'd0));

endmodule
