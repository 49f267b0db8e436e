module kmap_seq_gw (
    gclk_match,
    gclk_cfg,
    rst_n,
    stg_id,
    slot_phase,
    slot_hold,
    prs_epoch,
    seq_shadow_en,
    seq_shadow_bypass,
    stg_vld_i,
    stg_md_i,
    stg_epochs_i,
    stg_passes_i,
    stg_reaches_i,
    kx_phv_c0,
    seq_prog_c0,
    seq_look_group_c0,
    seq_look_c0,
    seq_cond_c1,
    seq_mode_c1,
    seq_gate_c1,
    seq_skip_c1,
    seq_active_c0,
    seq_run_c1,
    seq_xapply_c1,
    seq_tapply_run_c1,
    seq_tapply_c1,
    seq_tepoch_c1,
    seq_md_c1
);

  // shared constants, partly used
  // verilator lint_off UNUSEDPARAM
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  `include "kmap_seq_word.vh"
  // verilator lint_on UNUSEDPARAM

  input wire gclk_match;
  input wire gclk_cfg;
  input wire rst_n;
  input wire [2:0] stg_id;
  input wire slot_phase;
  input wire slot_hold;
  input wire prs_epoch;
  input wire seq_shadow_en;
  input wire [N_PASS-1:0] seq_shadow_bypass;
  input wire stg_vld_i;
  input wire [MD_W-1:0] stg_md_i;
  input wire [N_ISO_GROUP-1:0] stg_epochs_i;
  input wire [N_ISO_GROUP-1:0] stg_passes_i;
  input wire [N_ISO_GROUP-1:0] stg_reaches_i;
  input wire [PHV_W-1:0] kx_phv_c0;
  input wire [SQC_W-1:0] seq_prog_c0;
  output wire [N_ISO_GROUP-1:0] seq_look_group_c0;
  output wire seq_look_c0;
  output reg [N_GW-1:0] seq_cond_c1;
  output wire [1:0] seq_mode_c1;
  output reg seq_gate_c1;
  output wire seq_skip_c1;
  output wire seq_active_c0;
  output wire seq_run_c1;
  output wire seq_xapply_c1;
  output wire seq_tapply_run_c1;
  output wire seq_tapply_c1;
  output wire seq_tepoch_c1;
  output reg [MD_W-1:0] seq_md_c1;

  // cycle 0 gateway conditions
  wire [GW_W-1:0] seq_cont_c0 [0:N_CONT-1];
  reg  [N_GW-1:0] seq_cond_c0;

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
      wire [CONT_NUM_W-1:0] cont_sel;
      wire [1:0] op;
      wire [GW_W-1:0] field;
      wire [GW_W-1:0] value;
      wire [GW_W-1:0] limit;

      assign cont_sel = seq_prog_c0[SQC_GW_LO+SQC_GW_W*gw+SQC_GW_CONT+:CONT_NUM_W];
      assign op = seq_prog_c0[SQC_GW_LO+SQC_GW_W*gw+SQC_GW_OP+:2];
      assign limit = seq_prog_c0[SQC_GW_LO+SQC_GW_W*gw+SQC_GW_CONST+:GW_W];

      // container numbers 96 to 127 read as zero
      assign field = (cont_sel < N_CONT[CONT_NUM_W-1:0]) ? seq_cont_c0[cont_sel] : {GW_W{1'b0}};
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

  // conditions of active headers
  always @(posedge gclk_match or negedge rst_n) begin
    if (!rst_n) begin
      seq_cond_c1 <= {N_GW{1'b0}};
    end else if (!slot_hold && !slot_phase && seq_active_c0) begin
      seq_cond_c1 <= seq_cond_c0;
    end
  end

  // cycle 1 apply decision
  wire [1:0] seq_apply_c1;
  wire [MD_NTBL_W-1:0] seq_ntbl_in_c0;

  assign seq_mode_c1 = seq_prog_c0[SQC_MODE_LO+:2];
  assign seq_ntbl_in_c0 = stg_md_i[MD_NTBL_LO+:MD_NTBL_W];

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
  assign seq_look_c0 = ~stg_md_i[MD_DROP] & ~seq_prog_c0[SQC_CTRL_LO+SEQC_BYPASS] &
      (seq_ntbl_in_c0 <= {1'b0, stg_id});
  assign seq_active_c0 = stg_vld_i & seq_look_c0;

  // Every flag copy of the crossbar isolation is formed from flops. The bypass
  // bits come from the group's own copies here, one per epoch and pass, and
  // the epoch, pass and reach bits from copies in the output register of the
  // previous stage. The keep attribute stops the flops from being merged.
  genvar group;
  generate
    for (group = 0; group < N_ISO_GROUP; group = group + 1) begin : g_look
      reg  [N_PASS-1:0] run0_q;
      reg  [N_PASS-1:0] run1_q;
      wire [N_PASS-1:0] run_epoch;

      (* keep *)
      always @(posedge gclk_cfg or negedge rst_n) begin
        if (!rst_n) begin
          run0_q <= {N_PASS{1'b0}};
          run1_q <= {N_PASS{1'b0}};
        end else if (seq_shadow_en) begin
          if (prs_epoch) begin
            run0_q <= ~seq_shadow_bypass;
          end else begin
            run1_q <= ~seq_shadow_bypass;
          end
        end
      end

      assign run_epoch = stg_epochs_i[group] ? run1_q : run0_q;
      assign seq_look_group_c0[group] = stg_reaches_i[group] & run_epoch[stg_passes_i[group]];
    end
  endgenerate

  assign seq_skip_c1 = ~seq_gate_c1 & seq_prog_c0[SQC_SKIP];
  assign seq_run_c1 = seq_active_c0 & ~seq_skip_c1;
  assign seq_apply_c1 = seq_gate_c1 ? seq_prog_c0[SQC_APT_LO+:2] : seq_prog_c0[SQC_APF_LO+:2];
  assign seq_xapply_c1 = seq_run_c1 & seq_prog_c0[SQC_CTRL_LO+SEQC_XEN] & seq_apply_c1[0];
  assign seq_tapply_run_c1 = seq_run_c1 & seq_prog_c0[SQC_CTRL_LO+SEQC_TEN] & seq_apply_c1[1];

  // ternary key load
  assign seq_tapply_c1 = seq_tapply_run_c1 & slot_phase;
  assign seq_tepoch_c1 = stg_md_i[MD_EPOCH];

  always @* begin
    seq_md_c1 = stg_md_i;
    if (seq_active_c0 && seq_skip_c1) begin
      seq_md_c1[MD_NTBL_LO+:MD_NTBL_W] = seq_prog_c0[SQC_FNEXT_LO+:4];
    end
  end

endmodule
