module kmap_seq_sva #(
    parameter int WORD_W = 850
) (
    input logic                clk,
    input logic                rst_n,
    input logic                slot_phase,
    input logic                slot_hold,
    input logic                seq_vld_c2,
    input logic                seq_run_c2,
    input logic                seq_xapply_c2,
    input logic [       133:0] seq_md_c2,
    input logic                seq_run_c4,
    input logic                seq_xapply_c4,
    input logic                seq_vld_c6,
    input logic                seq_hit_c6,
    input logic                seq_ad_rd_c6,
    input logic                seq_ins_rd_c6,
    input logic                seq_vld_c8,
    input logic                seq_run_c8,
    input logic                seq_hit_c8,
    input logic [         2:0] stg_id,
    input logic                stg_vld_i,
    input logic [       133:0] stg_md_i,
    input logic [        27:0] stg_epochs_i,
    input logic [        27:0] stg_reaches_i,
    input logic                seq_active_c0,
    input logic                seq_look_c0,
    input logic [        27:0] seq_look_group_c0,
    input logic [         3:0] seq_slot_en,
    input logic                seq_match_en,
    input logic                seq_imem_en,
    input logic [         1:0] seq_cond_c1,
    input logic [        10:0] seq_hash_idx0_c4,
    input logic [        43:0] seq_cont_idx_c5,
    input logic [       133:0] seq_md_c4,
    input logic [       133:0] seq_md_c6,
    input logic                seq_vld_c4,
    input logic                seq_epoch_c6,
    input logic [         3:0] seq_rmw_req_c6,
    input logic [         3:0] seq_ntbl_c6,
    input logic [         4:0] seq_instr_c6,
    input logic [        10:0] seq_ad_ptr_c6,
    input logic                seq_ad_tern_c6,
    input logic [        27:0] stg_passes_i,
    input logic [2*WORD_W-1:0] seq_bank0_q,
    input logic [2*WORD_W-1:0] seq_bank1_q,
    input logic [  WORD_W-1:0] seq_prog_c0,
    input logic                seq_skip_c1,
    input logic                seq_run_c1,
    input logic                seq_xapply_c1,
    input logic                seq_tapply_run_c1,
    input logic [        27:0] seq_idx_sel_c4,
    input logic [        21:0] seq_def_ctl_c5,
    input logic                seq_tfirst_c5,
    input logic                seq_hit_c5,
    input logic [         3:0] seq_rmw_en_c5,
    input logic [       133:0] seq_md_c8,
    input logic [       511:0] seq_def_instr_c8,
    input logic [       127:0] seq_def_ad_c8,
    input logic [         3:0] seq_def_ntbl_c8,
    input logic [         3:0] seq_vector_en,
    input logic [      1791:0] seq_phv_c2,
    input logic [      1791:0] seq_phv_c4,
    input logic [      1791:0] seq_phv_c6,
    input logic [      1791:0] seq_phv_c8,
    input logic [        27:0] seq_used_c8,
    input logic [        27:0] seq_epochs_c8,
    input logic [        27:0] seq_passes_c8
);

  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  `include "kmap_seq_word.vh"

  initial assert (WORD_W == SQC_W);

  // the sequencer word of a header's own epoch and pass
  function automatic logic [WORD_W-1:0] copy_of(logic [133:0] md);
    logic [2*WORD_W-1:0] bank;
    bank = md[MD_EPOCH] ? seq_bank1_q : seq_bank0_q;
    return md[MD_PASS] ? bank[WORD_W+:WORD_W] : bank[0+:WORD_W];
  endfunction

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
  a_pass_copies :
  assert property (@(posedge clk) disable iff (!rst_n) loaded_q || stg_vld_i |->
                   stg_passes_i == {28{stg_md_i[MD_PASS]}});
  a_default_epoch_copies :
  assert property (@(posedge clk) disable iff (!rst_n) seq_vld_c8 |->
                   seq_epochs_c8 == {28{seq_md_c8[MD_EPOCH]}});
  a_default_pass_copies :
  assert property (@(posedge clk) disable iff (!rst_n) seq_vld_c8 |->
                   seq_passes_c8 == {28{seq_md_c8[MD_PASS]}});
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

  // each vector holds while its own gate is closed
  a_vector_c2 :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_vector_en[0] |=> $stable(
      seq_phv_c2
  ) && $stable(
      seq_md_c2
  ));
  a_vector_c4 :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_vector_en[1] |=> $stable(
      seq_phv_c4
  ) && $stable(
      seq_md_c4
  ));
  a_vector_c6 :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_vector_en[2] |=> $stable(
      seq_phv_c6
  ) && $stable(
      seq_md_c6
  ));
  a_vector_c8 :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_vector_en[3] |=> $stable(
      seq_phv_c8
  ) && $stable(
      seq_md_c8
  ) && $stable(
      seq_used_c8
  ) && $stable(
      seq_epochs_c8
  ) && $stable(
      seq_passes_c8
  ));

  // no carriage gate opens without a header in or entering its register
  a_slot_reason :
  assert property (@(posedge clk) disable iff (!rst_n) seq_slot_en != '0 |->
                   stg_vld_i || seq_vld_c2 || seq_vld_c4 || seq_vld_c6 || seq_vld_c8);
  a_active_vld :
  assert property (@(posedge clk) disable iff (!rst_n) seq_active_c0 |-> stg_vld_i);

  // Every read of the sequencer word takes the copy of the header's own epoch
  // and pass, from the gateway in cycle 0 to the default action in cycle 8.
  logic [WORD_W-1:0] word_c0;
  logic [WORD_W-1:0] word_c4;
  logic [WORD_W-1:0] word_c8;

  assign word_c0 = copy_of(stg_md_i);
  assign word_c4 = copy_of(seq_md_c4);
  assign word_c8 = copy_of(seq_md_c8);

  a_word_c0 :
  assert property (@(posedge clk) disable iff (!rst_n) stg_vld_i |-> seq_prog_c0 == word_c0);
  a_word_c4 :
  assert property (@(posedge clk) disable iff (!rst_n) seq_vld_c4 |->
                   seq_idx_sel_c4 == word_c4[SQC_IDX_LO+:SQC_IDX_W] &&
                   seq_def_ctl_c5 == word_c4[SQC_DEFCTL_LO+:CTL_USED_W] &&
                   seq_tfirst_c5 == word_c4[SQC_CTRL_LO+SEQC_TFIRST]);
  a_word_c8 :
  assert property (@(posedge clk) disable iff (!rst_n) seq_vld_c8 |->
                   seq_def_instr_c8 == word_c8[SQC_DEFINS_LO+:INS_W] &&
                   seq_def_ad_c8 == word_c8[SQC_DEFAD_LO+:AD_W] &&
                   seq_def_ntbl_c8 == word_c8[SQC_DEFCTL_LO+CTL_NTBL_LO+:CTL_NTBL_W]);

  // A header whose pass has this stage bypassed is inactive here: it opens no
  // crossbar group, applies no table, reads no instruction or action data and
  // requests no stateful, meter or counter operation in any cycle.
  logic end_slot;
  logic bypass_c0;
  logic bypass_c2;
  logic bypass_c4;
  logic bypass_c6;
  logic bypass_c8;

  assign end_slot  = slot_phase && !slot_hold;
  assign bypass_c0 = stg_vld_i && word_c0[SQC_CTRL_LO+SEQC_BYPASS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_c2 <= 1'b0;
      bypass_c4 <= 1'b0;
      bypass_c6 <= 1'b0;
      bypass_c8 <= 1'b0;
    end else if (end_slot) begin
      bypass_c2 <= bypass_c0;
      bypass_c4 <= bypass_c2;
      bypass_c6 <= bypass_c4;
      bypass_c8 <= bypass_c6;
    end
  end

  a_bypass_c0 :
  assert property (@(posedge clk) disable iff (!rst_n) bypass_c0 |->
                   !seq_active_c0 && !seq_run_c1 && !seq_xapply_c1 && !seq_tapply_run_c1 &&
                   seq_look_group_c0 == '0);
  a_bypass_c2 :
  assert property (@(posedge clk) disable iff (!rst_n) bypass_c2 |-> !seq_run_c2 && !seq_xapply_c2);
  a_bypass_c4 :
  assert property (@(posedge clk) disable iff (!rst_n) bypass_c4 |->
                   !seq_run_c4 && !seq_xapply_c4 && !seq_hit_c5 && seq_rmw_en_c5 == '0);
  a_bypass_c6 :
  assert property (@(posedge clk) disable iff (!rst_n) bypass_c6 |->
                   !seq_hit_c6 && !seq_ins_rd_c6 && !seq_ad_rd_c6 && seq_rmw_req_c6 == '0);
  a_bypass_c8 :
  assert property (@(posedge clk) disable iff (!rst_n) bypass_c8 |-> !seq_run_c8 && !seq_hit_c8);

  // each pass through each state of the stage: bypassed, skipped by the
  // gateway, applying a table
  logic even;
  logic odd;
  logic live_c0;

  assign even = !slot_phase && !slot_hold;
  assign odd = end_slot;
  assign live_c0 = stg_vld_i && !stg_md_i[MD_DROP];

  c_bypass_ingress :
  cover property (@(posedge clk) disable iff (!rst_n) even && live_c0 && bypass_c0 &&
                  !stg_md_i[MD_PASS]);
  c_bypass_egress :
  cover property (@(posedge clk) disable iff (!rst_n) even && live_c0 && bypass_c0 &&
                  stg_md_i[MD_PASS]);
  c_skip_ingress :
  cover property (@(posedge clk) disable iff (!rst_n) odd && seq_active_c0 && seq_skip_c1 &&
                  !stg_md_i[MD_PASS]);
  c_skip_egress :
  cover property (@(posedge clk) disable iff (!rst_n) odd && seq_active_c0 && seq_skip_c1 &&
                  stg_md_i[MD_PASS]);
  c_apply_ingress :
  cover property (@(posedge clk) disable iff (!rst_n) odd && (seq_xapply_c1 || seq_tapply_run_c1) &&
                  !stg_md_i[MD_PASS]);
  c_apply_egress :
  cover property (@(posedge clk) disable iff (!rst_n) odd && (seq_xapply_c1 || seq_tapply_run_c1) &&
                  stg_md_i[MD_PASS]);

endmodule
