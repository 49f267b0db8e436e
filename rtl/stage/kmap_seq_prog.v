module kmap_seq_prog (
    gclk_cfg,
    rst_n,
    csr_cfg_sel,
    prs_epoch,
    csr_cfg_pass,
    csr_cfg_wr,
    csr_cfg_rd,
    csr_cfg_addr,
    csr_cfg_wdata,
    csr_cfg_copy,
    seq_cfg_rdata,
    seq_cfg_hit,
    seq_cfg_en,
    seq_bank0_q,
    seq_bank1_q,
    seq_shadow_en,
    seq_shadow_bypass
);

  // shared constants, partly used
  // verilator lint_off UNUSEDPARAM
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  `include "kmap_seq_word.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [8:0] WORD_CTRL = SEQ_CTRL[10:2];
  localparam [8:0] WORD_MODE = SEQ_GW_MODE[10:2];
  localparam [8:0] WORD_GW0_SEL = SEQ_GW0_SEL[10:2];
  localparam [8:0] WORD_GW0_MASK = SEQ_GW0_MASK[10:2];
  localparam [8:0] WORD_GW0_CONST = SEQ_GW0_CONST[10:2];
  localparam [8:0] WORD_GW1_SEL = SEQ_GW1_SEL[10:2];
  localparam [8:0] WORD_GW1_MASK = SEQ_GW1_MASK[10:2];
  localparam [8:0] WORD_GW1_CONST = SEQ_GW1_CONST[10:2];
  localparam [8:0] WORD_DEF_CTL = SEQ_DEF_CTL[10:2];
  localparam [8:0] WORD_DEF_INSTR = SEQ_DEF_INSTR[10:2];
  localparam [8:0] WORD_DEF_AD = SEQ_DEF_AD[10:2];
  localparam [8:0] WORD_IDX = SEQ_IDX[10:2];
  localparam [8:0] WORD_SEL = SEQ_SEL[10:2];

  // SEQ_CTRL resets to bypass in both banks
  localparam [SQC_W-1:0] SEQ_RESET = {{(SQC_W - 1) {1'b0}}, 1'b1} << (SQC_CTRL_LO + SEQC_BYPASS);

  input wire gclk_cfg;
  input wire rst_n;
  input wire csr_cfg_sel;
  input wire prs_epoch;
  input wire csr_cfg_pass;
  input wire csr_cfg_wr;
  input wire csr_cfg_rd;
  input wire [13:0] csr_cfg_addr;
  input wire [31:0] csr_cfg_wdata;
  input wire csr_cfg_copy;
  output wire [31:0] seq_cfg_rdata;
  output wire seq_cfg_hit;
  output wire seq_cfg_en;
  output wire [N_PASS*SQC_W-1:0] seq_bank0_q;
  output wire [N_PASS*SQC_W-1:0] seq_bank1_q;
  output wire seq_shadow_en;
  output reg [N_PASS-1:0] seq_shadow_bypass;

  wire [SQC_W-1:0] seq_shadow;
  reg [SQC_W-1:0] seq_shadow_next;
  wire [N_PASS*SQC_W-1:0] seq_active_banks;
  wire [N_PASS*SQC_W-1:0] seq_shadow_banks;
  integer pass;

  wire seq_cfg_view;
  wire [8:0] seq_cfg_word;
  wire [SQC_W-1:0] seq_cfg_bank;
  wire seq_cfg_gw;
  reg seq_cfg_known;
  reg [31:0] seq_cfg_value;

  // program access
  assign seq_cfg_view = csr_cfg_addr[VIEW_BIT-2];
  assign seq_cfg_word = csr_cfg_addr[8:0];
  assign seq_cfg_gw = seq_cfg_word == WORD_GW1_SEL || seq_cfg_word == WORD_GW1_MASK ||
      seq_cfg_word == WORD_GW1_CONST;

  always @* begin
    seq_cfg_known   = 1'b1;
    seq_cfg_value   = 32'd0;
    seq_shadow_next = seq_shadow;
    if (seq_cfg_word == WORD_CTRL) begin
      seq_cfg_value[SQC_CTRL_W-1:0] = seq_cfg_bank[SQC_CTRL_LO+:SQC_CTRL_W];
      seq_shadow_next[SQC_CTRL_LO+:SQC_CTRL_W] = csr_cfg_wdata[SQC_CTRL_W-1:0];
    end else if (seq_cfg_word == WORD_MODE) begin
      seq_cfg_value[6:0] = seq_cfg_bank[SQC_MODE_LO+:7];
      seq_cfg_value[11:8] = seq_cfg_bank[SQC_FNEXT_LO+:4];
      seq_shadow_next[SQC_MODE_LO+:7] = csr_cfg_wdata[6:0];
      seq_shadow_next[SQC_FNEXT_LO+:4] = csr_cfg_wdata[11:8];
    end else if (seq_cfg_word == WORD_GW0_SEL || seq_cfg_word == WORD_GW1_SEL) begin
      seq_cfg_value[6:0] = seq_cfg_bank[SQC_GW_LO+SQC_GW_W*seq_cfg_gw+SQC_GW_CONT+:7];
      seq_cfg_value[9:8] = seq_cfg_bank[SQC_GW_LO+SQC_GW_W*seq_cfg_gw+SQC_GW_OP+:2];
      seq_shadow_next[SQC_GW_LO+SQC_GW_W*seq_cfg_gw+SQC_GW_CONT+:7] = csr_cfg_wdata[6:0];
      seq_shadow_next[SQC_GW_LO+SQC_GW_W*seq_cfg_gw+SQC_GW_OP+:2] = csr_cfg_wdata[9:8];
    end else if (seq_cfg_word == WORD_GW0_MASK || seq_cfg_word == WORD_GW1_MASK) begin
      seq_cfg_value = seq_cfg_bank[SQC_GW_LO+SQC_GW_W*seq_cfg_gw+SQC_GW_MASK+:GW_W];
      seq_shadow_next[SQC_GW_LO+SQC_GW_W*seq_cfg_gw+SQC_GW_MASK+:GW_W] = csr_cfg_wdata;
    end else if (seq_cfg_word == WORD_GW0_CONST || seq_cfg_word == WORD_GW1_CONST) begin
      seq_cfg_value = seq_cfg_bank[SQC_GW_LO+SQC_GW_W*seq_cfg_gw+SQC_GW_CONST+:GW_W];
      seq_shadow_next[SQC_GW_LO+SQC_GW_W*seq_cfg_gw+SQC_GW_CONST+:GW_W] = csr_cfg_wdata;
    end else if (seq_cfg_word == WORD_DEF_CTL) begin
      seq_cfg_value[CTL_USED_W-1:0] = seq_cfg_bank[SQC_DEFCTL_LO+:CTL_USED_W];
      seq_shadow_next[SQC_DEFCTL_LO+:CTL_USED_W] = csr_cfg_wdata[CTL_USED_W-1:0];
    end else if (seq_cfg_word == WORD_IDX) begin
      seq_cfg_value[IDXC_SFU0_LO+:CONT_NUM_W] = seq_cfg_bank[SQC_IDX_LO+:CONT_NUM_W];
      seq_cfg_value[IDXC_SFU1_LO+:CONT_NUM_W] = seq_cfg_bank[SQC_IDX_LO+CONT_NUM_W+:CONT_NUM_W];
      seq_cfg_value[IDXC_MTR_LO+:CONT_NUM_W] = seq_cfg_bank[SQC_IDX_LO+2*CONT_NUM_W+:CONT_NUM_W];
      seq_cfg_value[IDXC_CNT_LO+:CONT_NUM_W] = seq_cfg_bank[SQC_IDX_LO+3*CONT_NUM_W+:CONT_NUM_W];
      seq_shadow_next[SQC_IDX_LO+:SQC_IDX_W] = {
        csr_cfg_wdata[IDXC_CNT_LO+:CONT_NUM_W],
        csr_cfg_wdata[IDXC_MTR_LO+:CONT_NUM_W],
        csr_cfg_wdata[IDXC_SFU1_LO+:CONT_NUM_W],
        csr_cfg_wdata[IDXC_SFU0_LO+:CONT_NUM_W]
      };
    end else if (seq_cfg_word == WORD_SEL) begin
      seq_cfg_value[SELC_CONT_LO+:CONT_NUM_W] = seq_cfg_bank[SQC_SEL_LO+:CONT_NUM_W];
      seq_shadow_next[SQC_SEL_LO+:CONT_NUM_W] = csr_cfg_wdata[SELC_CONT_LO+:CONT_NUM_W];
    end else if (seq_cfg_word[8:4] == WORD_DEF_INSTR[8:4]) begin
      seq_cfg_value = seq_cfg_bank[SQC_DEFINS_LO+32*seq_cfg_word[3:0]+:32];
      seq_shadow_next[SQC_DEFINS_LO+32*seq_cfg_word[3:0]+:32] = csr_cfg_wdata;
    end else if (seq_cfg_word[8:2] == WORD_DEF_AD[8:2]) begin
      seq_cfg_value = seq_cfg_bank[SQC_DEFAD_LO+32*seq_cfg_word[1:0]+:32];
      seq_shadow_next[SQC_DEFAD_LO+32*seq_cfg_word[1:0]+:32] = csr_cfg_wdata;
    end else begin
      seq_cfg_known = 1'b0;
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  kmap_prog_bank #(
      .WORD_W    (SQC_W),
      .PASSES    (N_PASS),
      .RESET_WORD(SEQ_RESET)
  ) u_bank (
      .gclk_cfg        (gclk_cfg),
      .rst_n           (rst_n),
      .prs_epoch       (prs_epoch),
      .csr_cfg_sel     (csr_cfg_sel),
      .csr_cfg_wr      (csr_cfg_wr),
      .csr_cfg_rd      (csr_cfg_rd),
      .csr_cfg_copy    (csr_cfg_copy),
      .bank_view       (seq_cfg_view),
      .bank_pass       (csr_cfg_pass),
      .bank_field      (seq_cfg_known),
      .bank_known      (seq_cfg_known),
      .bank_word_next  (seq_shadow_next),
      .bank_value      (seq_cfg_value),
      .bank_cfg_word   (seq_cfg_bank),
      .bank_shadow_word(seq_shadow),
      .bank_active_word(),
      .bank_load_word  (),
      .bank0_q         (seq_bank0_q),
      .bank1_q         (seq_bank1_q),
      .bank_rdata      (seq_cfg_rdata),
      .bank_hit        (seq_cfg_hit),
      .bank_shadow_en  (seq_shadow_en),
      .bank_cfg_en     (seq_cfg_en)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Bypass bit of each pass as the shadow load leaves it. A write changes the
  // addressed pass only, and the program copy takes both passes.
  assign seq_active_banks = prs_epoch ? seq_bank1_q : seq_bank0_q;
  assign seq_shadow_banks = prs_epoch ? seq_bank0_q : seq_bank1_q;

  always @* begin
    for (pass = 0; pass < N_PASS; pass = pass + 1) begin
      if (csr_cfg_copy) begin
        seq_shadow_bypass[pass] = seq_active_banks[SQC_W*pass+SQC_CTRL_LO+SEQC_BYPASS];
      end else if (pass[0] == csr_cfg_pass) begin
        seq_shadow_bypass[pass] = seq_shadow_next[SQC_CTRL_LO+SEQC_BYPASS];
      end else begin
        seq_shadow_bypass[pass] = seq_shadow_banks[SQC_W*pass+SQC_CTRL_LO+SEQC_BYPASS];
      end
    end
  end

endmodule
