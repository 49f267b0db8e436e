module kmap_stage_sva (
    input logic          clk,
    input logic          rst_n,
    input logic          slot_phase,
    input logic          slot_hold,
    input logic          stg_vld_o,
    input logic [  31:0] stg_hv_o,
    input logic [ 132:0] stg_md_o,
    input logic [  10:0] stg_mem_en,
    input logic          em_tbl_ack,
    input logic          act_tbl_ack,
    input logic          stg_tbl_ack,
    input logic [ 767:0] stg_tbl_rdata,
    input logic          stg_tbl_sbe,
    input logic          stg_tbl_dbe,
    input logic          seq_ad_rd_c6,
    input logic          seq_ins_rd_c6,
    input logic          seq_vld_c8,
    input logic          seq_run_c8,
    input logic          seq_hit_c8,
    input logic          em_ad_dbe_c9
);

  logic [1:0] warm = 2'd0;

  // flops reset at the first edge, since rst_n is low from time zero without a falling edge
  always @(posedge clk) if (warm != 2'd3) warm <= warm + 2'd1;

  a_rst_mem_en :
  assert property (@(posedge clk) warm == 2'd3 && !rst_n |-> stg_mem_en == '0)
  else $error("memory enables %03h in reset", stg_mem_en);

  // memories and the stage boundary are frozen by the hold
  a_mem_hold : assert property (@(posedge clk) disable iff (!rst_n) slot_hold |-> stg_mem_en == '0);
  a_vld_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !(slot_phase && !slot_hold) |=>
                   $stable(stg_vld_o) && $stable(stg_hv_o) && $stable(stg_md_o));

  // table answers
  a_tbl_ack_one : assert property (@(posedge clk) disable iff (!rst_n) !(em_tbl_ack && act_tbl_ack));
  a_tbl_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !stg_tbl_ack |->
                   stg_tbl_rdata == '0 && !stg_tbl_sbe && !stg_tbl_dbe);
  a_tbl_err_one : assert property (@(posedge clk) disable iff (!rst_n) !(stg_tbl_sbe && stg_tbl_dbe));

  // action reads belong to a hit
  a_ad_with_ins : assert property (@(posedge clk) disable iff (!rst_n) seq_ad_rd_c6 |-> seq_ins_rd_c6);
  a_run_vld : assert property (@(posedge clk) disable iff (!rst_n) seq_run_c8 |-> seq_vld_c8);
  a_hit_run : assert property (@(posedge clk) disable iff (!rst_n) seq_hit_c8 |-> seq_run_c8);
  a_ad_dbe_hit :
  assert property (@(posedge clk) disable iff (!rst_n) slot_phase && em_ad_dbe_c9 |-> seq_vld_c8 && seq_hit_c8);

endmodule
