module kmap_fmap_copy_sva (
    clk,
    rst_n,
    prs_hlen_b0,
    prs_hlen_b1,
    prs_fmap_b0,
    prs_fmap_b1,
    dep_hlen_b0,
    dep_hlen_b1,
    dep_fmap_b0,
    dep_fmap_b1
);

  `include "kmap_defs.vh"
  `include "kmap_isa.vh"

  localparam int HLENS_W = N_HDR * HLEN_W;
  localparam int FMAP_W = N_CONT * FM_W;

  input logic clk;
  input logic rst_n;
  input logic [HLENS_W-1:0] prs_hlen_b0;
  input logic [HLENS_W-1:0] prs_hlen_b1;
  input logic [FMAP_W-1:0] prs_fmap_b0;
  input logic [FMAP_W-1:0] prs_fmap_b1;
  input logic [HLENS_W-1:0] dep_hlen_b0;
  input logic [HLENS_W-1:0] dep_hlen_b1;
  input logic [FMAP_W-1:0] dep_fmap_b0;
  input logic [FMAP_W-1:0] dep_fmap_b1;

  // Both copies load on the same edge, so they are compared in every cycle,
  // with or without a register write or program copy pending.
  a_fmap_b0 :
  assert property (@(posedge clk) disable iff (!rst_n) dep_fmap_b0 == prs_fmap_b0)
  else $error("deparser field map bank 0 differs from the parser's");
  a_fmap_b1 :
  assert property (@(posedge clk) disable iff (!rst_n) dep_fmap_b1 == prs_fmap_b1)
  else $error("deparser field map bank 1 differs from the parser's");
  a_hlen_b0 :
  assert property (@(posedge clk) disable iff (!rst_n) dep_hlen_b0 == prs_hlen_b0)
  else $error("deparser header lengths bank 0 differ from the parser's");
  a_hlen_b1 :
  assert property (@(posedge clk) disable iff (!rst_n) dep_hlen_b1 == prs_hlen_b1)
  else $error("deparser header lengths bank 1 differ from the parser's");

endmodule
