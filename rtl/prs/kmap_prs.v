module kmap_prs (
    clk,
    rst_n,
    slot_hold_next,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tuser,
    s_axis_egr_tvalid,
    s_axis_egr_tready,
    s_axis_egr_tdata,
    s_axis_egr_tkeep,
    s_axis_egr_tlast,
    s_axis_egr_tuser,
    csr_cfg_pass,
    csr_arb_weights,
    csr_cfg_sel,
    csr_cfg_wr,
    csr_cfg_rd,
    csr_cfg_addr,
    csr_cfg_wdata,
    csr_cfg_copy,
    prs_cfg_rdata,
    prs_cfg_hit,
    csr_tbl_req,
    csr_tbl_tgt,
    csr_tbl_op,
    csr_tbl_view,
    csr_tbl_stage,
    csr_tbl_unit,
    csr_tbl_index,
    csr_tbl_wdata,
    prs_tbl_ack,
    prs_tbl_rdata,
    prs_tbl_sbe,
    prs_tbl_dbe,
    csr_sweep_done,
    csr_flip_req,
    stg_roles_diff,
    stg_bubble_req,
    prs_flip_ack,
    prs_epoch,
    prs_pkt_in,
    prs_pkt_egr,
    prs_vld_o,
    prs_phv_o,
    prs_hv_o,
    prs_md_o,
    prs_epochs_o,
    prs_passes_o,
    prs_reaches_o
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer ENT_W = 2 * PKEY_W + PRES_W;
  localparam integer IDX_W = 5;
  localparam integer HS_W = N_HDR * POS_W;
  localparam integer N_LINK = N_PSTEP + 1;
  localparam integer LOOK_W = 32;

  // clock banks, three per parse step from PRS_BANK_STEP
  localparam integer PRS_BANK_CFG = 0;
  localparam integer PRS_BANK_IN_C1 = 1;
  localparam integer PRS_BANK_IN_C2 = 2;
  localparam integer PRS_BANK_EXT_C19 = 3;
  localparam integer PRS_BANK_EXT_C20 = 4;
  localparam integer PRS_BANK_EXT_OUT = 5;
  localparam integer PRS_BANK_CSUM_C19 = 6;
  localparam integer PRS_BANK_CSUM_C20 = 7;
  localparam integer PRS_BANK_CSUM_C21 = 8;
  localparam integer PRS_BANK_STEP = 9;
  localparam integer STEP_BANK_C1 = 0;
  localparam integer STEP_BANK_LOOK = 1;
  localparam integer STEP_BANK_C2 = 2;
  localparam integer STEP_BANKS = 3;
  localparam integer N_PRS_BANK = PRS_BANK_STEP + STEP_BANKS * N_PSTEP;

  input wire clk;
  input wire rst_n;
  input wire slot_hold_next;

  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [AXIS_W-1:0] s_axis_tdata;
  input wire [AXIS_KEEP_W-1:0] s_axis_tkeep;
  input wire s_axis_tlast;
  input wire [IN_TUSER_W-1:0] s_axis_tuser;

  input wire s_axis_egr_tvalid;
  output wire s_axis_egr_tready;
  input wire [AXIS_W-1:0] s_axis_egr_tdata;
  input wire [AXIS_KEEP_W-1:0] s_axis_egr_tkeep;
  input wire s_axis_egr_tlast;
  input wire [EGR_TUSER_W-1:0] s_axis_egr_tuser;

  input wire csr_cfg_pass;
  input wire [2*ARB_W-1:0] csr_arb_weights;

  input wire csr_cfg_sel;
  input wire csr_cfg_wr;
  input wire csr_cfg_rd;
  input wire [CFG_AW-1:0] csr_cfg_addr;
  input wire [AXIL_DW-1:0] csr_cfg_wdata;
  input wire csr_cfg_copy;
  output wire [AXIL_DW-1:0] prs_cfg_rdata;
  output wire prs_cfg_hit;

  input wire csr_tbl_req;
  input wire [CMD_TGT_W-1:0] csr_tbl_tgt;
  input wire csr_tbl_view;
  // verilator lint_off UNUSEDSIGNAL
  // the parser is one target for every stage number, raw and normal
  // accesses are the same, and an entry uses part of the staging vector
  input wire [CMD_OP_W-1:0] csr_tbl_op;
  input wire [CMD_STAGE_W-1:0] csr_tbl_stage;
  input wire [CMD_UNIT_W-1:0] csr_tbl_unit;
  input wire [CMD_INDEX_W-1:0] csr_tbl_index;
  input wire [STAGING_W-1:0] csr_tbl_wdata;
  // verilator lint_on UNUSEDSIGNAL
  output reg prs_tbl_ack;
  output reg [STAGING_W-1:0] prs_tbl_rdata;
  output wire prs_tbl_sbe;
  output wire prs_tbl_dbe;

  input wire csr_sweep_done;
  input wire csr_flip_req;
  input wire stg_roles_diff;
  input wire stg_bubble_req;
  output wire prs_flip_ack;
  output wire prs_epoch;
  output wire prs_pkt_in;
  output wire prs_pkt_egr;

  output wire prs_vld_o;
  output wire [PHV_W-1:0] prs_phv_o;
  output wire [N_HDR-1:0] prs_hv_o;
  output wire [MD_W-1:0] prs_md_o;
  output wire [N_ISO_GROUP-1:0] prs_epochs_o;
  output wire [N_ISO_GROUP-1:0] prs_passes_o;
  output wire [N_ISO_GROUP-1:0] prs_reaches_o;

  // own slot copy
  wire slot_phase;
  wire slot_hold;

  kmap_slot u_slot (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_hold_next(slot_hold_next),
      .slot_hold     (slot_hold),
      .slot_phase    (slot_phase)
  );

  wire [N_PASS*START_W-1:0] prs_start_b0;
  wire [N_PASS*START_W-1:0] prs_start_b1;
  wire [N_PASS*PACE_W-1:0] prs_pace_b0;
  wire [N_PASS*PACE_W-1:0] prs_pace_b1;
  wire [N_HDR-1:0] prs_ipv4_b0;
  wire [N_HDR-1:0] prs_ipv4_b1;
  wire [N_HDR*HLEN_W-1:0] prs_hlen_b0;
  wire [N_HDR*HLEN_W-1:0] prs_hlen_b1;
  wire [N_CONT*FM_W-1:0] prs_fmap_b0;
  wire [N_CONT*FM_W-1:0] prs_fmap_b1;

  // step links, link k feeds step k
  wire [N_LINK-1:0] link_vld;
  wire [N_LINK-1:0] link_epoch;
  wire [N_LINK*WIN_W-1:0] link_win;
  wire [N_LINK*PTU_W-1:0] link_tuser;
  wire [N_LINK*POS_W-1:0] link_pos;
  wire [N_LINK-1:0] link_adv;
  wire [N_LINK*HLEN_W-1:0] link_advance_len;
  // verilator lint_off UNUSEDSIGNAL
  // state and lookahead after the last step have no reader
  wire [N_LINK*PST_W-1:0] link_state;
  wire [N_LINK*LA_W-1:0] link_la;
  // verilator lint_on UNUSEDSIGNAL
  wire [N_LINK-1:0] link_done;
  wire [N_LINK-1:0] link_drop;
  wire [N_LINK*MD_REASON_W-1:0] link_reason;
  wire [N_LINK*HS_W-1:0] link_header_start;
  wire [N_LINK*N_HDR-1:0] link_hvld;
  wire [N_LINK-1:0] link_ip_found;
  wire [N_LINK*HDR_W-1:0] link_iphdr;

  wire [MD_IPSUM_W-1:0] csum_sum_c21;
  wire ext_vld_c19;
  wire ext_vld_c20;

  // clock banks
  wire in_c1_en;
  wire in_c2_en;
  wire [N_PSTEP-1:0] stp_c1_en;
  wire [N_PSTEP-1:0] stp_look_en;
  wire [N_PSTEP-1:0] stp_c2_en;
  wire ext_c19_en;
  wire ext_c20_en;
  wire ext_out_en;
  wire csum_c19_en;
  wire csum_c20_en;
  wire csum_c21_en;
  wire prs_cfg_en;
  wire [N_PRS_BANK-1:0] prs_bank_en;
  wire [N_PRS_BANK-1:0] prs_gclk;
  wire gclk_cfg;

  assign gclk_cfg = prs_gclk[PRS_BANK_CFG];

  // table access
  wire tbl_mine;
  wire tbl_wr;
  wire [ENT_W-1:0] tbl_wr_entry;
  wire tbl_rd_bank;
  wire [N_PSTEP*ENT_W-1:0] tbl_rd_entry;
  wire [ENT_W-1:0] tbl_rd_sel;
  wire [STAGING_W-1:0] tbl_rd_data;
  reg tbl_busy_q;

  kmap_prs_cfg u_cfg (
      .clk          (gclk_cfg),
      .rst_n        (rst_n),
      .prs_epoch    (prs_epoch),
      .csr_cfg_pass (csr_cfg_pass),
      .csr_cfg_sel  (csr_cfg_sel),
      .csr_cfg_wr   (csr_cfg_wr),
      .csr_cfg_rd   (csr_cfg_rd),
      .csr_cfg_addr (csr_cfg_addr),
      .csr_cfg_wdata(csr_cfg_wdata),
      .csr_cfg_copy (csr_cfg_copy),
      .prs_cfg_rdata(prs_cfg_rdata),
      .prs_cfg_hit  (prs_cfg_hit),
      .prs_cfg_en   (prs_cfg_en),
      .prs_start_b0 (prs_start_b0),
      .prs_start_b1 (prs_start_b1),
      .prs_pace_b0  (prs_pace_b0),
      .prs_pace_b1  (prs_pace_b1),
      .prs_ipv4_b0  (prs_ipv4_b0),
      .prs_ipv4_b1  (prs_ipv4_b1),
      .prs_hlen_b0  (prs_hlen_b0),
      .prs_hlen_b1  (prs_hlen_b1),
      .prs_fmap_b0  (prs_fmap_b0),
      .prs_fmap_b1  (prs_fmap_b1)
  );

  kmap_prs_in u_in (
      .clk              (clk),
      .gclk_c1          (prs_gclk[PRS_BANK_IN_C1]),
      .gclk_c2          (prs_gclk[PRS_BANK_IN_C2]),
      .rst_n            (rst_n),
      .slot_phase       (slot_phase),
      .slot_hold        (slot_hold),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tkeep     (s_axis_tkeep),
      .s_axis_tlast     (s_axis_tlast),
      .s_axis_tuser     (s_axis_tuser),
      .s_axis_egr_tvalid(s_axis_egr_tvalid),
      .s_axis_egr_tready(s_axis_egr_tready),
      .s_axis_egr_tdata (s_axis_egr_tdata),
      .s_axis_egr_tkeep (s_axis_egr_tkeep),
      .s_axis_egr_tlast (s_axis_egr_tlast),
      .s_axis_egr_tuser (s_axis_egr_tuser),
      .csr_sweep_done   (csr_sweep_done),
      .csr_flip_req     (csr_flip_req),
      .csr_arb_weights  (csr_arb_weights),
      .stg_roles_diff   (stg_roles_diff),
      .stg_bubble_req   (stg_bubble_req),
      .prs_flip_ack     (prs_flip_ack),
      .prs_epoch        (prs_epoch),
      .prs_pkt_in       (prs_pkt_in),
      .prs_pkt_egr      (prs_pkt_egr),
      .prs_start_b0     (prs_start_b0),
      .prs_start_b1     (prs_start_b1),
      .prs_pace_b0      (prs_pace_b0),
      .prs_pace_b1      (prs_pace_b1),
      .in_vld_c2        (link_vld[0]),
      .in_epoch_c2      (link_epoch[0]),
      .in_win_c2        (link_win[0+:WIN_W]),
      .in_tuser_c2      (link_tuser[0+:PTU_W]),
      .in_state_c2      (link_state[0+:PST_W]),
      .in_la_c2         (link_la[0+:LA_W]),
      .in_drop_c2       (link_drop[0]),
      .in_reason_c2     (link_reason[0+:8]),
      .in_c1_en         (in_c1_en),
      .in_c2_en         (in_c2_en)
  );

  // link 0
  assign link_pos[0+:POS_W] = {POS_W{1'b0}};
  assign link_adv[0] = 1'b0;
  assign link_advance_len[0+:HLEN_W] = {HLEN_W{1'b0}};
  assign link_done[0] = 1'b0;
  assign link_header_start[0+:HS_W] = {HS_W{1'b0}};
  assign link_hvld[0+:N_HDR] = {N_HDR{1'b0}};
  assign link_ip_found[0] = 1'b0;
  assign link_iphdr[0+:HDR_W] = {HDR_W{1'b0}};

  // entries are written in the request cycle, and read data and the
  // acknowledge come from flops two cycles later
  assign tbl_mine = csr_tbl_req & (csr_tbl_tgt == TGT_PARSER);
  assign tbl_wr = tbl_mine & csr_tbl_op[0] & ~csr_tbl_view;
  assign tbl_wr_entry = {
    csr_tbl_wdata[PSG_RES_LO+:PRES_W],
    csr_tbl_wdata[PSG_STATE_MASK_LO+:PST_W],
    csr_tbl_wdata[PSG_LOOK_MASK_LO+:LOOK_W],
    csr_tbl_wdata[PSG_STATE_VAL_LO+:PST_W],
    csr_tbl_wdata[PSG_LOOK_VAL_LO+:LOOK_W]
  };
  assign tbl_rd_bank = csr_tbl_view ? prs_epoch : ~prs_epoch;
  assign tbl_rd_sel = tbl_rd_entry[csr_tbl_unit*ENT_W+:ENT_W];

  assign tbl_rd_data[PSG_STATE_VAL_LO+:32] = {{(32 - PST_W) {1'b0}}, tbl_rd_sel[LOOK_W+:PST_W]};
  assign tbl_rd_data[PSG_LOOK_VAL_LO+:32] = tbl_rd_sel[0+:LOOK_W];
  assign tbl_rd_data[PSG_STATE_MASK_LO+:32] = {
    {(32 - PST_W) {1'b0}}, tbl_rd_sel[PKEY_W+LOOK_W+:PST_W]
  };
  assign tbl_rd_data[PSG_LOOK_MASK_LO+:32] = tbl_rd_sel[PKEY_W+:LOOK_W];
  assign tbl_rd_data[PSG_RES_LO+:32] = {{(32 - PRES_W) {1'b0}}, tbl_rd_sel[2*PKEY_W+:PRES_W]};
  assign tbl_rd_data[STAGING_W-1:PSG_RES_LO+32] = {(STAGING_W - PSG_RES_LO - 32) {1'b0}};

  always @(posedge gclk_cfg or negedge rst_n) begin
    if (!rst_n) begin
      tbl_busy_q <= 1'b0;
      prs_tbl_ack <= 1'b0;
      prs_tbl_rdata <= {STAGING_W{1'b0}};
    end else begin
      tbl_busy_q <= tbl_mine;
      prs_tbl_ack <= tbl_busy_q;
      prs_tbl_rdata <= (tbl_busy_q && !csr_tbl_op[0]) ? tbl_rd_data : {STAGING_W{1'b0}};
    end
  end

  assign prs_tbl_sbe = 1'b0;
  assign prs_tbl_dbe = 1'b0;

  // parse steps
  genvar k;
  generate
    for (k = 0; k < N_PSTEP; k = k + 1) begin : g_step
      localparam [CMD_UNIT_W-1:0] STEP = k;
      localparam integer BANK = PRS_BANK_STEP + STEP_BANKS * k;
      kmap_prs_step u_step (
          .gclk_c1           (prs_gclk[BANK+STEP_BANK_C1]),
          .gclk_look         (prs_gclk[BANK+STEP_BANK_LOOK]),
          .gclk_c2           (prs_gclk[BANK+STEP_BANK_C2]),
          .gclk_cfg          (gclk_cfg),
          .rst_n             (rst_n),
          .slot_phase        (slot_phase),
          .slot_hold         (slot_hold),
          .prs_epoch         (prs_epoch),
          .csr_cfg_copy      (csr_cfg_copy),
          .stp_wr            (tbl_wr & (csr_tbl_unit == STEP)),
          // index bits above the entry number are ignored
          .stp_wr_index      (csr_tbl_index[IDX_W-1:0]),
          .stp_wr_entry      (tbl_wr_entry),
          .stp_rd_index      (csr_tbl_index[IDX_W-1:0]),
          .stp_rd_bank       (tbl_rd_bank),
          .stp_rd_entry      (tbl_rd_entry[k*ENT_W+:ENT_W]),
          .prs_hlen_b0       (prs_hlen_b0),
          .prs_hlen_b1       (prs_hlen_b1),
          .prs_ipv4_b0       (prs_ipv4_b0),
          .prs_ipv4_b1       (prs_ipv4_b1),
          .stp_vld_i         (link_vld[k]),
          .stp_epoch_i       (link_epoch[k]),
          .stp_win_i         (link_win[k*WIN_W+:WIN_W]),
          .stp_tuser_i       (link_tuser[k*PTU_W+:PTU_W]),
          .stp_state_i       (link_state[k*PST_W+:PST_W]),
          .stp_pos_i         (link_pos[k*POS_W+:POS_W]),
          .stp_adv_i         (link_adv[k]),
          .stp_advance_len_i (link_advance_len[k*HLEN_W+:HLEN_W]),
          .stp_la_i          (link_la[k*LA_W+:LA_W]),
          .stp_done_i        (link_done[k]),
          .stp_drop_i        (link_drop[k]),
          .stp_reason_i      (link_reason[k*MD_REASON_W+:MD_REASON_W]),
          .stp_header_start_i(link_header_start[k*HS_W+:HS_W]),
          .stp_hvld_i        (link_hvld[k*N_HDR+:N_HDR]),
          .stp_ip_found_i    (link_ip_found[k]),
          .stp_iphdr_i       (link_iphdr[k*HDR_W+:HDR_W]),
          .stp_vld_o         (link_vld[k+1]),
          .stp_epoch_o       (link_epoch[k+1]),
          .stp_win_o         (link_win[(k+1)*WIN_W+:WIN_W]),
          .stp_tuser_o       (link_tuser[(k+1)*PTU_W+:PTU_W]),
          .stp_state_o       (link_state[(k+1)*PST_W+:PST_W]),
          .stp_pos_o         (link_pos[(k+1)*POS_W+:POS_W]),
          .stp_adv_o         (link_adv[k+1]),
          .stp_advance_len_o (link_advance_len[(k+1)*HLEN_W+:HLEN_W]),
          .stp_la_o          (link_la[(k+1)*LA_W+:LA_W]),
          .stp_done_o        (link_done[k+1]),
          .stp_drop_o        (link_drop[k+1]),
          .stp_reason_o      (link_reason[(k+1)*MD_REASON_W+:MD_REASON_W]),
          .stp_header_start_o(link_header_start[(k+1)*HS_W+:HS_W]),
          .stp_hvld_o        (link_hvld[(k+1)*N_HDR+:N_HDR]),
          .stp_ip_found_o    (link_ip_found[k+1]),
          .stp_iphdr_o       (link_iphdr[(k+1)*HDR_W+:HDR_W]),
          .stp_c1_en         (stp_c1_en[k]),
          .stp_look_en       (stp_look_en[k]),
          .stp_c2_en         (stp_c2_en[k])
      );

      assign prs_bank_en[BANK+STEP_BANK_C1]   = stp_c1_en[k];
      assign prs_bank_en[BANK+STEP_BANK_LOOK] = stp_look_en[k];
      assign prs_bank_en[BANK+STEP_BANK_C2]   = stp_c2_en[k];
    end
  endgenerate

  // extraction, cycles 18 to 21
  kmap_prs_ext u_ext (
      .gclk_c19            (prs_gclk[PRS_BANK_EXT_C19]),
      .gclk_c20            (prs_gclk[PRS_BANK_EXT_C20]),
      .gclk_out            (prs_gclk[PRS_BANK_EXT_OUT]),
      .rst_n               (rst_n),
      .slot_phase          (slot_phase),
      .slot_hold           (slot_hold),
      .prs_start_b0        (prs_start_b0),
      .prs_start_b1        (prs_start_b1),
      .prs_fmap_b0         (prs_fmap_b0),
      .prs_fmap_b1         (prs_fmap_b1),
      .ext_vld_c18         (link_vld[N_PSTEP]),
      .ext_epoch_c18       (link_epoch[N_PSTEP]),
      .ext_win_c18         (link_win[N_PSTEP*WIN_W+:WIN_W]),
      .ext_tuser_c18       (link_tuser[N_PSTEP*PTU_W+:PTU_W]),
      .ext_pos_c18         (link_pos[N_PSTEP*POS_W+:POS_W]),
      .ext_adv_c18         (link_adv[N_PSTEP]),
      .ext_advance_len_c18 (link_advance_len[N_PSTEP*HLEN_W+:HLEN_W]),
      .ext_done_c18        (link_done[N_PSTEP]),
      .ext_drop_c18        (link_drop[N_PSTEP]),
      .ext_reason_c18      (link_reason[N_PSTEP*MD_REASON_W+:MD_REASON_W]),
      .ext_header_start_c18(link_header_start[N_PSTEP*HS_W+:HS_W]),
      .ext_hvld_c18        (link_hvld[N_PSTEP*N_HDR+:N_HDR]),
      .ext_ip_found_c18    (link_ip_found[N_PSTEP]),
      .ext_iphdr_c18       (link_iphdr[N_PSTEP*HDR_W+:HDR_W]),
      .csum_sum_c21        (csum_sum_c21),
      .ext_vld_c19         (ext_vld_c19),
      .ext_vld_c20         (ext_vld_c20),
      .prs_vld_o           (prs_vld_o),
      .prs_phv_o           (prs_phv_o),
      .prs_hv_o            (prs_hv_o),
      .prs_md_o            (prs_md_o),
      .prs_epochs_o        (prs_epochs_o),
      .prs_passes_o        (prs_passes_o),
      .prs_reaches_o       (prs_reaches_o),
      .ext_c19_en          (ext_c19_en),
      .ext_c20_en          (ext_c20_en),
      .ext_out_en          (ext_out_en)
  );

  kmap_prs_csum u_csum (
      .gclk_c19             (prs_gclk[PRS_BANK_CSUM_C19]),
      .gclk_c20             (prs_gclk[PRS_BANK_CSUM_C20]),
      .gclk_c21             (prs_gclk[PRS_BANK_CSUM_C21]),
      .slot_phase           (slot_phase),
      .slot_hold            (slot_hold),
      .prs_hlen_b0          (prs_hlen_b0),
      .prs_hlen_b1          (prs_hlen_b1),
      .csum_vld_c18         (link_vld[N_PSTEP]),
      .csum_vld_c19         (ext_vld_c19),
      .csum_vld_c20         (ext_vld_c20),
      .csum_epoch_c18       (link_epoch[N_PSTEP]),
      .csum_win_c18         (link_win[N_PSTEP*WIN_W+:WIN_W]),
      .csum_header_start_c18(link_header_start[N_PSTEP*HS_W+:HS_W]),
      .csum_iphdr_c18       (link_iphdr[N_PSTEP*HDR_W+:HDR_W]),
      .csum_sum_c21         (csum_sum_c21),
      .csum_c19_en          (csum_c19_en),
      .csum_c20_en          (csum_c20_en),
      .csum_c21_en          (csum_c21_en)
  );

  // The pipeline gates open in the cycle that their registers load for a
  // header, and the program bank for a register access, an entry command or a
  // commit copy.
  assign prs_bank_en[PRS_BANK_CFG] = prs_cfg_en | csr_cfg_copy | tbl_mine | tbl_busy_q |
      prs_tbl_ack;
  assign prs_bank_en[PRS_BANK_IN_C1] = in_c1_en;
  assign prs_bank_en[PRS_BANK_IN_C2] = in_c2_en;
  assign prs_bank_en[PRS_BANK_EXT_C19] = ext_c19_en;
  assign prs_bank_en[PRS_BANK_EXT_C20] = ext_c20_en;
  assign prs_bank_en[PRS_BANK_EXT_OUT] = ext_out_en;
  assign prs_bank_en[PRS_BANK_CSUM_C19] = csum_c19_en;
  assign prs_bank_en[PRS_BANK_CSUM_C20] = csum_c20_en;
  assign prs_bank_en[PRS_BANK_CSUM_C21] = csum_c21_en;

  // without counters the gate unit gives no register answer
  // verilator lint_off PINCONNECTEMPTY
  kmap_pwr #(
      .BANKS   (N_PRS_BANK),
      .COUNTERS(0)
  ) u_pwr (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_cfg_sel      (1'b0),
      .csr_cfg_wr       (1'b0),
      .csr_cfg_rd       (1'b0),
      .csr_cfg_addr     ({CFG_AW{1'b0}}),
      .csr_cfg_wdata    ({AXIL_DW{1'b0}}),
      .pwr_cfg_rdata    (),
      .pwr_cfg_hit      (),
      .pwr_bank_en      (prs_bank_en),
      // the top has no scan test enable
      .pwr_test_en      (1'b0),
      .pwr_carriage_en  (1'b0),
      .pwr_carriage_gclk(),
      .pwr_gclk         (prs_gclk),
      .pwr_ev_slot      (1'b0),
      .pwr_ev_xlook     (1'b0),
      .pwr_ev_tlook     (1'b0),
      .pwr_ev_rmw       ({PWR_RMW_W{1'b0}}),
      .pwr_ev_memen     ({PWR_MEMEN_W{1'b0}})
  );
  // verilator lint_on PINCONNECTEMPTY

endmodule
