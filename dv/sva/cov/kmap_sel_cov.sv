module kmap_sel_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        slot_phase,
    input logic        slot_hold,
    input logic        seq_run_c4,
    input logic        seq_xapply_c4,
    input logic        seq_hit_c5,
    input logic        seq_tern_c5,
    input logic [47:0] em_xext_c5,
    input logic [47:0] tc_ext_c5,
    input logic [10:0] seq_ad_ptr_c5,
    input logic [31:0] act_ctl_c5,
    input logic        seq_vld_c8,
    input logic        seq_run_c8,
    input logic [ 1:0] seq_hop_c8
);

  `include "kmap_defs.vh"
  `include "kmap_isa.vh"

  logic        odd;
  logic [47:0] entry_c5;
  logic [ 1:0] source_c5;
  logic [ 3:0] code_c5;
  logic [ 7:0] mask_c5;
  logic        group_c5;

  assign odd = slot_phase && !slot_hold;
  assign entry_c5 = seq_tern_c5 ? tc_ext_c5 : em_xext_c5;
  assign source_c5 = entry_c5[EXT_SEL_SRC_LO+:EXT_SEL_SRC_W];
  assign code_c5 = entry_c5[EXT_SEL_K_LO+:EXT_SEL_K_W];
  assign mask_c5 = code_c5 >= SEL_K_MAX ? 8'hFF : 8'((1 << code_c5) - 1);
  assign group_c5 = odd && seq_hit_c5 && source_c5 != SELS_NONE;

  // group shapes
  c_sel_one_bucket :
  cover property (@(posedge clk) disable iff (!rst_n) group_c5 && code_c5 == 0);
  c_sel_code_above_max :
  cover property (@(posedge clk) disable iff (!rst_n) group_c5 && code_c5 > SEL_K_MAX);
  c_sel_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n) group_c5 && (entry_c5[EXT_AD_LO+:8] & mask_c5) != 0);
  c_sel_other_bucket :
  cover property (@(posedge clk) disable iff (!rst_n) group_c5 && seq_ad_ptr_c5 != entry_c5[EXT_AD_LO+:EXT_AD_W]);

  // bucket sources, a ternary group on its own stage's hash without the exact table
  c_sel_tern_hash :
  cover property (@(posedge clk) disable iff (!rst_n) group_c5 && seq_tern_c5 && seq_run_c4 && !seq_xapply_c4 &&
                  (source_c5 == SELS_HASH0 || source_c5 == SELS_HASH1));
  c_sel_exact_cont :
  cover property (@(posedge clk) disable iff (!rst_n) group_c5 && !seq_tern_c5 && source_c5 == SELS_CONT);

  // controls of a group hit
  c_sel_bucket_counter :
  cover property (@(posedge clk) disable iff (!rst_n) group_c5 && act_ctl_c5[CTL_CNT_EN] &&
                  act_ctl_c5[CTL_CNT_SRC_LO+:2] == SRC_IMM);
  c_sel_no_ad :
  cover property (@(posedge clk) disable iff (!rst_n) group_c5 && !act_ctl_c5[CTL_AD_EN]);

  // hash operands of a hit and of the default action
  c_hash_op_hit :
  cover property (@(posedge clk) disable iff (!rst_n) seq_vld_c8 && seq_run_c8 && seq_hop_c8[0]);
  c_hash_op_default :
  cover property (@(posedge clk) disable iff (!rst_n) seq_vld_c8 && seq_run_c8 && seq_hop_c8[1]);

endmodule
