module kmap_dep_dsc (
    clk,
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

  // descriptor select slots in register order

  // raw fields captured in c0
  localparam integer RAW_PORTMAP = 0;
  localparam integer RAW_MCAST = RAW_PORTMAP + DSC_PORTMAP_W;
  localparam integer RAW_QUEUE = RAW_MCAST + DSC_MCAST_W;
  localparam integer RAW_PDROP = RAW_QUEUE + DSC_QUEUE_W;
  localparam integer RAW_MIRROR = RAW_PDROP + 1;
  localparam integer RAW_RSN_EN = RAW_MIRROR + 1;
  localparam integer RAW_RSN = RAW_RSN_EN + 1;
  localparam integer RAW_MDROP = RAW_RSN + BYTE_W;
  localparam integer RAW_MREASON = RAW_MDROP + 1;
  localparam integer RAW_PEND = RAW_MREASON + MD_REASON_W;
  localparam integer RAW_INPORT = RAW_PEND + MD_PEND_W;
  localparam integer RAW_ERR = RAW_INPORT + MD_PORT_W;
  localparam integer RAW_EPOCH = RAW_ERR + 1;
  localparam integer RAW_W = RAW_EPOCH + 1;

  localparam [OUT_LEN_W-1:0] ONE_BEAT = AXIS_BYTES[OUT_LEN_W-1:0];
  localparam [OUT_LEN_W-1:0] TWO_BEATS = ONE_BEAT << 1;
  localparam [OUT_LEN_W-1:0] MAX_LEN = OUT_MAX_BYTES[OUT_LEN_W-1:0];

  input wire clk;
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
  input wire [N_DEP_DSC*DEP_SEL_W-1:0] dep_dsc_b0;
  input wire [N_DEP_DSC*DEP_SEL_W-1:0] dep_dsc_b1;
  output reg [DSC_W-1:0] dep_dsc_c11;
  output reg [BEAT_W-1:0] dep_last_c11;

  wire load_even = ~slot_hold & ~slot_phase;

  // c0: container fields of the packet's epoch
  wire [N_DEP_DSC*DEP_SEL_W-1:0] sel_c0 = dep_md_i[MD_EPOCH] ? dep_dsc_b1 : dep_dsc_b0;
  wire [DEP_SEL_W-1:0] port_sel_c0 = sel_c0[DSC_SEL_PORT*DEP_SEL_W+:DEP_SEL_W];
  wire [DEP_SEL_W-1:0] mcast_sel_c0 = sel_c0[DSC_SEL_MCAST*DEP_SEL_W+:DEP_SEL_W];
  wire [DEP_SEL_W-1:0] queue_sel_c0 = sel_c0[DSC_SEL_QUEUE*DEP_SEL_W+:DEP_SEL_W];
  wire [DEP_SEL_W-1:0] flags_sel_c0 = sel_c0[DSC_SEL_FLAGS*DEP_SEL_W+:DEP_SEL_W];
  wire [DEP_SEL_W-1:0] rsn_sel_c0 = sel_c0[DSC_SEL_REASON*DEP_SEL_W+:DEP_SEL_W];

  wire [PHV_W-PHV_H_LO-1:0] phv_h_c0 = dep_phv_i[PHV_W-1:PHV_H_LO];
  wire [PHV_H_LO-PHV_B_LO-1:0] phv_b_c0 = dep_phv_i[PHV_H_LO-1:PHV_B_LO];
  wire [DSC_PORTMAP_W-1:0] port_c0 = phv_h_c0[port_sel_c0[CONT_IDX_W-1:0]*CONT_H_W+:DSC_PORTMAP_W];
  wire [DSC_MCAST_W-1:0] mcast_c0 = phv_h_c0[mcast_sel_c0[CONT_IDX_W-1:0]*CONT_H_W+:DSC_MCAST_W];
  wire [DSC_QUEUE_W-1:0] queue_c0 = phv_b_c0[queue_sel_c0[CONT_IDX_W-1:0]*BYTE_W+:DSC_QUEUE_W];
  wire [1:0] flags_c0 = phv_b_c0[flags_sel_c0[CONT_IDX_W-1:0]*BYTE_W+:2];
  wire [BYTE_W-1:0] rsn_c0 = phv_b_c0[rsn_sel_c0[CONT_IDX_W-1:0]*BYTE_W+:BYTE_W];

  wire [RAW_W-1:0] raw_c0;

  assign raw_c0[RAW_PORTMAP+:DSC_PORTMAP_W] = port_sel_c0[DEP_SEL_EN] ? port_c0 : {DSC_PORTMAP_W{1'b0}};
  assign raw_c0[RAW_MCAST+:DSC_MCAST_W] = mcast_sel_c0[DEP_SEL_EN] ? mcast_c0 : {DSC_MCAST_W{1'b0}};
  assign raw_c0[RAW_QUEUE+:DSC_QUEUE_W] = queue_sel_c0[DEP_SEL_EN] ? queue_c0 : {DSC_QUEUE_W{1'b0}};
  assign raw_c0[RAW_PDROP] = flags_sel_c0[DEP_SEL_EN] & flags_c0[0];
  assign raw_c0[RAW_MIRROR] = flags_sel_c0[DEP_SEL_EN] & flags_c0[1];
  assign raw_c0[RAW_RSN_EN] = rsn_sel_c0[DEP_SEL_EN];
  assign raw_c0[RAW_RSN+:BYTE_W] = rsn_sel_c0[DEP_SEL_EN] ? rsn_c0 : {BYTE_W{1'b0}};
  assign raw_c0[RAW_MDROP] = dep_md_i[MD_DROP];
  assign raw_c0[RAW_MREASON+:MD_REASON_W] = dep_md_i[MD_REASON_LO+:MD_REASON_W];
  assign raw_c0[RAW_PEND+:MD_PEND_W] = dep_md_i[MD_PEND_LO+:MD_PEND_W];
  assign raw_c0[RAW_INPORT+:MD_PORT_W] = dep_md_i[MD_PORT_LO+:MD_PORT_W];
  assign raw_c0[RAW_ERR] = dep_md_i[MD_ERR];
  assign raw_c0[RAW_EPOCH] = dep_md_i[MD_EPOCH];

  reg [RAW_W-1:0] raw_c1;
  reg [RAW_W-1:0] raw_c3;

  always @(posedge clk) begin
    if (load_even && dep_vld_i) raw_c1 <= raw_c0;
    if (load_even && dep_vld_c2) raw_c3 <= raw_c1;
  end

  // c4: drop precedence and the final descriptor
  wire oversize_c4 = dep_total_c4 > MAX_LEN;
  wire mdrop_c4 = raw_c3[RAW_MDROP];
  wire pdrop_c4 = raw_c3[RAW_PDROP];
  wire drop_c4 = mdrop_c4 | oversize_c4 | pdrop_c4;
  wire [BYTE_W-1:0] outlen_c4 = drop_c4 ? {BYTE_W{1'b0}} : dep_total_c4[BYTE_W-1:0];
  wire [DSC_DELTA_W-1:0] delta_c4 = {1'b0, outlen_c4} - {1'b0, raw_c3[RAW_PEND+:MD_PEND_W]};
  reg [DSC_REASON_W-1:0] reason_c4;
  reg [BEAT_W-1:0] last_c4;
  reg [DSC_W-1:0] dsc_c4;

  always @(*) begin
    if (mdrop_c4) begin
      reason_c4 = raw_c3[RAW_MREASON+:MD_REASON_W];
    end else if (oversize_c4) begin
      reason_c4 = RSN_OVERSIZE;
    end else if (pdrop_c4 && !raw_c3[RAW_RSN_EN]) begin
      reason_c4 = RSN_PROGRAM;
    end else begin
      reason_c4 = raw_c3[RAW_RSN+:BYTE_W];
    end

    if (drop_c4 || dep_total_c4 <= ONE_BEAT) begin
      last_c4 = 2'd0;
    end else if (dep_total_c4 <= TWO_BEATS) begin
      last_c4 = 2'd1;
    end else begin
      last_c4 = 2'd2;
    end

    dsc_c4 = {DSC_W{1'b0}};
    if (!drop_c4) begin
      dsc_c4[DSC_PORTMAP_LO+:DSC_PORTMAP_W] = raw_c3[RAW_PORTMAP+:DSC_PORTMAP_W];
      dsc_c4[DSC_MCAST_LO+:DSC_MCAST_W] = raw_c3[RAW_MCAST+:DSC_MCAST_W];
      dsc_c4[DSC_QUEUE_LO+:DSC_QUEUE_W] = raw_c3[RAW_QUEUE+:DSC_QUEUE_W];
      dsc_c4[DSC_MIRROR] = raw_c3[RAW_MIRROR];
      dsc_c4[DSC_DELTA_LO+:DSC_DELTA_W] = delta_c4;
      dsc_c4[DSC_OUTLEN_LO+:DSC_OUTLEN_W] = outlen_c4;
    end
    dsc_c4[DSC_DROP] = drop_c4;
    dsc_c4[DSC_ERR] = raw_c3[RAW_ERR];
    dsc_c4[DSC_EPOCH] = raw_c3[RAW_EPOCH];
    dsc_c4[DSC_REASON_LO+:DSC_REASON_W] = reason_c4;
    dsc_c4[DSC_INPORT_LO+:DSC_INPORT_W] = raw_c3[RAW_INPORT+:MD_PORT_W];
    dsc_c4[DSC_PEND_LO+:DSC_PEND_W] = raw_c3[RAW_PEND+:MD_PEND_W];
  end

  // carry to the output stage
  reg [ DSC_W-1:0] dsc_c5;
  reg [ DSC_W-1:0] dsc_c7;
  reg [ DSC_W-1:0] dsc_c9;
  reg [BEAT_W-1:0] last_c5;
  reg [BEAT_W-1:0] last_c7;
  reg [BEAT_W-1:0] last_c9;

  always @(posedge clk) begin
    if (load_even && dep_vld_c4) begin
      dsc_c5  <= dsc_c4;
      last_c5 <= last_c4;
    end
    if (load_even && dep_vld_c6) begin
      dsc_c7  <= dsc_c5;
      last_c7 <= last_c5;
    end
    if (load_even && dep_vld_c8) begin
      dsc_c9  <= dsc_c7;
      last_c9 <= last_c7;
    end
    if (load_even && dep_vld_c10) begin
      dep_dsc_c11  <= dsc_c9;
      dep_last_c11 <= last_c9;
    end
  end

endmodule
