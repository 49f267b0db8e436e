module kmap_seq_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         slot_phase,
    input logic         slot_hold,
    input logic         seq_vld_c2,
    input logic         seq_run_c2,
    input logic         seq_xapply_c2,
    input logic [132:0] seq_md_c2,
    input logic         seq_run_c4,
    input logic         seq_xapply_c4,
    input logic         seq_vld_c6,
    input logic         seq_hit_c6,
    input logic         seq_ad_rd_c6,
    input logic         seq_ins_rd_c6,
    input logic         seq_vld_c8,
    input logic         seq_run_c8,
    input logic         seq_hit_c8
);

  `include "kmap_defs.vh"

  // a table applies only for a live packet that runs in this stage
  a_run_vld : assert property (@(posedge clk) disable iff (!rst_n) seq_run_c2 |-> seq_vld_c2);
  a_xapply_run : assert property (@(posedge clk) disable iff (!rst_n) seq_xapply_c2 |-> seq_run_c2);
  a_xapply_live :
  assert property (@(posedge clk) disable iff (!rst_n) seq_xapply_c2 |-> !seq_md_c2[MD_DROP]);
  a_xapply_c4 : assert property (@(posedge clk) disable iff (!rst_n) seq_xapply_c4 |-> seq_run_c4);

  // a hit reads its instruction, and action data only with it
  a_ins_hit : assert property (@(posedge clk) disable iff (!rst_n) seq_ins_rd_c6 == seq_hit_c6);
  a_hit_vld : assert property (@(posedge clk) disable iff (!rst_n) seq_hit_c6 |-> seq_vld_c6);
  a_ad_ins : assert property (@(posedge clk) disable iff (!rst_n) seq_ad_rd_c6 |-> seq_ins_rd_c6);
  a_hit_c8 : assert property (@(posedge clk) disable iff (!rst_n) seq_hit_c8 |-> seq_run_c8 && seq_vld_c8);

  // slot registers move together
  a_slot_regs :
  assert property (@(posedge clk) disable iff (!rst_n) !(slot_phase && !slot_hold) |=>
                   $stable(seq_vld_c2) && $stable(seq_xapply_c2) && $stable(seq_ins_rd_c6) &&
                   $stable(seq_ad_rd_c6) && $stable(seq_vld_c8) && $stable(seq_hit_c8));

endmodule
