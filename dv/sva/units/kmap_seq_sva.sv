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
    input logic         seq_hit_c8,
    input logic [  2:0] stg_id,
    input logic         stg_vld_i,
    input logic [132:0] stg_md_i,
    input logic [ 27:0] stg_epochs_i,
    input logic [ 27:0] stg_reaches_i,
    input logic         seq_active_c0,
    input logic         seq_look_c0,
    input logic [ 27:0] seq_look_group_c0,
    input logic [  3:0] seq_slot_en,
    input logic         seq_match_en,
    input logic         seq_imem_en,
    input logic [  1:0] seq_cond_c1,
    input logic [ 10:0] seq_hash_idx0_c4,
    input logic [ 43:0] seq_cont_idx_c5,
    input logic [132:0] seq_md_c4,
    input logic [132:0] seq_md_c6,
    input logic         seq_vld_c4,
    input logic         seq_epoch_c6,
    input logic [  3:0] seq_rmw_req_c6,
    input logic [  3:0] seq_ntbl_c6,
    input logic [  4:0] seq_instr_c6,
    input logic [ 10:0] seq_ad_ptr_c6,
    input logic         seq_ad_tern_c6
);

  `include "kmap_defs.vh"

  // The epoch and reach copies of the stage boundary load with the metadata
  // and have no reset, as it has none, so both are compared from the first
  // header that enters the boundary register after reset.
  logic loaded_q;
  logic reach;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) loaded_q <= 1'b0;
    else if (stg_vld_i) loaded_q <= 1'b1;
  end

  assign reach = !stg_md_i[MD_DROP] && stg_md_i[MD_NTBL_LO+:MD_NTBL_W] <= {1'b0, stg_id};

  a_epoch_copies :
  assert property (@(posedge clk) disable iff (!rst_n) loaded_q || stg_vld_i |->
                   stg_epochs_i == {28{stg_md_i[MD_EPOCH]}});
  a_reach_copies :
  assert property (@(posedge clk) disable iff (!rst_n) loaded_q || stg_vld_i |->
                   stg_reaches_i == {28{reach}});

  // the flag copies of the crossbar isolation follow their own bypass flops
  a_look_copies :
  assert property (@(posedge clk) disable iff (!rst_n) loaded_q || stg_vld_i |->
                   seq_look_group_c0 == {28{seq_look_c0}});

  // a table applies only for a live packet that runs in this stage
  a_run_vld :
  assert property (@(posedge clk) disable iff (!rst_n) seq_run_c2 |-> seq_vld_c2);
  a_xapply_run :
  assert property (@(posedge clk) disable iff (!rst_n) seq_xapply_c2 |-> seq_run_c2);
  a_xapply_live :
  assert property (@(posedge clk) disable iff (!rst_n) seq_xapply_c2 |-> !seq_md_c2[MD_DROP]);
  a_xapply_c4 :
  assert property (@(posedge clk) disable iff (!rst_n) seq_xapply_c4 |-> seq_run_c4);

  // a hit reads its instruction, and action data only with it
  a_ins_hit :
  assert property (@(posedge clk) disable iff (!rst_n) seq_ins_rd_c6 == seq_hit_c6);
  a_hit_vld :
  assert property (@(posedge clk) disable iff (!rst_n) seq_hit_c6 |-> seq_vld_c6);
  a_ad_ins :
  assert property (@(posedge clk) disable iff (!rst_n) seq_ad_rd_c6 |-> seq_ins_rd_c6);
  a_hit_c8 :
  assert property (@(posedge clk) disable iff (!rst_n) seq_hit_c8 |-> seq_run_c8 && seq_vld_c8);

  // slot registers move together
  a_slot_regs :
  assert property (@(posedge clk) disable iff (!rst_n) !(slot_phase && !slot_hold) |=> $stable(
      seq_vld_c2
  ) && $stable(
      seq_xapply_c2
  ) && $stable(
      seq_ins_rd_c6
  ) && $stable(
      seq_ad_rd_c6
  ) && $stable(
      seq_vld_c8
  ) && $stable(
      seq_hit_c8
  ));

  // each register holds while its own part of its bank enable is low
  a_slot_c2 :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_slot_en[0] |=> $stable(
      seq_vld_c2
  ) && $stable(
      seq_run_c2
  ) && $stable(
      seq_xapply_c2
  ) && $stable(
      seq_md_c2
  ));
  a_slot_c4 :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_slot_en[1] |=> $stable(
      seq_vld_c4
  ) && $stable(
      seq_run_c4
  ) && $stable(
      seq_xapply_c4
  ) && $stable(
      seq_md_c4
  ));
  a_slot_c6 :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_slot_en[2] |=> $stable(
      seq_vld_c6
  ) && $stable(
      seq_hit_c6
  ) && $stable(
      seq_epoch_c6
  ) && $stable(
      seq_rmw_req_c6
  ) && $stable(
      seq_ntbl_c6
  ) && $stable(
      seq_md_c6
  ));
  a_slot_c8 :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_slot_en[3] |=> $stable(
      seq_vld_c8
  ) && $stable(
      seq_run_c8
  ) && $stable(
      seq_hit_c8
  ));
  a_match_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_match_en |=> $stable(
      seq_cond_c1
  ) && $stable(
      seq_hash_idx0_c4
  ) && $stable(
      seq_cont_idx_c5
  ));
  a_imem_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_imem_en |=> $stable(
      seq_ins_rd_c6
  ) && $stable(
      seq_ad_rd_c6
  ) && $stable(
      seq_instr_c6
  ) && $stable(
      seq_ad_ptr_c6
  ) && $stable(
      seq_ad_tern_c6
  ));

  // no carriage gate opens without a header in or entering its register
  a_slot_reason :
  assert property (@(posedge clk) disable iff (!rst_n) seq_slot_en != '0 |->
                   stg_vld_i || seq_vld_c2 || seq_vld_c4 || seq_vld_c6 || seq_vld_c8);
  a_active_vld :
  assert property (@(posedge clk) disable iff (!rst_n) seq_active_c0 |-> stg_vld_i);

endmodule
