module kmap_prs_in (
    clk,
    gclk_c1,
    gclk_c2,
    rst_n,
    slot_phase,
    slot_hold,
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
    csr_sweep_done,
    csr_flip_req,
    csr_arb_weights,
    stg_roles_diff,
    stg_bubble_req,
    prs_flip_ack,
    prs_epoch,
    prs_pkt_in,
    prs_pkt_egr,
    prs_start_b0,
    prs_start_b1,
    prs_pace_b0,
    prs_pace_b1,
    in_vld_c2,
    in_epoch_c2,
    in_win_c2,
    in_tuser_c2,
    in_state_c2,
    in_la_c2,
    in_drop_c2,
    in_reason_c2,
    in_c1_en,
    in_c2_en
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer KEEP_IDX_W = 6;
  localparam integer BLANK_W = 3;
  localparam [BLANK_W-1:0] FLIP_BLANK_SLOTS = 3'd5;
  localparam [PACE_FIELD_W:0] PACE_LIMIT = WIN_BYTES[PACE_FIELD_W:0];
  localparam [PACE_FIELD_W-1:0] BEAT_BYTES = AXIS_BYTES[PACE_FIELD_W-1:0];
  localparam [PACE_FIELD_W-1:0] WIN_BYTES_8 = WIN_BYTES[PACE_FIELD_W-1:0];
  localparam [ARB_W-1:0] RUN_MAX = {ARB_W{1'b1}};
  localparam [ARB_W-1:0] RUN_ONE = {{(ARB_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire gclk_c1;
  input wire gclk_c2;
  input wire rst_n;
  input wire slot_phase;
  input wire slot_hold;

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
  // verilator lint_off UNUSEDSIGNAL
  // bits 159 to 153 carry nothing
  input wire [EGR_TUSER_W-1:0] s_axis_egr_tuser;
  // verilator lint_on UNUSEDSIGNAL

  input wire csr_sweep_done;
  input wire csr_flip_req;
  input wire [2*ARB_W-1:0] csr_arb_weights;
  input wire stg_roles_diff;
  input wire stg_bubble_req;
  output reg prs_flip_ack;
  output reg prs_epoch;
  output reg prs_pkt_in;
  output reg prs_pkt_egr;

  input wire [N_PASS*START_W-1:0] prs_start_b0;
  input wire [N_PASS*START_W-1:0] prs_start_b1;
  input wire [N_PASS*PACE_W-1:0] prs_pace_b0;
  input wire [N_PASS*PACE_W-1:0] prs_pace_b1;

  output reg in_vld_c2;
  output reg in_epoch_c2;
  output reg [WIN_W-1:0] in_win_c2;
  output reg [PTU_W-1:0] in_tuser_c2;
  output reg [PST_W-1:0] in_state_c2;
  output reg [LA_W-1:0] in_la_c2;
  output reg in_drop_c2;
  output reg [MD_REASON_W-1:0] in_reason_c2;
  output wire in_c1_en;
  output wire in_c2_en;

  // shared slot state
  reg in_open_q;
  reg in_pace_q;
  reg in_arm_q;
  reg in_bubble_q;
  reg [BLANK_W-1:0] in_blank_q;

  // late-beat discard, one per input
  reg in_skip_q;
  reg in_egr_skip_q;

  // arbiter
  reg in_grant_q;
  reg in_last_q;
  reg in_turn_q;
  reg [ARB_W-1:0] in_run_q;

  reg in_vld_c1;
  reg in_epoch_c1;
  reg in_src_c1;
  reg in_last_c1;
  reg in_pace0_c1;
  reg [AXIS_W-1:0] in_beat_c1;
  reg [PTU_W-1:0] in_tuser_c1;

  wire [AXIS_W-1:0] in_keep_mask;
  wire [AXIS_W-1:0] in_egr_keep_mask;
  wire [PTU_W-1:0] in_ing_ptu;
  wire [PTU_W-1:0] in_egr_ptu;

  wire in_slot_free;
  wire in_slot_open;
  wire in_egr_slot_open;
  wire in_wait;
  wire in_egr_wait;
  wire in_ready;
  wire in_egr_ready;
  wire in_first_c0;
  wire in_egr_first_c0;
  wire in_take_c0;
  wire in_second_any;
  wire in_gap_any;
  wire [AXIS_W-1:0] in_beat2_c1;
  wire in_second_c1;
  wire in_egr_second_c1;
  wire in_gap_c1;
  wire in_egr_gap_c1;
  wire in_drain;
  wire in_egr_drain;
  wire in_skip_d;
  wire in_egr_skip_d;
  wire in_flip_go;
  wire in_bubble_go;

  wire [ARB_W-1:0] in_weight_ing;
  wire [ARB_W-1:0] in_weight_egr;
  wire [ARB_W-1:0] in_weight_turn;
  wire in_ing_waiting;
  wire in_egr_waiting;
  wire in_grant_d;
  wire in_turn_use;

  // verilator lint_off UNUSEDSIGNAL
  // the first beat needs the growth field only
  wire [N_PASS*PACE_W-1:0] in_pace_now;
  // verilator lint_on UNUSEDSIGNAL
  wire [N_PASS*PACE_W-1:0] in_pace_ep_c1;
  wire [PACE_W-1:0] in_pace_c1;
  wire [N_PASS*START_W-1:0] in_start_ep_c1;
  // verilator lint_off UNUSEDSIGNAL
  // the first-table field is read at the parser output
  wire [START_W-1:0] in_start_c1;
  // verilator lint_on UNUSEDSIGNAL
  wire [PACE_FIELD_W-1:0] in_grow_now;
  wire [PACE_FIELD_W-1:0] in_grow_c1;
  wire [PACE_FIELD_W-1:0] in_parse_c1;
  wire [KEEP_IDX_W-1:0] in_idx0;
  wire [KEEP_IDX_W-1:0] in_idx1;
  wire in_pace0;
  wire in_egr_pace0;
  wire in_pace1;
  wire in_egr_pace1;
  wire in_pace_cap;
  wire in_pace_hit;

  genvar b;

  // byte enables to bit mask
  generate
    for (b = 0; b < AXIS_KEEP_W; b = b + 1) begin : g_keep
      assign in_keep_mask[8*b+:8] = {8{s_axis_tkeep[b]}};
      assign in_egr_keep_mask[8*b+:8] = {8{s_axis_egr_tkeep[b]}};
    end
  endgenerate

  // parse-step tuser of each input
  assign in_ing_ptu = {{(PTU_W - IN_TUSER_W) {1'b0}}, s_axis_tuser};

  assign in_egr_ptu[TU_PORT_LO+:TU_PORT_W] = s_axis_egr_tuser[ETU_IPORT_LO+:PORT_W];
  assign in_egr_ptu[TU_FLEN_LO+:TU_FLEN_W] = s_axis_egr_tuser[ETU_FLEN_LO+:TU_FLEN_W];
  assign in_egr_ptu[TU_TS_LO+:TU_TS_W] = s_axis_egr_tuser[ETU_TS_LO+:TU_TS_W];
  assign in_egr_ptu[PTU_EPORT_LO+:PORT_W] = s_axis_egr_tuser[ETU_EPORT_LO+:PORT_W];
  assign in_egr_ptu[PTU_QUEUE_LO+:QUEUE_W] = s_axis_egr_tuser[ETU_QUEUE_LO+:QUEUE_W];
  assign in_egr_ptu[PTU_QDEPTH_LO+:QDEPTH_W] = s_axis_egr_tuser[ETU_QDEPTH_LO+:QDEPTH_W];
  assign in_egr_ptu[PTU_QDELAY_LO+:QDELAY_W] = s_axis_egr_tuser[ETU_QDELAY_LO+:QDELAY_W];
  assign in_egr_ptu[PTU_IEPOCH] = s_axis_egr_tuser[ETU_EPOCH];
  assign in_egr_ptu[PTU_PASS] = 1'b1;
  assign in_egr_ptu[PTU_BRIDGE_LO+:BRIDGE_W] = s_axis_egr_tuser[ETU_BRIDGE_LO+:BRIDGE_W];

  // slot closing reasons shared by both inputs
  assign in_slot_free = in_open_q & ~in_pace_q & ~in_bubble_q & (in_blank_q == {BLANK_W{1'b0}});

  // handshake from flops
  assign in_slot_open = in_slot_free & ~in_grant_q & ~in_skip_q;
  assign in_egr_slot_open = in_slot_free & in_grant_q & ~in_egr_skip_q;
  assign in_wait = slot_phase & in_vld_c1 & ~in_last_c1 & ~in_src_c1;
  assign in_egr_wait = slot_phase & in_vld_c1 & ~in_last_c1 & in_src_c1;
  assign in_ready = ~slot_hold & ((~slot_phase & in_slot_open) | in_wait | in_skip_q);
  assign in_egr_ready = ~slot_hold & ((~slot_phase & in_egr_slot_open) | in_egr_wait |
      in_egr_skip_q);
  assign s_axis_tready = in_ready;
  assign s_axis_egr_tready = in_egr_ready;

  // beat events, ingress
  assign in_first_c0 = s_axis_tvalid & ~slot_hold & ~slot_phase & in_slot_open;
  assign in_second_c1 = s_axis_tvalid & ~slot_hold & in_wait;
  assign in_gap_c1 = ~s_axis_tvalid & ~slot_hold & in_wait;
  assign in_drain = s_axis_tvalid & ~slot_hold & in_skip_q;
  assign in_skip_d = (in_second_c1 & ~s_axis_tlast) | in_gap_c1 |
      (in_skip_q & ~(in_drain & s_axis_tlast));

  // beat events, egress
  assign in_egr_first_c0 = s_axis_egr_tvalid & ~slot_hold & ~slot_phase & in_egr_slot_open;
  assign in_egr_second_c1 = s_axis_egr_tvalid & ~slot_hold & in_egr_wait;
  assign in_egr_gap_c1 = ~s_axis_egr_tvalid & ~slot_hold & in_egr_wait;
  assign in_egr_drain = s_axis_egr_tvalid & ~slot_hold & in_egr_skip_q;
  assign in_egr_skip_d = (in_egr_second_c1 & ~s_axis_egr_tlast) | in_egr_gap_c1 |
      (in_egr_skip_q & ~(in_egr_drain & s_axis_egr_tlast));

  assign in_take_c0 = in_first_c0 | in_egr_first_c0;
  assign in_second_any = in_second_c1 | in_egr_second_c1;
  assign in_gap_any = in_gap_c1 | in_egr_gap_c1;

  // the accepting input alone steers the second-beat capture
  assign in_beat2_c1 = in_src_c1 ? (s_axis_egr_tdata & in_egr_keep_mask) :
      (s_axis_tdata & in_keep_mask);

  // a bubble request closes the next slot that would otherwise be open
  assign in_bubble_go = in_bubble_q & ~slot_hold & ~slot_phase & in_open_q & ~in_pace_q &
      (in_blank_q == {BLANK_W{1'b0}});

  // flip at the boundary after an odd cycle that leaves no header open
  assign in_flip_go = ~slot_hold & slot_phase & ~in_skip_d & ~in_egr_skip_d & csr_flip_req &
      in_arm_q;

  // weighted round robin, a weight of zero counts as one
  assign in_weight_ing = (csr_arb_weights[0+:ARB_W] == {ARB_W{1'b0}}) ? RUN_ONE :
      csr_arb_weights[0+:ARB_W];
  assign in_weight_egr = (csr_arb_weights[ARB_W+:ARB_W] == {ARB_W{1'b0}}) ? RUN_ONE :
      csr_arb_weights[ARB_W+:ARB_W];
  assign in_weight_turn = in_turn_q ? in_weight_egr : in_weight_ing;
  assign in_ing_waiting = s_axis_tvalid & ~in_skip_d;
  assign in_egr_waiting = s_axis_egr_tvalid & ~in_egr_skip_d;
  assign in_grant_d = (in_ing_waiting & in_egr_waiting) ?
      ((in_run_q < in_weight_turn) ? in_turn_q : ~in_turn_q) :
      (in_ing_waiting | in_egr_waiting) ? in_egr_waiting : in_last_q;

  // every even cycle that may take a header uses the grant, taken or not
  assign in_turn_use = ~slot_hold & ~slot_phase & in_slot_free;

  // min(window, max_parse) + max_growth > 128 is split into two compares.
  // With contiguous tkeep the window compare is one keep bit.
  assign in_pace_now = prs_epoch ? prs_pace_b1 : prs_pace_b0;
  assign in_grow_now = in_grant_q ? in_pace_now[PACE_W+PACE_GROW_LO+:PACE_FIELD_W] :
      in_pace_now[PACE_GROW_LO+:PACE_FIELD_W];
  assign in_idx0 = WIN_BYTES_8[KEEP_IDX_W-1:0] - in_grow_now[KEEP_IDX_W-1:0];
  assign in_pace0 = (in_grow_now > WIN_BYTES_8) |
      ((in_grow_now > BEAT_BYTES) & s_axis_tkeep[in_idx0]);
  assign in_egr_pace0 = (in_grow_now > WIN_BYTES_8) |
      ((in_grow_now > BEAT_BYTES) & s_axis_egr_tkeep[in_idx0]);

  assign in_pace_ep_c1 = in_epoch_c1 ? prs_pace_b1 : prs_pace_b0;
  assign in_pace_c1 = in_src_c1 ? in_pace_ep_c1[PACE_W+:PACE_W] : in_pace_ep_c1[0+:PACE_W];
  assign in_grow_c1 = in_pace_c1[PACE_GROW_LO+:PACE_FIELD_W];
  assign in_parse_c1 = in_pace_c1[PACE_PARSE_LO+:PACE_FIELD_W];
  assign in_idx1 = BEAT_BYTES[KEEP_IDX_W-1:0] - in_grow_c1[KEEP_IDX_W-1:0];
  assign in_pace1 = (in_grow_c1 > BEAT_BYTES) |
      ((in_grow_c1 != {PACE_FIELD_W{1'b0}}) & s_axis_tkeep[in_idx1]);
  assign in_egr_pace1 = (in_grow_c1 > BEAT_BYTES) |
      ((in_grow_c1 != {PACE_FIELD_W{1'b0}}) & s_axis_egr_tkeep[in_idx1]);
  assign in_pace_cap = ({1'b0, in_parse_c1} + {1'b0, in_grow_c1}) > PACE_LIMIT;
  assign in_pace_hit = in_vld_c1 & in_pace_cap & (in_second_any ?
      (in_src_c1 ? in_egr_pace1 : in_pace1) : in_pace0_c1);

  assign in_start_ep_c1 = in_epoch_c1 ? prs_start_b1 : prs_start_b0;
  assign in_start_c1 = in_src_c1 ? in_start_ep_c1[START_W+:START_W] : in_start_ep_c1[0+:START_W];

  // input state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open_q <= 1'b0;
      in_skip_q <= 1'b0;
      in_egr_skip_q <= 1'b0;
      in_pace_q <= 1'b0;
      in_arm_q <= 1'b1;
      in_bubble_q <= 1'b0;
      in_blank_q <= {BLANK_W{1'b0}};
      prs_epoch <= 1'b0;
      prs_flip_ack <= 1'b0;
      prs_pkt_in <= 1'b0;
      prs_pkt_egr <= 1'b0;
    end else begin
      in_open_q <= csr_sweep_done;
      prs_pkt_in <= in_take_c0;
      prs_pkt_egr <= in_egr_first_c0;
      prs_flip_ack <= in_flip_go;
      if (!slot_hold) begin
        in_skip_q <= in_skip_d;
        in_egr_skip_q <= in_egr_skip_d;
        in_pace_q <= slot_phase & in_pace_hit;
      end
      if (stg_bubble_req) begin
        in_bubble_q <= 1'b1;
      end else if (in_bubble_go) begin
        in_bubble_q <= 1'b0;
      end
      if (in_flip_go) begin
        prs_epoch <= ~prs_epoch;
        in_arm_q  <= 1'b0;
      end else if (!csr_flip_req) begin
        in_arm_q <= 1'b1;
      end
      if (in_flip_go) begin
        in_blank_q <= stg_roles_diff ? FLIP_BLANK_SLOTS : {BLANK_W{1'b0}};
      end else if (!slot_hold && !slot_phase && in_blank_q != {BLANK_W{1'b0}}) begin
        in_blank_q <= in_blank_q - 1'b1;
      end
    end
  end

  // arbiter state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_grant_q <= PASS_INGRESS[0];
      in_last_q  <= PASS_INGRESS[0];
      in_turn_q  <= PASS_INGRESS[0];
      in_run_q   <= {ARB_W{1'b0}};
    end else begin
      if (!slot_hold && slot_phase) begin
        in_grant_q <= in_grant_d;
      end
      if (in_take_c0) begin
        in_last_q <= in_egr_first_c0;
      end
      if (in_turn_use) begin
        if (in_grant_q != in_turn_q) begin
          in_turn_q <= in_grant_q;
          in_run_q  <= RUN_ONE;
        end else if (in_run_q != RUN_MAX) begin
          in_run_q <= in_run_q + 1'b1;
        end
      end
    end
  end

  // first beat
  always @(posedge gclk_c1 or negedge rst_n) begin
    if (!rst_n) begin
      in_vld_c1  <= 1'b0;
      in_last_c1 <= 1'b0;
      in_src_c1  <= 1'b0;
    end else begin
      if (!slot_hold && !slot_phase) begin
        in_vld_c1 <= in_take_c0;
      end
      if (in_take_c0) begin
        in_last_c1 <= in_grant_q ? s_axis_egr_tlast : s_axis_tlast;
        in_src_c1  <= in_grant_q;
      end
    end
  end

  // the grant register alone steers the first-beat capture
  always @(posedge gclk_c1) begin
    if (in_take_c0) begin
      in_epoch_c1 <= prs_epoch;
      in_beat_c1 <= in_grant_q ? (s_axis_egr_tdata & in_egr_keep_mask) :
          (s_axis_tdata & in_keep_mask);
      in_tuser_c1 <= in_grant_q ? in_egr_ptu : in_ing_ptu;
      in_pace0_c1 <= in_grant_q ? in_egr_pace0 : in_pace0;
    end
  end

  // second beat
  always @(posedge gclk_c2 or negedge rst_n) begin
    if (!rst_n) begin
      in_vld_c2 <= 1'b0;
    end else if (!slot_hold && slot_phase) begin
      in_vld_c2 <= in_vld_c1;
    end
  end

  always @(posedge gclk_c2) begin
    if (!slot_hold && slot_phase && in_vld_c1) begin
      in_epoch_c2 <= in_epoch_c1;
      in_win_c2 <= {(in_second_any ? in_beat2_c1 : {AXIS_W{1'b0}}), in_beat_c1};
      in_tuser_c2 <= in_tuser_c1;
      in_state_c2 <= in_start_c1[START_STATE_LO+:PST_W];
      in_la_c2 <= in_start_c1[START_LA_LO+:LA_W];
      in_drop_c2 <= in_gap_any;
      in_reason_c2 <= in_gap_any ? RSN_GAP : RSN_NONE;
    end
  end

  // Capture gates, one per beat. The slot, flip, blank, pace and arbiter flops
  // above stay on the free clock.
  assign in_c1_en = in_take_c0 | (~slot_hold & ~slot_phase & in_vld_c1);
  assign in_c2_en = ~slot_hold & slot_phase & (in_vld_c1 | in_vld_c2);

endmodule
