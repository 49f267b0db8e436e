module kmap_act_vliw_sva (
    input logic          clk,
    input logic          rst_n,
    input logic          slot_phase,
    input logic          slot_hold,
    input logic          seq_vld_c8,
    input logic          seq_hit_c8,
    input logic [ 133:0] seq_md_c8,
    input logic [ 511:0] seq_def_instr_c8,
    input logic [ 127:0] seq_def_ad_c8,
    input logic [ 127:0] em_ad_c9,
    input logic          em_ad_dbe_c9,
    input logic [ 511:0] imem_word_c9,
    input logic          imem_dbe_c9,
    input logic          vliw_run_c9,
    input logic [ 511:0] vliw_ins_c9,
    input logic [ 127:0] vliw_ad_c9,
    input logic [ 133:0] vliw_md_c9,
    input logic          act_vld_o,
    input logic          vliw_run_c11,
    input logic [1791:0] vliw_phv_c10,
    input logic [1791:0] vliw_phv_c11,
    input logic          act_vliw_en,
    input logic [   1:0] vliw_slot_en,
    input logic          vliw_vld_c10,
    input logic [ 133:0] vliw_md_c10,
    input logic [  31:0] vliw_hv_c10,
    input logic [  95:0] vliw_wr_c11,
    input logic [1791:0] vliw_res_c11,
    input logic [ 133:0] act_md_o,
    input logic [  27:0] act_epochs_o,
    input logic [  27:0] act_passes_o,
    input logic [  27:0] act_reaches_o,
    input logic [1791:0] act_phv_o,
    input logic [  27:0] seq_used_c8,
    input logic [1791:0] vliw_cont_c9,
    input logic [ 127:0] vliw_opa8_c9,
    input logic [ 127:0] vliw_opb8_c9,
    input logic [ 255:0] vliw_opa16_c9,
    input logic [ 255:0] vliw_opb16_c9,
    input logic [ 511:0] vliw_opa32_c9,
    input logic [ 511:0] vliw_opb32_c9,
    input logic [   1:0] vliw_vector_en,
    input logic          vliw_result_en,
    input logic [  31:0] act_hv_o
);

  `include "kmap_defs.vh"

  logic hit_c9;
  logic dbe_c9;

  assign hit_c9 = slot_phase && vliw_run_c9 && seq_hit_c8;
  assign dbe_c9 = imem_dbe_c9 || em_ad_dbe_c9;

  // the pass of a header is never rewritten
  a_pass_kept :
  assert property (@(posedge clk) disable iff (!rst_n) vliw_md_c9[MD_PASS] == seq_md_c8[MD_PASS]);

  // the default action replaces a hit only after a double-bit error
  a_hit_kept :
  assert property (@(posedge clk) disable iff (!rst_n) hit_c9 && !dbe_c9 |->
                   vliw_ins_c9 == imem_word_c9 && vliw_ad_c9 == em_ad_c9);
  a_default_on_dbe :
  assert property (@(posedge clk) disable iff (!rst_n) hit_c9 && dbe_c9 |->
                   vliw_ins_c9 == seq_def_instr_c8 && vliw_ad_c9 == seq_def_ad_c8 && vliw_md_c9[MD_ERR]);
  a_miss_default :
  assert property (@(posedge clk) disable iff (!rst_n) slot_phase && vliw_run_c9 && !seq_hit_c8 |->
                   vliw_ins_c9 == seq_def_instr_c8 && vliw_ad_c9 == seq_def_ad_c8);

  // Operand isolation. The operand selects see no change of the vector of
  // cycle 8 while it carries headers that run no action here, which is every
  // header of a bypassed stage.
  logic used_q;
  logic quiet_c9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) used_q <= 1'b0;
    else used_q <= seq_used_c8[0];
  end

  assign quiet_c9 = !seq_used_c8[0] && !used_q;

  a_used_copies :
  assert property (@(posedge clk) disable iff (!rst_n) seq_used_c8 == {28{seq_used_c8[0]}});

  a_iso_cont :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_c9 |-> $stable(vliw_cont_c9));
  a_iso_opsel :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_c9 && $stable(
      vliw_ins_c9
  ) && $stable(
      vliw_ad_c9
  ) |-> $stable(
      {vliw_opa8_c9, vliw_opb8_c9, vliw_opa16_c9, vliw_opb16_c9, vliw_opa32_c9, vliw_opb32_c9}
  ));
  a_used_run :
  assert property (@(posedge clk) disable iff (!rst_n) vliw_run_c9 |-> seq_used_c8[0]);

  // stage output register loads at slot ends only
  a_vld_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !(slot_phase && !slot_hold) |=> $stable(
      act_vld_o
  ));
  a_run_vld :
  assert property (@(posedge clk) disable iff (!rst_n) vliw_run_c9 |-> seq_vld_c8);

  // a header that runs no action takes nothing from the alu registers
  a_idle_no_alu :
  assert property (@(posedge clk) disable iff (!rst_n) slot_phase && vliw_vld_c10 && !vliw_run_c11 |->
                   vliw_phv_c11 == vliw_phv_c10);

  // carriage and engine registers hold while their gates are closed
  a_slot_c10 :
  assert property (@(posedge clk) disable iff (!rst_n) !vliw_slot_en[0] |=> $stable(
      vliw_vld_c10
  ) && $stable(
      vliw_md_c10
  ) && $stable(
      vliw_hv_c10
  ));
  a_slot_out :
  assert property (@(posedge clk) disable iff (!rst_n) !vliw_slot_en[1] |=> $stable(
      act_vld_o
  ) && $stable(
      act_md_o
  ) && $stable(
      act_epochs_o
  ) && $stable(
      act_passes_o
  ) && $stable(
      act_reaches_o
  ) && $stable(
      act_phv_o
  ));
  a_vector_c10 :
  assert property (@(posedge clk) disable iff (!rst_n) !vliw_vector_en[0] |=> $stable(
      vliw_phv_c10
  ) && $stable(
      vliw_hv_c10
  ) && $stable(
      vliw_md_c10
  ));
  a_vector_out :
  assert property (@(posedge clk) disable iff (!rst_n) !vliw_vector_en[1] |=> $stable(
      act_phv_o
  ) && $stable(
      act_hv_o
  ) && $stable(
      act_md_o
  ) && $stable(
      act_epochs_o
  ) && $stable(
      act_passes_o
  ) && $stable(
      act_reaches_o
  ));
  a_alu_result :
  assert property (@(posedge clk) disable iff (!rst_n) !vliw_result_en |=> $stable(vliw_res_c11));
  a_alu_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !act_vliw_en |=> $stable(
      vliw_wr_c11
  ) && $stable(
      vliw_res_c11
  ));

endmodule
