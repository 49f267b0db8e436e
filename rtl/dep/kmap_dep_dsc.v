module kmap_dep_dsc (
    gclk_c1,
    gclk_c3,
    gclk_c5,
    gclk_c7,
    gclk_c9,
    gclk_c11,
    slot_phase,
    slot_hold,
    dep_vld_i,
    dep_phv_i,
    dep_md_i,
    dep_vld_c2,
    dep_vld_c4,
    dep_vld_c6,
    dep_vld_c8,
    dep_vld_c10,
    dep_total_c4,
    dep_dsc_b0,
    dep_dsc_b1,
    dep_dsc_c11,
    dep_last_c11
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer CONT_IDX_W = 5;
  localparam integer BYTE_W = 8;
  localparam integer CONT_H_W = (PHV_W_LO - PHV_H_LO) / N_CONT_CLASS;
  localparam integer CONT_W_W = (PHV_W - PHV_W_LO) / N_CONT_CLASS;
  localparam integer SEL_BANK_W = N_DEP_DSC * DEP_SEL_W;

  // descriptor select slots

  // raw fields captured in c0
  localparam integer RAW_PORTMAP = 0;
  localparam integer RAW_MCAST = RAW_PORTMAP + DSC_PORTMAP_W;
  localparam integer RAW_QUEUE = RAW_MCAST + DSC_MCAST_W;
  localparam integer RAW_PDROP = RAW_QUEUE + DSC_QUEUE_W;
  localparam integer RAW_MIRROR = RAW_PDROP + 1;
  localparam integer RAW_REASON_EN = RAW_MIRROR + 1;
  localparam integer RAW_REASON = RAW_REASON_EN + 1;
  localparam integer RAW_MDROP = RAW_REASON + BYTE_W;
  localparam integer RAW_MREASON = RAW_MDROP + 1;
  localparam integer RAW_PEND = RAW_MREASON + MD_REASON_W;
  localparam integer RAW_INPORT = RAW_PEND + MD_PEND_W;
  localparam integer RAW_ERR = RAW_INPORT + MD_PORT_W;
  localparam integer RAW_EPOCH = RAW_ERR + 1;
  localparam integer RAW_PASS = RAW_EPOCH + 1;
  localparam integer RAW_EGR = RAW_PASS + 1;
  localparam integer RAW_BRIDGE = RAW_EGR + 1;
  localparam integer RAW_W = RAW_BRIDGE + DSC_BRIDGE_W;

  localparam [OUT_LEN_W-1:0] ONE_BEAT = AXIS_BYTES[OUT_LEN_W-1:0];
  localparam [OUT_LEN_W-1:0] TWO_BEATS = ONE_BEAT << 1;
  localparam [OUT_LEN_W-1:0] MAX_LEN = OUT_MAX_BYTES[OUT_LEN_W-1:0];

  input wire gclk_c1;
  input wire gclk_c3;
  input wire gclk_c5;
  input wire gclk_c7;
  input wire gclk_c9;
  input wire gclk_c11;
  input wire slot_phase;
  input wire slot_hold;
  input wire dep_vld_i;
  input wire [PHV_W-1:0] dep_phv_i;
  // verilator lint_off UNUSEDSIGNAL
  // frame length, timestamp, next table and IPv4 fields are not reported
  input wire [MD_W-1:0] dep_md_i;
  // verilator lint_on UNUSEDSIGNAL
  input wire dep_vld_c2;
  input wire dep_vld_c4;
  input wire dep_vld_c6;
  input wire dep_vld_c8;
  input wire dep_vld_c10;
  input wire [OUT_LEN_W-1:0] dep_total_c4;
  input wire [N_PASS*SEL_BANK_W-1:0] dep_dsc_b0;
  input wire [N_PASS*SEL_BANK_W-1:0] dep_dsc_b1;
  output reg [DSC_W-1:0] dep_dsc_c11;
  output reg [BEAT_W-1:0] dep_last_c11;

  wire dep_load_even = ~slot_hold & ~slot_phase;

  // c0: container fields, named by the selects of the header's epoch and pass
  wire dsc_pass_c0 = dep_md_i[MD_PASS];
  wire [SEL_BANK_W-1:0] dsc_sel_c0 = dep_md_i[MD_EPOCH] ?
      dep_dsc_b1[SEL_BANK_W*dsc_pass_c0+:SEL_BANK_W] :
      dep_dsc_b0[SEL_BANK_W*dsc_pass_c0+:SEL_BANK_W];
  wire [DEP_SEL_W-1:0] dsc_port_sel_c0 = dsc_sel_c0[DSC_SEL_PORT*DEP_SEL_W+:DEP_SEL_W];
  wire [DEP_SEL_W-1:0] dsc_mcast_sel_c0 = dsc_sel_c0[DSC_SEL_MCAST*DEP_SEL_W+:DEP_SEL_W];
  wire [DEP_SEL_W-1:0] dsc_queue_sel_c0 = dsc_sel_c0[DSC_SEL_QUEUE*DEP_SEL_W+:DEP_SEL_W];
  wire [DEP_SEL_W-1:0] dsc_flags_sel_c0 = dsc_sel_c0[DSC_SEL_FLAGS*DEP_SEL_W+:DEP_SEL_W];
  wire [DEP_SEL_W-1:0] dsc_reason_sel_c0 = dsc_sel_c0[DSC_SEL_REASON*DEP_SEL_W+:DEP_SEL_W];
  wire [DEP_SEL_W-1:0] dsc_bridge_sel_c0 = dsc_sel_c0[DSC_SEL_BRIDGE*DEP_SEL_W+:DEP_SEL_W];

  wire [PHV_W-PHV_H_LO-1:0] dsc_phv_h_c0 = dep_phv_i[PHV_W-1:PHV_H_LO];
  wire [PHV_H_LO-PHV_B_LO-1:0] dsc_phv_b_c0 = dep_phv_i[PHV_H_LO-1:PHV_B_LO];
  wire [PHV_W-PHV_W_LO-1:0] dsc_phv_w_c0 = dep_phv_i[PHV_W-1:PHV_W_LO];
  wire [DSC_PORTMAP_W-1:0] dsc_port_c0 =
      dsc_phv_h_c0[dsc_port_sel_c0[CONT_IDX_W-1:0]*CONT_H_W+:DSC_PORTMAP_W];
  wire [DSC_MCAST_W-1:0] dsc_mcast_c0 =
      dsc_phv_h_c0[dsc_mcast_sel_c0[CONT_IDX_W-1:0]*CONT_H_W+:DSC_MCAST_W];
  wire [DSC_QUEUE_W-1:0] dsc_queue_c0 =
      dsc_phv_b_c0[dsc_queue_sel_c0[CONT_IDX_W-1:0]*BYTE_W+:DSC_QUEUE_W];
  wire [DFLAG_EGR:0] dsc_flags_c0 =
      dsc_phv_b_c0[dsc_flags_sel_c0[CONT_IDX_W-1:0]*BYTE_W+:DFLAG_EGR+1];
  wire [DSC_BRIDGE_W-1:0] dsc_bridge_c0 =
      dsc_phv_w_c0[dsc_bridge_sel_c0[CONT_IDX_W-1:0]*CONT_W_W+:DSC_BRIDGE_W];
  wire [BYTE_W-1:0] dsc_reason_c0 = dsc_phv_b_c0[dsc_reason_sel_c0[CONT_IDX_W-1:0]*BYTE_W+:BYTE_W];

  wire [RAW_W-1:0] dsc_raw_c0;

  assign dsc_raw_c0[RAW_PORTMAP+:DSC_PORTMAP_W] = dsc_port_sel_c0[DEP_SEL_EN] ? dsc_port_c0 :
      {DSC_PORTMAP_W{1'b0}};
  assign dsc_raw_c0[RAW_MCAST+:DSC_MCAST_W] = dsc_mcast_sel_c0[DEP_SEL_EN] ? dsc_mcast_c0 :
      {DSC_MCAST_W{1'b0}};
  assign dsc_raw_c0[RAW_QUEUE+:DSC_QUEUE_W] = dsc_queue_sel_c0[DEP_SEL_EN] ? dsc_queue_c0 :
      {DSC_QUEUE_W{1'b0}};
  assign dsc_raw_c0[RAW_PDROP] = dsc_flags_sel_c0[DEP_SEL_EN] & dsc_flags_c0[DFLAG_DROP];
  assign dsc_raw_c0[RAW_MIRROR] = dsc_flags_sel_c0[DEP_SEL_EN] & dsc_flags_c0[DFLAG_MIRROR];
  assign dsc_raw_c0[RAW_EGR] = dsc_flags_sel_c0[DEP_SEL_EN] & dsc_flags_c0[DFLAG_EGR];
  assign dsc_raw_c0[RAW_BRIDGE+:DSC_BRIDGE_W] = dsc_bridge_sel_c0[DEP_SEL_EN] ? dsc_bridge_c0 :
      {DSC_BRIDGE_W{1'b0}};
  assign dsc_raw_c0[RAW_REASON_EN] = dsc_reason_sel_c0[DEP_SEL_EN];
  assign dsc_raw_c0[RAW_REASON+:BYTE_W] = dsc_reason_sel_c0[DEP_SEL_EN] ? dsc_reason_c0 :
      {BYTE_W{1'b0}};
  assign dsc_raw_c0[RAW_MDROP] = dep_md_i[MD_DROP];
  assign dsc_raw_c0[RAW_MREASON+:MD_REASON_W] = dep_md_i[MD_REASON_LO+:MD_REASON_W];
  assign dsc_raw_c0[RAW_PEND+:MD_PEND_W] = dep_md_i[MD_PEND_LO+:MD_PEND_W];
  assign dsc_raw_c0[RAW_INPORT+:MD_PORT_W] = dep_md_i[MD_PORT_LO+:MD_PORT_W];
  assign dsc_raw_c0[RAW_ERR] = dep_md_i[MD_ERR];
  assign dsc_raw_c0[RAW_EPOCH] = dep_md_i[MD_EPOCH];
  assign dsc_raw_c0[RAW_PASS] = dsc_pass_c0;

  reg [RAW_W-1:0] dsc_raw_c1;
  reg [RAW_W-1:0] dsc_raw_c3;

  always @(posedge gclk_c1) begin
    if (dep_load_even && dep_vld_i) begin
      dsc_raw_c1 <= dsc_raw_c0;
    end
  end

  always @(posedge gclk_c3) begin
    if (dep_load_even && dep_vld_c2) begin
      dsc_raw_c3 <= dsc_raw_c1;
    end
  end

  // c4: final descriptor
  wire dsc_oversize_c4 = dep_total_c4 > MAX_LEN;
  wire dsc_mdrop_c4 = dsc_raw_c3[RAW_MDROP];
  wire dsc_pdrop_c4 = dsc_raw_c3[RAW_PDROP];
  wire drop_c4 = dsc_mdrop_c4 | dsc_oversize_c4 | dsc_pdrop_c4;
  wire [BYTE_W-1:0] outlen_c4 = drop_c4 ? {BYTE_W{1'b0}} : dep_total_c4[BYTE_W-1:0];
  wire [DSC_DELTA_W-1:0] delta_c4 = {1'b0, outlen_c4} - {1'b0, dsc_raw_c3[RAW_PEND+:MD_PEND_W]};
  reg [DSC_REASON_W-1:0] dsc_reason_c4;
  reg [BEAT_W-1:0] dsc_last_c4;
  reg [DSC_W-1:0] dsc_c4;

  always @(*) begin
    if (dsc_mdrop_c4) begin
      dsc_reason_c4 = dsc_raw_c3[RAW_MREASON+:MD_REASON_W];
    end else if (dsc_oversize_c4) begin
      dsc_reason_c4 = RSN_OVERSIZE;
    end else if (dsc_pdrop_c4 && !dsc_raw_c3[RAW_REASON_EN]) begin
      dsc_reason_c4 = RSN_PROGRAM;
    end else begin
      dsc_reason_c4 = dsc_raw_c3[RAW_REASON+:BYTE_W];
    end

    if (drop_c4 || dep_total_c4 <= ONE_BEAT) begin
      dsc_last_c4 = 2'd0;
    end else if (dep_total_c4 <= TWO_BEATS) begin
      dsc_last_c4 = 2'd1;
    end else begin
      dsc_last_c4 = 2'd2;
    end

    dsc_c4 = {DSC_W{1'b0}};
    if (!drop_c4) begin
      dsc_c4[DSC_PORTMAP_LO+:DSC_PORTMAP_W] = dsc_raw_c3[RAW_PORTMAP+:DSC_PORTMAP_W];
      dsc_c4[DSC_MCAST_LO+:DSC_MCAST_W] = dsc_raw_c3[RAW_MCAST+:DSC_MCAST_W];
      dsc_c4[DSC_QUEUE_LO+:DSC_QUEUE_W] = dsc_raw_c3[RAW_QUEUE+:DSC_QUEUE_W];
      dsc_c4[DSC_MIRROR] = dsc_raw_c3[RAW_MIRROR];
      dsc_c4[DSC_EGR] = dsc_raw_c3[RAW_EGR];
      dsc_c4[DSC_BRIDGE_LO+:DSC_BRIDGE_W] = dsc_raw_c3[RAW_BRIDGE+:DSC_BRIDGE_W];
      dsc_c4[DSC_DELTA_LO+:DSC_DELTA_W] = delta_c4;
      dsc_c4[DSC_OUTLEN_LO+:DSC_OUTLEN_W] = outlen_c4;
    end
    dsc_c4[DSC_DROP] = drop_c4;
    dsc_c4[DSC_ERR] = dsc_raw_c3[RAW_ERR];
    dsc_c4[DSC_EPOCH] = dsc_raw_c3[RAW_EPOCH];
    dsc_c4[DSC_PASS] = dsc_raw_c3[RAW_PASS];
    dsc_c4[DSC_REASON_LO+:DSC_REASON_W] = dsc_reason_c4;
    dsc_c4[DSC_INPORT_LO+:DSC_INPORT_W] = dsc_raw_c3[RAW_INPORT+:MD_PORT_W];
    dsc_c4[DSC_PEND_LO+:DSC_PEND_W] = dsc_raw_c3[RAW_PEND+:MD_PEND_W];
  end

  // carry to the output stage
  reg [ DSC_W-1:0] dsc_c5;
  reg [ DSC_W-1:0] dsc_c7;
  reg [ DSC_W-1:0] dsc_c9;
  reg [BEAT_W-1:0] dsc_last_c5;
  reg [BEAT_W-1:0] dsc_last_c7;
  reg [BEAT_W-1:0] dsc_last_c9;

  always @(posedge gclk_c5) begin
    if (dep_load_even && dep_vld_c4) begin
      dsc_c5 <= dsc_c4;
      dsc_last_c5 <= dsc_last_c4;
    end
  end

  always @(posedge gclk_c7) begin
    if (dep_load_even && dep_vld_c6) begin
      dsc_c7 <= dsc_c5;
      dsc_last_c7 <= dsc_last_c5;
    end
  end

  always @(posedge gclk_c9) begin
    if (dep_load_even && dep_vld_c8) begin
      dsc_c9 <= dsc_c7;
      dsc_last_c9 <= dsc_last_c7;
    end
  end

  always @(posedge gclk_c11) begin
    if (dep_load_even && dep_vld_c10) begin
      dep_dsc_c11  <= dsc_c9;
      dep_last_c11 <= dsc_last_c9;
    end
  end

endmodule
