module kmap_seq (
    clk,
    gclk_slot2,
    gclk_slot4,
    gclk_slot6,
    gclk_slot8,
    gclk_match,
    gclk_imem,
    gclk_cfg,
    rst_n,
    stg_id,
    slot_phase,
    slot_hold,
    prs_epoch,
    csr_cfg_wr,
    csr_cfg_rd,
    csr_cfg_addr,
    csr_cfg_wdata,
    csr_cfg_copy,
    seq_cfg_rdata,
    seq_cfg_hit,
    seq_cfg_en,
    stg_vld_i,
    stg_phv_i,
    stg_hv_i,
    stg_md_i,
    kx_phv_c0,
    kx_hash0_c2,
    kx_hash1_c2,
    seq_xapply_c2,
    seq_epoch_c2,
    seq_look_group_c0,
    seq_active_c1,
    seq_run_c1,
    seq_xapply_c1,
    seq_tapply_c1,
    seq_tepoch_c1,
    em_xhit_c5,
    em_xdbe_c5,
    em_xinstr_c5,
    em_xext_c5,
    tc_hit_c5,
    tc_instr_c5,
    tc_ext_c5,
    seq_instr_c5,
    seq_epoch_c5,
    act_ctl_c5,
    seq_ad_rd_c6,
    seq_ad_ptr_c6,
    seq_ad_tern_c6,
    seq_epoch_c6,
    seq_rmw_req_c6,
    seq_rmw_idx_c6,
    seq_sfu_prog_c6,
    seq_ins_rd_c6,
    seq_instr_c6,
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
    seq_slot_en,
    seq_match_en,
    seq_imem_en
);

  // the shared figures are included whole, each module uses a few
  // verilator lint_off UNUSEDPARAM
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer GW_W = 32;
  localparam integer N_GW = 2;
  localparam integer AD_W = MU_PAY_W;
  localparam integer CRC_W = 32;
  localparam integer CONT_NUM_W = 7;
  localparam integer RMW_IDX_W = SFU_IDX_W;
  localparam integer SFU_PROG_W = 2;
  localparam integer HASH_IDX_LO = CRC_W - RMW_IDX_W;

  // program word of one bank
  localparam integer SQC_CTRL_LO = 0;
  localparam integer SQC_CTRL_W = SEQC_TFIRST + 1;
  localparam integer SQC_MODE_LO = 4;
  localparam integer SQC_APT_LO = 6;
  localparam integer SQC_APF_LO = 8;
  localparam integer SQC_SKIP = 10;
  localparam integer SQC_FNEXT_LO = 11;
  localparam integer SQC_GW_LO = 15;
  localparam integer SQC_GW_CONT = 0;
  localparam integer SQC_GW_OP = 7;
  localparam integer SQC_GW_MASK = 9;
  localparam integer SQC_GW_CONST = 41;
  localparam integer SQC_GW_W = 73;
  localparam integer SQC_DEFCTL_LO = SQC_GW_LO + N_GW * SQC_GW_W;
  localparam integer SQC_IDX_LO = SQC_DEFCTL_LO + CTL_USED_W;
  localparam integer SQC_IDX_W = N_RMW * CONT_NUM_W;
  localparam integer SQC_DEFINS_LO = SQC_IDX_LO + SQC_IDX_W;
  localparam integer SQC_DEFAD_LO = SQC_DEFINS_LO + INS_W;
  localparam integer SQC_W = SQC_DEFAD_LO + AD_W;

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

  // verilator lint_off UNUSEDSIGNAL
  // the free clock is read only by the bound checker
  input wire clk;
  // verilator lint_on UNUSEDSIGNAL
  input wire gclk_slot2;
  input wire gclk_slot4;
  input wire gclk_slot6;
  input wire gclk_slot8;
  input wire gclk_match;
  input wire gclk_imem;
  input wire gclk_cfg;
  input wire rst_n;
  input wire [2:0] stg_id;
  input wire slot_phase;
  input wire slot_hold;
  input wire prs_epoch;
  input wire csr_cfg_wr;
  input wire csr_cfg_rd;
  input wire [13:0] csr_cfg_addr;
  input wire [31:0] csr_cfg_wdata;
  input wire csr_cfg_copy;
  output reg [31:0] seq_cfg_rdata;
  output reg seq_cfg_hit;
  output wire seq_cfg_en;
  input wire stg_vld_i;
  input wire [PHV_W-1:0] stg_phv_i;
  input wire [N_HDR-1:0] stg_hv_i;
  input wire [MD_W-1:0] stg_md_i;
  input wire [PHV_W-1:0] kx_phv_c0;
  // verilator lint_off UNUSEDSIGNAL
  // the stateful, meter and counter indexes use the top hash bits
  input wire [CRC_W-1:0] kx_hash0_c2;
  input wire [CRC_W-1:0] kx_hash1_c2;
  // verilator lint_on UNUSEDSIGNAL
  output reg seq_xapply_c2;
  output wire seq_epoch_c2;
  output wire [N_ISO_GROUP-1:0] seq_look_group_c0;
  output wire seq_active_c1;
  output wire seq_run_c1;
  output wire seq_xapply_c1;
  output wire seq_tapply_c1;
  output wire seq_tepoch_c1;
  input wire em_xhit_c5;
  input wire em_xdbe_c5;
  input wire [4:0] em_xinstr_c5;
  // verilator lint_off UNUSEDSIGNAL
  // immediate bits 47:40 are reserved
  input wire [MU_EXT_W-1:0] em_xext_c5;
  input wire [MU_EXT_W-1:0] tc_ext_c5;
  // verilator lint_on UNUSEDSIGNAL
  input wire tc_hit_c5;
  input wire [4:0] tc_instr_c5;
  output wire [4:0] seq_instr_c5;
  output wire seq_epoch_c5;
  // verilator lint_off UNUSEDSIGNAL
  // control bits 31:21 are reserved
  input wire [CTL_W-1:0] act_ctl_c5;
  // verilator lint_on UNUSEDSIGNAL
  output reg seq_ad_rd_c6;
  output reg [EXT_AD_W-1:0] seq_ad_ptr_c6;
  output reg seq_ad_tern_c6;
  output reg seq_epoch_c6;
  output reg [N_RMW-1:0] seq_rmw_req_c6;
  output reg [N_RMW*RMW_IDX_W-1:0] seq_rmw_idx_c6;
  output reg [N_SFU*SFU_PROG_W-1:0] seq_sfu_prog_c6;
  output reg seq_ins_rd_c6;
  output reg [4:0] seq_instr_c6;
  output reg seq_vld_c8;
  output reg [PHV_W-1:0] seq_phv_c8;
  output reg [N_HDR-1:0] seq_hv_c8;
  output reg [MD_W-1:0] seq_md_c8;
  output reg seq_run_c8;
  output reg [N_ISO_GROUP-1:0] seq_used_c8;
  output reg seq_hit_c8;
  output reg [CTL_NTBL_W-1:0] seq_ntbl_c8;
  output wire [INS_W-1:0] seq_def_instr_c8;
  output wire [AD_W-1:0] seq_def_ad_c8;
  output wire [CTL_NTBL_W-1:0] seq_def_ntbl_c8;
  output wire [N_SEQ_SLOT-1:0] seq_slot_en;
  output wire seq_match_en;
  output wire seq_imem_en;

  // verilator lint_off UNUSEDSIGNAL
  // the default ad_en is kept for readback only
  reg [SQC_W-1:0] seq_bank0_q;
  reg [SQC_W-1:0] seq_bank1_q;
  // verilator lint_on UNUSEDSIGNAL
  wire [SQC_W-1:0] seq_active;
  wire [SQC_W-1:0] seq_shadow;
  reg [SQC_W-1:0] seq_shadow_next;
  wire [SQC_W-1:0] seq_shadow_load;
  wire seq_shadow_en;

  wire seq_cfg_match;
  wire seq_cfg_view;
  wire [8:0] seq_cfg_word;
  wire [SQC_W-1:0] seq_cfg_bank;
  wire seq_cfg_gw;
  reg seq_cfg_known;
  reg [31:0] seq_cfg_value;

  // program access
  assign seq_cfg_match = csr_cfg_addr[13:10] == RGN_STAGE0[15:12] + {1'b0, stg_id};
  assign seq_cfg_view = csr_cfg_addr[VIEW_BIT-2];
  assign seq_cfg_word = csr_cfg_addr[8:0];
  assign seq_active = prs_epoch ? seq_bank1_q : seq_bank0_q;
  assign seq_shadow = prs_epoch ? seq_bank0_q : seq_bank1_q;
  assign seq_cfg_bank = seq_cfg_view ? seq_active : seq_shadow;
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

  assign seq_shadow_en = csr_cfg_copy |
      (csr_cfg_wr & seq_cfg_match & ~seq_cfg_view & seq_cfg_known);
  assign seq_shadow_load = csr_cfg_copy ? seq_active : seq_shadow_next;

  // the answer registers return to zero in the cycle after a hit
  assign seq_cfg_en = csr_cfg_copy | ((csr_cfg_wr | csr_cfg_rd) & seq_cfg_match) | seq_cfg_hit;

  // SEQ_CTRL resets to bypass in both banks
  always @(posedge gclk_cfg or negedge rst_n) begin
    if (!rst_n) begin
      seq_bank0_q <= {{(SQC_W - 1) {1'b0}}, 1'b1} << (SQC_CTRL_LO + SEQC_BYPASS);
      seq_bank1_q <= {{(SQC_W - 1) {1'b0}}, 1'b1} << (SQC_CTRL_LO + SEQC_BYPASS);
    end else if (seq_shadow_en) begin
      if (prs_epoch) begin
        seq_bank0_q <= seq_shadow_load;
      end else begin
        seq_bank1_q <= seq_shadow_load;
      end
    end
  end

  always @(posedge gclk_cfg or negedge rst_n) begin
    if (!rst_n) begin
      seq_cfg_hit   <= 1'b0;
      seq_cfg_rdata <= 32'd0;
    end else begin
      seq_cfg_hit   <= (csr_cfg_wr | csr_cfg_rd) & seq_cfg_match & seq_cfg_known;
      seq_cfg_rdata <= (csr_cfg_rd & seq_cfg_match & seq_cfg_known) ? seq_cfg_value : 32'd0;
    end
  end

  // cycle 0: gateway conditions
  // verilator lint_off UNUSEDSIGNAL
  // only the gateway and control fields are used in cycles 0 and 1
  wire [SQC_W-1:0] seq_prog_c0;
  // verilator lint_on UNUSEDSIGNAL
  wire [ GW_W-1:0] seq_cont_c0 [0:N_CONT-1];
  reg  [ N_GW-1:0] seq_cond_c0;
  reg  [ N_GW-1:0] seq_cond_c1;

  assign seq_prog_c0 = stg_md_i[MD_EPOCH] ? seq_bank1_q : seq_bank0_q;

  genvar cont;
  generate
    for (cont = 0; cont < N_CONT; cont = cont + 1) begin : g_cont
      if (cont < CONT_H_BASE) begin : g_byte
        assign seq_cont_c0[cont] = {{(GW_W - 8) {1'b0}}, kx_phv_c0[PHV_B_LO+8*cont+:8]};
      end else if (cont < CONT_W_BASE) begin : g_half
        assign seq_cont_c0[cont] = {
          {(GW_W - 16) {1'b0}}, kx_phv_c0[PHV_H_LO+16*(cont-CONT_H_BASE)+:16]
        };
      end else begin : g_word
        assign seq_cont_c0[cont] = kx_phv_c0[PHV_W_LO+32*(cont-CONT_W_BASE)+:32];
      end
    end
  endgenerate

  genvar gw;
  generate
    for (gw = 0; gw < N_GW; gw = gw + 1) begin : g_gw
      wire [6:0] cont_sel;
      wire [1:0] op;
      wire [GW_W-1:0] field;
      wire [GW_W-1:0] value;
      wire [GW_W-1:0] limit;

      assign cont_sel = seq_prog_c0[SQC_GW_LO+SQC_GW_W*gw+SQC_GW_CONT+:7];
      assign op = seq_prog_c0[SQC_GW_LO+SQC_GW_W*gw+SQC_GW_OP+:2];
      assign limit = seq_prog_c0[SQC_GW_LO+SQC_GW_W*gw+SQC_GW_CONST+:GW_W];

      // container numbers 96 to 127 read as zero
      assign field = (cont_sel < N_CONT[6:0]) ? seq_cont_c0[cont_sel] : {GW_W{1'b0}};
      assign value = field & seq_prog_c0[SQC_GW_LO+SQC_GW_W*gw+SQC_GW_MASK+:GW_W];

      always @* begin
        case (op)
          GW_EQ:   seq_cond_c0[gw] = value == limit;
          GW_NE:   seq_cond_c0[gw] = value != limit;
          GW_LT:   seq_cond_c0[gw] = value < limit;
          default: seq_cond_c0[gw] = value >= limit;
        endcase
      end
    end
  endgenerate

  // every use of the conditions is qualified by seq_active_c1
  always @(posedge gclk_match or negedge rst_n) begin
    if (!rst_n) begin
      seq_cond_c1 <= {N_GW{1'b0}};
    end else if (!slot_hold && !slot_phase && seq_active_c1) begin
      seq_cond_c1 <= seq_cond_c0;
    end
  end

  // cycle 1: what applies
  wire [1:0] seq_mode_c1;
  wire [1:0] seq_apply_c1;
  wire [3:0] seq_ntbl_in_c1;
  reg seq_gate_c1;
  wire seq_skip_c1;
  wire seq_tapply_run_c1;
  reg [MD_W-1:0] seq_md_c1;

  assign seq_mode_c1 = seq_prog_c0[SQC_MODE_LO+:2];
  assign seq_ntbl_in_c1 = stg_md_i[MD_NTBL_LO+:MD_NTBL_W];

  always @* begin
    case (seq_mode_c1)
      GWM_TRUE: seq_gate_c1 = 1'b1;
      GWM_C0:   seq_gate_c1 = seq_cond_c1[0];
      GWM_AND:  seq_gate_c1 = seq_cond_c1[0] & seq_cond_c1[1];
      default:  seq_gate_c1 = seq_cond_c1[0] | seq_cond_c1[1];
    endcase
  end

  // The look flag leaves out the valid bit, so that it holds between headers
  // and the key operands it isolates change only when a header arrives.
  wire seq_look_c0;

  assign seq_look_c0 = ~stg_md_i[MD_DROP] & ~seq_prog_c0[SQC_CTRL_LO+SEQC_BYPASS] &
      (seq_ntbl_in_c1 <= {1'b0, stg_id});
  assign seq_active_c1 = stg_vld_i & seq_look_c0;

  // The flag copies of the crossbar isolation take the bypass bits from
  // their own flops, which stop synthesis from merging them into one net of
  // 1,792 loads. The keep attribute stops the flops from being merged.
  wire seq_reach_c0;

  assign seq_reach_c0 = ~stg_md_i[MD_DROP] & (seq_ntbl_in_c1 <= {1'b0, stg_id});

  genvar group;
  generate
    for (group = 0; group < N_ISO_GROUP; group = group + 1) begin : g_look
      reg run0_q;
      reg run1_q;

      (* keep *)
      always @(posedge gclk_cfg or negedge rst_n) begin
        if (!rst_n) begin
          run0_q <= 1'b0;
          run1_q <= 1'b0;
        end else if (seq_shadow_en) begin
          if (prs_epoch) begin
            run0_q <= ~seq_shadow_load[SQC_CTRL_LO+SEQC_BYPASS];
          end else begin
            run1_q <= ~seq_shadow_load[SQC_CTRL_LO+SEQC_BYPASS];
          end
        end
      end

      assign seq_look_group_c0[group] = seq_reach_c0 & (stg_md_i[MD_EPOCH] ? run1_q : run0_q);
    end
  endgenerate
  assign seq_skip_c1 = ~seq_gate_c1 & seq_prog_c0[SQC_SKIP];
  assign seq_run_c1 = seq_active_c1 & ~seq_skip_c1;
  assign seq_apply_c1 = seq_gate_c1 ? seq_prog_c0[SQC_APT_LO+:2] : seq_prog_c0[SQC_APF_LO+:2];
  assign seq_xapply_c1 = seq_run_c1 & seq_prog_c0[SQC_CTRL_LO+SEQC_XEN] & seq_apply_c1[0];
  assign seq_tapply_run_c1 = seq_run_c1 & seq_prog_c0[SQC_CTRL_LO+SEQC_TEN] & seq_apply_c1[1];

  // the ternary key register loads at the end of cycle 1
  assign seq_tapply_c1 = seq_tapply_run_c1 & slot_phase;
  assign seq_tepoch_c1 = stg_md_i[MD_EPOCH];

  always @* begin
    seq_md_c1 = stg_md_i;
    if (seq_active_c1 && seq_skip_c1) begin
      seq_md_c1[MD_NTBL_LO+:MD_NTBL_W] = seq_prog_c0[SQC_FNEXT_LO+:4];
    end
  end

  // slot registers, cycles 2 to 5
  wire seq_slot_end;
  reg seq_vld_c2;
  reg seq_run_c2;
  reg seq_tapply_c2;
  reg [PHV_W-1:0] seq_phv_c2;
  reg [N_HDR-1:0] seq_hv_c2;
  reg [MD_W-1:0] seq_md_c2;
  reg seq_vld_c4;
  reg seq_run_c4;
  reg seq_xapply_c4;
  reg seq_tapply_c4;
  reg [PHV_W-1:0] seq_phv_c4;
  reg [N_HDR-1:0] seq_hv_c4;
  reg [MD_W-1:0] seq_md_c4;
  reg [RMW_IDX_W-1:0] seq_hidx0_c4;
  reg [RMW_IDX_W-1:0] seq_hidx1_c4;

  assign seq_slot_end = slot_phase & ~slot_hold;
  assign seq_epoch_c2 = seq_md_c2[MD_EPOCH];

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

  always @(posedge gclk_slot2) begin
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

  always @(posedge gclk_slot4) begin
    if (seq_slot_end && seq_vld_c2) begin
      seq_phv_c4 <= seq_phv_c2;
      seq_hv_c4  <= seq_hv_c2;
      seq_md_c4  <= seq_md_c2;
    end
  end

  // hash indexes of the stateful, meter and counter requests
  always @(posedge gclk_match) begin
    if (seq_slot_end && seq_run_c2) begin
      seq_hidx0_c4 <= kx_hash0_c2[HASH_IDX_LO+:RMW_IDX_W];
      seq_hidx1_c4 <= kx_hash1_c2[HASH_IDX_LO+:RMW_IDX_W];
    end
  end

  // cycle 4: index containers, low bits of the vector as the stage received it
  wire [RMW_IDX_W-1:0] seq_clow_c4[0:N_CONT-1];
  wire [SQC_IDX_W-1:0] seq_idx_sel_c4;
  reg [N_RMW*RMW_IDX_W-1:0] seq_cidx_c5;
  reg [N_RMW*RMW_IDX_W-1:0] seq_cidx_c4;
  integer idx_client;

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

  assign seq_idx_sel_c4 = seq_md_c4[MD_EPOCH] ? seq_bank1_q[SQC_IDX_LO+:SQC_IDX_W] :
      seq_bank0_q[SQC_IDX_LO+:SQC_IDX_W];

  always @* begin
    for (idx_client = 0; idx_client < N_RMW; idx_client = idx_client + 1) begin
      if (seq_idx_sel_c4[CONT_NUM_W*idx_client+:CONT_NUM_W] < N_CONT[CONT_NUM_W-1:0]) begin
        seq_cidx_c4[RMW_IDX_W*idx_client+:RMW_IDX_W] =
            seq_clow_c4[seq_idx_sel_c4[CONT_NUM_W*idx_client+:CONT_NUM_W]];
      end else begin
        seq_cidx_c4[RMW_IDX_W*idx_client+:RMW_IDX_W] = {RMW_IDX_W{1'b0}};
      end
    end
  end

  always @(posedge gclk_match) begin
    if (!slot_phase && !slot_hold && seq_run_c4) begin
      seq_cidx_c5 <= seq_cidx_c4;
    end
  end

  // cycle 5: resolution by table priority
  wire [CTL_USED_W-1:0] seq_def_ctl_c5;
  wire seq_tfirst_c5;
  wire seq_xwin_c5;
  wire seq_twin_c5;
  wire seq_tern_c5;
  wire seq_hit_c5;
  wire [MU_EXT_W-1:0] seq_ext_c5;
  wire [CTL_USED_W-1:0] seq_ctl_c5;
  wire [CTL_NTBL_W-1:0] seq_ntbl_c5;
  reg [MD_W-1:0] seq_md_c5;

  assign seq_epoch_c5 = seq_md_c4[MD_EPOCH];
  assign seq_def_ctl_c5 = seq_epoch_c5 ? seq_bank1_q[SQC_DEFCTL_LO+:CTL_USED_W] :
      seq_bank0_q[SQC_DEFCTL_LO+:CTL_USED_W];
  assign seq_tfirst_c5 = seq_epoch_c5 ? seq_bank1_q[SQC_CTRL_LO+SEQC_TFIRST] :
      seq_bank0_q[SQC_CTRL_LO+SEQC_TFIRST];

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

  // side-effect requests of the action that runs, the default action has no immediates
  wire [N_RMW-1:0] seq_rmw_en_c5;
  wire [N_RMW*CTL_SRC_W-1:0] seq_rmw_src_c5;
  wire [N_RMW*RMW_IDX_W-1:0] seq_rmw_imm_c5;
  wire [N_RMW*RMW_IDX_W-1:0] seq_rmw_hash_c5;
  reg [N_RMW*RMW_IDX_W-1:0] seq_rmw_idx_c5;
  // verilator lint_off UNUSEDSIGNAL
  // the action data pointer and the reserved bits are no index
  wire [MU_EXT_W-1:0] seq_imm_c5;
  // verilator lint_on UNUSEDSIGNAL
  integer req_client;

  assign seq_imm_c5 = seq_hit_c5 ? seq_ext_c5 : {MU_EXT_W{1'b0}};

  assign seq_rmw_en_c5 = {
    seq_ctl_c5[CTL_CNT_EN], seq_ctl_c5[CTL_MTR_EN], seq_ctl_c5[CTL_SFU1_EN], seq_ctl_c5[CTL_SFU0_EN]
  } & {N_RMW{seq_run_c4}};
  assign seq_rmw_src_c5 = {
    seq_ctl_c5[CTL_CNT_SRC_LO+:CTL_SRC_W],
    seq_ctl_c5[CTL_MTR_SRC_LO+:CTL_SRC_W],
    seq_ctl_c5[CTL_SFU1_SRC_LO+:CTL_SRC_W],
    seq_ctl_c5[CTL_SFU0_SRC_LO+:CTL_SRC_W]
  };
  assign seq_rmw_imm_c5 = {
    {(RMW_IDX_W - CNT_IDX_W) {1'b0}},
    seq_imm_c5[EXT_CNT_LO+:CNT_IDX_W],
    {(RMW_IDX_W - MTR_IDX_W) {1'b0}},
    seq_imm_c5[EXT_MTR_LO+:MTR_IDX_W],
    seq_imm_c5[EXT_REG_LO+:EXT_REG_W],
    seq_imm_c5[EXT_REG_LO+:EXT_REG_W]
  };
  assign seq_rmw_hash_c5 = {
    {(RMW_IDX_W - CNT_IDX_W) {1'b0}},
    seq_hidx1_c4[RMW_IDX_W-1-:CNT_IDX_W],
    {(RMW_IDX_W - MTR_IDX_W) {1'b0}},
    seq_hidx0_c4[RMW_IDX_W-1-:MTR_IDX_W],
    seq_hidx1_c4,
    seq_hidx0_c4
  };

  always @* begin
    for (req_client = 0; req_client < N_RMW; req_client = req_client + 1) begin
      case (seq_rmw_src_c5[CTL_SRC_W*req_client+:CTL_SRC_W])
        SRC_IMM:
        seq_rmw_idx_c5[RMW_IDX_W*req_client+:RMW_IDX_W] =
            seq_rmw_imm_c5[RMW_IDX_W*req_client+:RMW_IDX_W];
        SRC_HASH:
        seq_rmw_idx_c5[RMW_IDX_W*req_client+:RMW_IDX_W] =
            seq_rmw_hash_c5[RMW_IDX_W*req_client+:RMW_IDX_W];
        SRC_CONT:
        seq_rmw_idx_c5[RMW_IDX_W*req_client+:RMW_IDX_W] =
            seq_cidx_c5[RMW_IDX_W*req_client+:RMW_IDX_W];
        default: seq_rmw_idx_c5[RMW_IDX_W*req_client+:RMW_IDX_W] = {RMW_IDX_W{1'b0}};
      endcase
    end
    // meter and counter indexes are nine bits wide
    seq_rmw_idx_c5[RMW_IDX_W*RMW_MTR+MTR_IDX_W+:RMW_IDX_W-MTR_IDX_W] = {(RMW_IDX_W - MTR_IDX_W) {1'b0}};
    seq_rmw_idx_c5[RMW_IDX_W*RMW_CNT+CNT_IDX_W+:RMW_IDX_W-CNT_IDX_W] = {(RMW_IDX_W - CNT_IDX_W) {1'b0}};
  end

  // slot registers, cycles 6 to 9
  reg seq_vld_c6;
  reg seq_run_c6;
  reg seq_hit_c6;
  reg [CTL_NTBL_W-1:0] seq_ntbl_c6;
  reg [PHV_W-1:0] seq_phv_c6;
  reg [N_HDR-1:0] seq_hv_c6;
  reg [MD_W-1:0] seq_md_c6;

  // instruction and action data reads of a hit
  always @(posedge gclk_imem or negedge rst_n) begin
    if (!rst_n) begin
      seq_ad_rd_c6   <= 1'b0;
      seq_ad_ptr_c6  <= {EXT_AD_W{1'b0}};
      seq_ad_tern_c6 <= 1'b0;
      seq_ins_rd_c6  <= 1'b0;
      seq_instr_c6   <= 5'd0;
    end else if (seq_slot_end) begin
      seq_ad_rd_c6  <= seq_hit_c5 & seq_ctl_c5[CTL_AD_EN];
      seq_ins_rd_c6 <= seq_hit_c5;
      if (seq_hit_c5) begin
        seq_ad_ptr_c6  <= seq_ext_c5[EXT_AD_LO+:EXT_AD_W];
        seq_ad_tern_c6 <= seq_tern_c5;
        seq_instr_c6   <= seq_instr_c5;
      end
    end
  end

  // The epoch of cycle 6 stays with the carriage, because the default
  // action's stateful, meter and counter requests use it without a hit.
  always @(posedge gclk_slot6 or negedge rst_n) begin
    if (!rst_n) begin
      seq_epoch_c6 <= 1'b0;
      seq_rmw_req_c6 <= {N_RMW{1'b0}};
      seq_vld_c6 <= 1'b0;
      seq_run_c6 <= 1'b0;
      seq_hit_c6 <= 1'b0;
      seq_ntbl_c6 <= {CTL_NTBL_W{1'b0}};
    end else if (seq_slot_end) begin
      seq_rmw_req_c6 <= seq_rmw_en_c5;
      if (seq_run_c4) begin
        seq_epoch_c6 <= seq_epoch_c5;
      end
      seq_vld_c6  <= seq_vld_c4;
      seq_run_c6  <= seq_run_c4;
      seq_hit_c6  <= seq_hit_c5;
      seq_ntbl_c6 <= seq_ntbl_c5;
    end
  end

  always @(posedge gclk_slot6) begin
    if (seq_slot_end && seq_vld_c4) begin
      seq_phv_c6 <= seq_phv_c4;
      seq_hv_c6  <= seq_hv_c4;
      seq_md_c6  <= seq_md_c5;
    end
    if (seq_slot_end && (|seq_rmw_en_c5)) begin
      seq_rmw_idx_c6 <= seq_rmw_idx_c5;
      seq_sfu_prog_c6 <= {
        seq_ctl_c5[CTL_SFU1_PROG_LO+:SFU_PROG_W], seq_ctl_c5[CTL_SFU0_PROG_LO+:SFU_PROG_W]
      };
    end
  end

  always @(posedge gclk_slot8 or negedge rst_n) begin
    if (!rst_n) begin
      seq_vld_c8  <= 1'b0;
      seq_run_c8  <= 1'b0;
      seq_hit_c8  <= 1'b0;
      seq_ntbl_c8 <= {CTL_NTBL_W{1'b0}};
    end else if (seq_slot_end) begin
      seq_vld_c8  <= seq_vld_c6;
      seq_run_c8  <= seq_run_c6;
      seq_hit_c8  <= seq_hit_c6;
      seq_ntbl_c8 <= seq_ntbl_c6;
    end
  end

  // Run flag of the vector held in cycle 8, kept until the next header. One
  // copy drives the isolation of each group, and keep holds the copies apart.
  generate
    for (group = 0; group < N_ISO_GROUP; group = group + 1) begin : g_used
      (* keep *)
      always @(posedge gclk_slot8 or negedge rst_n) begin
        if (!rst_n) begin
          seq_used_c8[group] <= 1'b0;
        end else if (seq_slot_end && seq_vld_c6) begin
          seq_used_c8[group] <= seq_run_c6;
        end
      end
    end
  endgenerate

  always @(posedge gclk_slot8) begin
    if (seq_slot_end && seq_vld_c6) begin
      seq_phv_c8 <= seq_phv_c6;
      seq_hv_c8  <= seq_hv_c6;
      seq_md_c8  <= seq_md_c6;
    end
  end

  // clock bank enables
  assign seq_slot_en = {N_SEQ_SLOT{seq_slot_end}} & {
    seq_vld_c6 | seq_vld_c8, seq_vld_c4 | seq_vld_c6, seq_vld_c2 | seq_vld_c4, stg_vld_i | seq_vld_c2
  };
  assign seq_match_en = ~slot_hold & (slot_phase ? seq_run_c2 : seq_active_c1 | seq_run_c4);
  assign seq_imem_en = seq_slot_end & (seq_hit_c5 | seq_ins_rd_c6);

  // default action of the packet epoch
  wire seq_epoch_c8;

  assign seq_epoch_c8 = seq_md_c8[MD_EPOCH];
  assign seq_def_instr_c8 = seq_epoch_c8 ? seq_bank1_q[SQC_DEFINS_LO+:INS_W] :
      seq_bank0_q[SQC_DEFINS_LO+:INS_W];
  assign seq_def_ad_c8 = seq_epoch_c8 ? seq_bank1_q[SQC_DEFAD_LO+:AD_W] :
      seq_bank0_q[SQC_DEFAD_LO+:AD_W];
  assign seq_def_ntbl_c8 = seq_epoch_c8 ?
      seq_bank1_q[SQC_DEFCTL_LO+CTL_NTBL_LO+:CTL_NTBL_W] :
      seq_bank0_q[SQC_DEFCTL_LO+CTL_NTBL_LO+:CTL_NTBL_W];

endmodule
