module kmap_act (
    clk,
    gclk_act,
    gclk_cfg,
    gclk_imem,
    gclk_slot10,
    gclk_out,
    rst_n,
    stg_id,
    slot_phase,
    slot_hold,
    prs_epoch,
    csr_cfg_sel,
    csr_cfg_wr,
    csr_cfg_rd,
    csr_cfg_addr,
    csr_cfg_wdata,
    csr_cfg_copy,
    act_cfg_rdata,
    act_cfg_hit,
    csr_tbl_req,
    csr_tbl_tgt,
    csr_tbl_op,
    csr_tbl_view,
    csr_tbl_stage,
    csr_tbl_unit,
    csr_tbl_index,
    csr_tbl_wdata,
    act_tbl_ack,
    act_tbl_rdata,
    act_tbl_sbe,
    act_tbl_dbe,
    act_sweep_done,
    act_copy_busy,
    seq_instr_c5,
    seq_epoch_c5,
    act_ctl_c5,
    act_hash_any_b0,
    act_hash_any_b1,
    seq_hit_c5,
    seq_ins_rd_c6,
    seq_instr_c6,
    seq_epoch_c6,
    seq_vld_c8,
    seq_phv_c8,
    seq_hv_c8,
    seq_md_c8,
    seq_run_c8,
    seq_used_c8,
    seq_hit_c8,
    seq_ntbl_c8,
    seq_def_instr_c8,
    seq_def_ad_c8,
    seq_def_ntbl_c8,
    seq_hop_c8,
    seq_hash0_c8,
    seq_hash1_c8,
    em_ad_c9,
    em_ad_dbe_c9,
    act_cancel_c9,
    sfu_res_vld_c11,
    sfu_res_cont_c11,
    sfu_res_val_c11,
    mtr_col_vld_c11,
    mtr_col_cont_c11,
    mtr_col_c11,
    sfu_pkt_dbe_c11,
    mtr_pkt_dbe_c11,
    act_vld_o,
    act_phv_o,
    act_hv_o,
    act_md_o,
    act_epochs_o,
    act_passes_o,
    act_reaches_o,
    act_vliw_en,
    act_cfg_en,
    act_imem_en,
    act_slot_en,
    act_mem_en,
    act_err_sbe,
    act_err_dbe,
    act_err_loc
);

  // shared constants, partly used
  // verilator lint_off UNUSEDPARAM
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer AD_W = MU_PAY_W;
  localparam integer INS_AW = IMEM_AW - 1;

  localparam integer ACTL_W = CTL_USED_W;
  localparam integer ACC_W = N_INSTR * ACTL_W;
  localparam integer CONT_NUM_W = 7;
  localparam integer COLOR_W = 2;
  localparam integer CRC_W = 32;

  localparam [8:0] WORD_ACT_CTL = ACT_CTL[10:2];

  input wire clk;
  input wire gclk_act;
  input wire gclk_cfg;
  input wire gclk_imem;
  input wire gclk_slot10;
  input wire gclk_out;
  input wire rst_n;
  input wire [2:0] stg_id;
  input wire slot_phase;
  input wire slot_hold;
  input wire prs_epoch;
  input wire csr_cfg_sel;
  input wire csr_cfg_wr;
  input wire csr_cfg_rd;
  input wire [13:0] csr_cfg_addr;
  // verilator lint_off UNUSEDSIGNAL
  // reserved control bits 31:22
  input wire [31:0] csr_cfg_wdata;
  // verilator lint_on UNUSEDSIGNAL
  input wire csr_cfg_copy;
  output wire [31:0] act_cfg_rdata;
  output wire act_cfg_hit;
  input wire csr_tbl_req;
  input wire [CMD_TGT_W-1:0] csr_tbl_tgt;
  input wire [CMD_OP_W-1:0] csr_tbl_op;
  input wire csr_tbl_view;
  input wire [2:0] csr_tbl_stage;
  // verilator lint_off UNUSEDSIGNAL
  // instruction memory has no unit
  input wire [2:0] csr_tbl_unit;
  // verilator lint_on UNUSEDSIGNAL
  input wire [CMD_INDEX_W-1:0] csr_tbl_index;
  input wire [STAGING_W-1:0] csr_tbl_wdata;
  output wire act_tbl_ack;
  output wire [STAGING_W-1:0] act_tbl_rdata;
  output wire act_tbl_sbe;
  output wire act_tbl_dbe;
  output wire act_sweep_done;
  output wire act_copy_busy;
  input wire [INS_AW-1:0] seq_instr_c5;
  input wire seq_epoch_c5;
  output wire [CTL_W-1:0] act_ctl_c5;
  output reg act_hash_any_b0;
  output reg act_hash_any_b1;
  input wire seq_hit_c5;
  input wire seq_ins_rd_c6;
  input wire [INS_AW-1:0] seq_instr_c6;
  input wire seq_epoch_c6;
  input wire seq_vld_c8;
  input wire [PHV_W-1:0] seq_phv_c8;
  input wire [N_HDR-1:0] seq_hv_c8;
  input wire [MD_W-1:0] seq_md_c8;
  input wire seq_run_c8;
  input wire [N_ISO_GROUP-1:0] seq_used_c8;
  input wire seq_hit_c8;
  input wire [CTL_NTBL_W-1:0] seq_ntbl_c8;
  input wire [INS_W-1:0] seq_def_instr_c8;
  input wire [AD_W-1:0] seq_def_ad_c8;
  input wire [CTL_NTBL_W-1:0] seq_def_ntbl_c8;
  input wire [1:0] seq_hop_c8;
  input wire [CRC_W-1:0] seq_hash0_c8;
  input wire [CRC_W-1:0] seq_hash1_c8;
  input wire [AD_W-1:0] em_ad_c9;
  input wire em_ad_dbe_c9;
  output wire act_cancel_c9;
  input wire [N_SFU-1:0] sfu_res_vld_c11;
  input wire [N_SFU*CONT_NUM_W-1:0] sfu_res_cont_c11;
  input wire [N_SFU*SFU_CELL_W-1:0] sfu_res_val_c11;
  input wire mtr_col_vld_c11;
  input wire [CONT_NUM_W-1:0] mtr_col_cont_c11;
  input wire [COLOR_W-1:0] mtr_col_c11;
  input wire sfu_pkt_dbe_c11;
  input wire mtr_pkt_dbe_c11;
  output wire act_vld_o;
  output wire [PHV_W-1:0] act_phv_o;
  output wire [N_HDR-1:0] act_hv_o;
  output wire [MD_W-1:0] act_md_o;
  output wire [N_ISO_GROUP-1:0] act_epochs_o;
  output wire [N_ISO_GROUP-1:0] act_passes_o;
  output wire [N_ISO_GROUP-1:0] act_reaches_o;
  output wire act_vliw_en;
  output wire act_cfg_en;
  output wire act_imem_en;
  output wire [1:0] act_slot_en;
  output wire act_mem_en;
  output wire act_err_sbe;
  output wire act_err_dbe;
  output wire [ERR_LOC_W-1:0] act_err_loc;

  // action controls per epoch
  wire [ACC_W-1:0] act_bank0_q;
  wire [ACC_W-1:0] act_bank1_q;
  wire [ACC_W-1:0] act_shadow;
  wire [ACC_W-1:0] act_cfg_bank;
  wire [ACC_W-1:0] act_prog_c5;
  reg [ACC_W-1:0] act_shadow_next;
  wire act_cfg_view;
  wire act_cfg_known;
  wire [INS_AW-1:0] act_cfg_entry;
  wire [31:0] act_cfg_value;

  assign act_cfg_view  = csr_cfg_addr[VIEW_BIT-2];
  assign act_cfg_known = csr_cfg_addr[8:INS_AW] == WORD_ACT_CTL[8:INS_AW];
  assign act_cfg_entry = csr_cfg_addr[INS_AW-1:0];
  assign act_cfg_value = {{(32 - ACTL_W) {1'b0}}, act_cfg_bank[ACTL_W*act_cfg_entry+:ACTL_W]};

  always @* begin
    act_shadow_next = act_shadow;
    act_shadow_next[ACTL_W*act_cfg_entry+:ACTL_W] = csr_cfg_wdata[ACTL_W-1:0];
  end

  // verilator lint_off PINCONNECTEMPTY
  kmap_prog_bank #(
      .WORD_W(ACC_W)
  ) u_bank (
      .gclk_cfg        (gclk_cfg),
      .rst_n           (rst_n),
      .prs_epoch       (prs_epoch),
      .csr_cfg_sel     (csr_cfg_sel),
      .csr_cfg_wr      (csr_cfg_wr),
      .csr_cfg_rd      (csr_cfg_rd),
      .csr_cfg_copy    (csr_cfg_copy),
      .bank_view       (act_cfg_view),
      .bank_pass       (1'b0),
      .bank_field      (act_cfg_known),
      .bank_known      (act_cfg_known),
      .bank_word_next  (act_shadow_next),
      .bank_value      (act_cfg_value),
      .bank_cfg_word   (act_cfg_bank),
      .bank_shadow_word(act_shadow),
      .bank_active_word(),
      .bank_load_word  (),
      .bank0_q         (act_bank0_q),
      .bank1_q         (act_bank1_q),
      .bank_rdata      (act_cfg_rdata),
      .bank_hit        (act_cfg_hit),
      .bank_shadow_en  (),
      .bank_cfg_en     (act_cfg_en)
  );
  // verilator lint_on PINCONNECTEMPTY

  // cycle 5 instruction controls
  assign act_prog_c5 = seq_epoch_c5 ? act_bank1_q : act_bank0_q;
  assign act_ctl_c5  = {{(CTL_W - ACTL_W) {1'b0}}, act_prog_c5[ACTL_W*seq_instr_c5+:ACTL_W]};

  // an action of each epoch reads a hash operand
  integer hash_instr;

  always @* begin
    act_hash_any_b0 = 1'b0;
    act_hash_any_b1 = 1'b0;
    for (hash_instr = 0; hash_instr < N_INSTR; hash_instr = hash_instr + 1) begin
      act_hash_any_b0 = act_hash_any_b0 | act_bank0_q[ACTL_W*hash_instr+CTL_HASH_OP];
      act_hash_any_b1 = act_hash_any_b1 | act_bank1_q[ACTL_W*hash_instr+CTL_HASH_OP];
    end
  end

  // instruction memory
  wire [INS_W-1:0] imem_word_c9;
  wire imem_dbe_c9;

  kmap_act_imem u_imem_port (
      .clk           (clk),
      .gclk_imem     (gclk_imem),
      .rst_n         (rst_n),
      .stg_id        (stg_id),
      .slot_phase    (slot_phase),
      .slot_hold     (slot_hold),
      .prs_epoch     (prs_epoch),
      .csr_cfg_copy  (csr_cfg_copy),
      .csr_tbl_req   (csr_tbl_req),
      .csr_tbl_tgt   (csr_tbl_tgt),
      .csr_tbl_op    (csr_tbl_op),
      .csr_tbl_view  (csr_tbl_view),
      .csr_tbl_stage (csr_tbl_stage),
      .csr_tbl_index (csr_tbl_index),
      .csr_tbl_wdata (csr_tbl_wdata),
      .act_tbl_ack   (act_tbl_ack),
      .act_tbl_rdata (act_tbl_rdata),
      .act_tbl_sbe   (act_tbl_sbe),
      .act_tbl_dbe   (act_tbl_dbe),
      .act_sweep_done(act_sweep_done),
      .act_copy_busy (act_copy_busy),
      .seq_hit_c5    (seq_hit_c5),
      .seq_instr_c5  (seq_instr_c5),
      .seq_epoch_c5  (seq_epoch_c5),
      .seq_ins_rd_c6 (seq_ins_rd_c6),
      .seq_instr_c6  (seq_instr_c6),
      .seq_epoch_c6  (seq_epoch_c6),
      .imem_word_c9  (imem_word_c9),
      .imem_dbe_c9   (imem_dbe_c9),
      .act_err_sbe   (act_err_sbe),
      .act_err_dbe   (act_err_dbe),
      .act_err_loc   (act_err_loc),
      .act_mem_en    (act_mem_en),
      .imem_bank_en  (act_imem_en)
  );

  kmap_act_vliw u_vliw (
      .clk             (clk),
      .gclk_act        (gclk_act),
      .gclk_slot10     (gclk_slot10),
      .gclk_out        (gclk_out),
      .rst_n           (rst_n),
      .stg_id          (stg_id),
      .slot_phase      (slot_phase),
      .slot_hold       (slot_hold),
      .seq_vld_c8      (seq_vld_c8),
      .seq_phv_c8      (seq_phv_c8),
      .seq_hv_c8       (seq_hv_c8),
      .seq_md_c8       (seq_md_c8),
      .seq_run_c8      (seq_run_c8),
      .seq_used_c8     (seq_used_c8),
      .seq_hit_c8      (seq_hit_c8),
      .seq_ntbl_c8     (seq_ntbl_c8),
      .seq_def_instr_c8(seq_def_instr_c8),
      .seq_def_ad_c8   (seq_def_ad_c8),
      .seq_def_ntbl_c8 (seq_def_ntbl_c8),
      .seq_hop_c8      (seq_hop_c8),
      .seq_hash0_c8    (seq_hash0_c8),
      .seq_hash1_c8    (seq_hash1_c8),
      .em_ad_c9        (em_ad_c9),
      .em_ad_dbe_c9    (em_ad_dbe_c9),
      .imem_word_c9    (imem_word_c9),
      .imem_dbe_c9     (imem_dbe_c9),
      .act_cancel_c9   (act_cancel_c9),
      .sfu_res_vld_c11 (sfu_res_vld_c11),
      .sfu_res_cont_c11(sfu_res_cont_c11),
      .sfu_res_val_c11 (sfu_res_val_c11),
      .mtr_col_vld_c11 (mtr_col_vld_c11),
      .mtr_col_cont_c11(mtr_col_cont_c11),
      .mtr_col_c11     (mtr_col_c11),
      .sfu_pkt_dbe_c11 (sfu_pkt_dbe_c11),
      .mtr_pkt_dbe_c11 (mtr_pkt_dbe_c11),
      .act_vld_o       (act_vld_o),
      .act_phv_o       (act_phv_o),
      .act_hv_o        (act_hv_o),
      .act_md_o        (act_md_o),
      .act_epochs_o    (act_epochs_o),
      .act_passes_o    (act_passes_o),
      .act_reaches_o   (act_reaches_o),
      .act_vliw_en     (act_vliw_en),
      .vliw_slot_en    (act_slot_en)
  );

endmodule
