module kmap_seq_res (
    gclk_slot2,
    gclk_slot4,
    gclk_vector2,
    gclk_vector4,
    gclk_match,
    rst_n,
    slot_phase,
    slot_hold,
    seq_slot_end,
    stg_vld_i,
    stg_phv_i,
    stg_hv_i,
    seq_md_c1,
    seq_run_c1,
    seq_xapply_c1,
    seq_tapply_run_c1,
    kx_hash0_c2,
    kx_hash1_c2,
    seq_bank0_q,
    seq_bank1_q,
    em_xhit_c5,
    em_xdbe_c5,
    em_xinstr_c5,
    em_xext_c5,
    tc_hit_c5,
    tc_instr_c5,
    tc_ext_c5,
    act_ctl_c5,
    seq_vld_c2,
    seq_run_c2,
    seq_xapply_c2,
    seq_md_c2,
    seq_vld_c4,
    seq_run_c4,
    seq_xapply_c4,
    seq_tapply_c4,
    seq_phv_c4,
    seq_hv_c4,
    seq_md_c4,
    seq_hash_idx0_c4,
    seq_hash_idx1_c4,
    seq_cont_idx_c5,
    seq_epoch_c5,
    seq_xwin_c5,
    seq_twin_c5,
    seq_tern_c5,
    seq_hit_c5,
    seq_instr_c5,
    seq_ext_c5,
    seq_ctl_c5,
    seq_ntbl_c5,
    seq_md_c5
);

  // shared constants, partly used
  // verilator lint_off UNUSEDPARAM
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  `include "kmap_seq_word.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer HASH_IDX_LO = CRC_W - RMW_IDX_W;

  input wire gclk_slot2;
  input wire gclk_slot4;
  input wire gclk_vector2;
  input wire gclk_vector4;
  input wire gclk_match;
  input wire rst_n;
  input wire slot_phase;
  input wire slot_hold;
  input wire seq_slot_end;
  input wire stg_vld_i;
  input wire [PHV_W-1:0] stg_phv_i;
  input wire [N_HDR-1:0] stg_hv_i;
  input wire [MD_W-1:0] seq_md_c1;
  input wire seq_run_c1;
  input wire seq_xapply_c1;
  input wire seq_tapply_run_c1;
  // verilator lint_off UNUSEDSIGNAL
  // top hash bits only
  input wire [CRC_W-1:0] kx_hash0_c2;
  input wire [CRC_W-1:0] kx_hash1_c2;
  // verilator lint_on UNUSEDSIGNAL
  input wire [N_PASS*SQC_W-1:0] seq_bank0_q;
  input wire [N_PASS*SQC_W-1:0] seq_bank1_q;
  input wire em_xhit_c5;
  input wire em_xdbe_c5;
  input wire [4:0] em_xinstr_c5;
  input wire [MU_EXT_W-1:0] em_xext_c5;
  input wire tc_hit_c5;
  input wire [4:0] tc_instr_c5;
  input wire [MU_EXT_W-1:0] tc_ext_c5;
  // verilator lint_off UNUSEDSIGNAL
  // reserved control bits 31:21
  input wire [CTL_W-1:0] act_ctl_c5;
  // verilator lint_on UNUSEDSIGNAL
  output reg seq_vld_c2;
  output reg seq_run_c2;
  output reg seq_xapply_c2;
  output reg [MD_W-1:0] seq_md_c2;
  output reg seq_vld_c4;
  output reg seq_run_c4;
  output reg seq_xapply_c4;
  output reg seq_tapply_c4;
  output reg [PHV_W-1:0] seq_phv_c4;
  output reg [N_HDR-1:0] seq_hv_c4;
  output reg [MD_W-1:0] seq_md_c4;
  output reg [RMW_IDX_W-1:0] seq_hash_idx0_c4;
  output reg [RMW_IDX_W-1:0] seq_hash_idx1_c4;
  output reg [N_RMW*RMW_IDX_W-1:0] seq_cont_idx_c5;
  output wire seq_epoch_c5;
  output wire seq_xwin_c5;
  output wire seq_twin_c5;
  output wire seq_tern_c5;
  output wire seq_hit_c5;
  output wire [4:0] seq_instr_c5;
  output wire [MU_EXT_W-1:0] seq_ext_c5;
  output wire [CTL_USED_W-1:0] seq_ctl_c5;
  output wire [CTL_NTBL_W-1:0] seq_ntbl_c5;
  output reg [MD_W-1:0] seq_md_c5;

  // cycles 2 to 5 registers
  reg seq_tapply_c2;
  reg [PHV_W-1:0] seq_phv_c2;
  reg [N_HDR-1:0] seq_hv_c2;

  always @(posedge gclk_slot2 or negedge rst_n) begin
    if (!rst_n) begin
      seq_vld_c2 <= 1'b0;
      seq_run_c2 <= 1'b0;
      seq_xapply_c2 <= 1'b0;
      seq_tapply_c2 <= 1'b0;
    end else if (seq_slot_end) begin
      seq_vld_c2 <= stg_vld_i;
      seq_run_c2 <= seq_run_c1;
      seq_xapply_c2 <= seq_xapply_c1;
      seq_tapply_c2 <= seq_tapply_run_c1;
    end
  end

  always @(posedge gclk_vector2) begin
    if (seq_slot_end && stg_vld_i) begin
      seq_phv_c2 <= stg_phv_i;
      seq_hv_c2  <= stg_hv_i;
      seq_md_c2  <= seq_md_c1;
    end
  end

  always @(posedge gclk_slot4 or negedge rst_n) begin
    if (!rst_n) begin
      seq_vld_c4 <= 1'b0;
      seq_run_c4 <= 1'b0;
      seq_xapply_c4 <= 1'b0;
      seq_tapply_c4 <= 1'b0;
    end else if (seq_slot_end) begin
      seq_vld_c4 <= seq_vld_c2;
      seq_run_c4 <= seq_run_c2;
      seq_xapply_c4 <= seq_xapply_c2;
      seq_tapply_c4 <= seq_tapply_c2;
    end
  end

  always @(posedge gclk_vector4) begin
    if (seq_slot_end && seq_vld_c2) begin
      seq_phv_c4 <= seq_phv_c2;
      seq_hv_c4  <= seq_hv_c2;
      seq_md_c4  <= seq_md_c2;
    end
  end

  // request hash indexes
  always @(posedge gclk_match) begin
    if (seq_slot_end && seq_run_c2) begin
      seq_hash_idx0_c4 <= kx_hash0_c2[HASH_IDX_LO+:RMW_IDX_W];
      seq_hash_idx1_c4 <= kx_hash1_c2[HASH_IDX_LO+:RMW_IDX_W];
    end
  end

  // cycle 4: index containers, low bits of the vector as the stage received it
  wire [RMW_IDX_W-1:0] seq_clow_c4[0:N_CONT-1];
  wire [SQC_IDX_W-1:0] seq_idx_sel_c4;
  reg [N_RMW*RMW_IDX_W-1:0] seq_cont_idx_c4;
  integer idx_client;

  genvar cont;
  generate
    for (cont = 0; cont < N_CONT; cont = cont + 1) begin : g_clow
      if (cont < CONT_H_BASE) begin : g_byte
        assign seq_clow_c4[cont] = {{(RMW_IDX_W - 8) {1'b0}}, seq_phv_c4[PHV_B_LO+8*cont+:8]};
      end else if (cont < CONT_W_BASE) begin : g_half
        assign seq_clow_c4[cont] = seq_phv_c4[PHV_H_LO+16*(cont-CONT_H_BASE)+:RMW_IDX_W];
      end else begin : g_word
        assign seq_clow_c4[cont] = seq_phv_c4[PHV_W_LO+32*(cont-CONT_W_BASE)+:RMW_IDX_W];
      end
    end
  endgenerate

  assign seq_idx_sel_c4 = seq_md_c4[MD_EPOCH] ?
      seq_bank1_q[SQC_W*seq_md_c4[MD_PASS]+SQC_IDX_LO+:SQC_IDX_W] :
      seq_bank0_q[SQC_W*seq_md_c4[MD_PASS]+SQC_IDX_LO+:SQC_IDX_W];

  always @* begin
    for (idx_client = 0; idx_client < N_RMW; idx_client = idx_client + 1) begin
      if (seq_idx_sel_c4[CONT_NUM_W*idx_client+:CONT_NUM_W] < N_CONT[CONT_NUM_W-1:0]) begin
        seq_cont_idx_c4[RMW_IDX_W*idx_client+:RMW_IDX_W] =
            seq_clow_c4[seq_idx_sel_c4[CONT_NUM_W*idx_client+:CONT_NUM_W]];
      end else begin
        seq_cont_idx_c4[RMW_IDX_W*idx_client+:RMW_IDX_W] = {RMW_IDX_W{1'b0}};
      end
    end
  end

  always @(posedge gclk_match) begin
    if (!slot_phase && !slot_hold && seq_run_c4) begin
      seq_cont_idx_c5 <= seq_cont_idx_c4;
    end
  end

  // cycle 5 table priority
  wire [CTL_USED_W-1:0] seq_def_ctl_c5;
  wire seq_tfirst_c5;
  wire seq_pass_c5;

  assign seq_epoch_c5 = seq_md_c4[MD_EPOCH];
  assign seq_pass_c5 = seq_md_c4[MD_PASS];
  assign seq_def_ctl_c5 = seq_epoch_c5 ?
      seq_bank1_q[SQC_W*seq_pass_c5+SQC_DEFCTL_LO+:CTL_USED_W] :
      seq_bank0_q[SQC_W*seq_pass_c5+SQC_DEFCTL_LO+:CTL_USED_W];
  assign seq_tfirst_c5 = seq_epoch_c5 ? seq_bank1_q[SQC_W*seq_pass_c5+SQC_CTRL_LO+SEQC_TFIRST] :
      seq_bank0_q[SQC_W*seq_pass_c5+SQC_CTRL_LO+SEQC_TFIRST];

  // a way with a double-bit error is an exact miss, so the ternary table decides
  assign seq_xwin_c5 = seq_run_c4 & seq_xapply_c4 & em_xhit_c5 & ~em_xdbe_c5;
  assign seq_twin_c5 = seq_run_c4 & seq_tapply_c4 & tc_hit_c5;
  assign seq_tern_c5 = seq_twin_c5 & (seq_tfirst_c5 | ~seq_xwin_c5);
  assign seq_hit_c5 = seq_xwin_c5 | seq_twin_c5;
  assign seq_instr_c5 = seq_tern_c5 ? tc_instr_c5 : em_xinstr_c5;
  assign seq_ext_c5 = seq_tern_c5 ? tc_ext_c5 : em_xext_c5;
  assign seq_ctl_c5 = seq_hit_c5 ? act_ctl_c5[CTL_USED_W-1:0] : seq_def_ctl_c5;
  assign seq_ntbl_c5 = seq_ctl_c5[CTL_NTBL_LO+:CTL_NTBL_W];

  always @* begin
    seq_md_c5 = seq_md_c4;
    seq_md_c5[MD_ERR] = seq_md_c4[MD_ERR] | (seq_xapply_c4 & em_xdbe_c5);
  end

endmodule
