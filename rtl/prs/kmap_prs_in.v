module kmap_prs_in (
    clk,
    gclk_pipe,
    rst_n,
    slot_phase,
    slot_hold,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tuser,
    csr_sweep_done,
    csr_flip_req,
    stg_roles_diff,
    stg_bubble_req,
    prs_flip_ack,
    prs_epoch,
    prs_pkt_in,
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
    in_bank_en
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

  input wire clk;
  input wire gclk_pipe;
  input wire rst_n;
  input wire slot_phase;
  input wire slot_hold;

  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [AXIS_W-1:0] s_axis_tdata;
  input wire [AXIS_KEEP_W-1:0] s_axis_tkeep;
  input wire s_axis_tlast;
  input wire [IN_TUSER_W-1:0] s_axis_tuser;

  input wire csr_sweep_done;
  input wire csr_flip_req;
  input wire stg_roles_diff;
  input wire stg_bubble_req;
  output reg prs_flip_ack;
  output reg prs_epoch;
  output reg prs_pkt_in;

  // verilator lint_off UNUSEDSIGNAL
  // the first-table field is read at the parser output
  input wire [START_W-1:0] prs_start_b0;
  input wire [START_W-1:0] prs_start_b1;
  // verilator lint_on UNUSEDSIGNAL
  input wire [PACE_W-1:0] prs_pace_b0;
  input wire [PACE_W-1:0] prs_pace_b1;

  output reg in_vld_c2;
  output reg in_epoch_c2;
  output reg [WIN_W-1:0] in_win_c2;
  output reg [IN_TUSER_W-1:0] in_tuser_c2;
  output reg [PST_W-1:0] in_state_c2;
  output reg [LA_W-1:0] in_la_c2;
  output reg in_drop_c2;
  output reg [MD_REASON_W-1:0] in_reason_c2;
  output wire in_bank_en;

  reg in_open_q;
  reg in_skip_q;
  reg in_pace_q;
  reg in_arm_q;
  reg in_bubble_q;
  reg [BLANK_W-1:0] in_blank_q;

  reg in_vld_c1;
  reg in_epoch_c1;
  reg in_last_c1;
  reg in_pace0_c1;
  reg [AXIS_W-1:0] in_beat_c1;
  reg [IN_TUSER_W-1:0] in_tuser_c1;

  wire [AXIS_W-1:0] in_keep_mask;
  wire in_wait;
  wire in_slot_open;
  wire in_ready;
  wire in_first_c0;
  wire in_second_c1;
  wire in_gap_c1;
  wire in_drain;
  wire in_skip_d;
  wire in_flip_go;
  wire in_bubble_go;

  wire [PACE_W-1:0] in_pace_c1;
  wire [PACE_FIELD_W-1:0] in_grow_now;
  wire [PACE_FIELD_W-1:0] in_grow_c1;
  wire [PACE_FIELD_W-1:0] in_parse_c1;
  wire [KEEP_IDX_W-1:0] in_idx0;
  wire [KEEP_IDX_W-1:0] in_idx1;
  wire in_pace0;
  wire in_pace1;
  wire in_pace_cap;
  wire in_pace_hit;

  genvar b;

  // byte enables to bit mask
  generate
    for (b = 0; b < AXIS_KEEP_W; b = b + 1) begin : g_keep
      assign in_keep_mask[8*b+:8] = {8{s_axis_tkeep[b]}};
    end
  endgenerate

  // handshake from flops
  assign in_wait = slot_phase & in_vld_c1 & ~in_last_c1;
  assign in_slot_open = in_open_q & ~in_skip_q & ~in_pace_q & ~in_bubble_q &
      (in_blank_q == {BLANK_W{1'b0}});
  assign in_ready = ~slot_hold & ((~slot_phase & in_slot_open) | in_wait | in_skip_q);
  assign s_axis_tready = in_ready;

  // beat events
  assign in_first_c0 = s_axis_tvalid & ~slot_hold & ~slot_phase & in_slot_open;
  assign in_second_c1 = s_axis_tvalid & ~slot_hold & in_wait;
  assign in_gap_c1 = ~s_axis_tvalid & ~slot_hold & in_wait;
  assign in_drain = s_axis_tvalid & ~slot_hold & in_skip_q;
  assign in_skip_d = (in_second_c1 & ~s_axis_tlast) | in_gap_c1 |
      (in_skip_q & ~(in_drain & s_axis_tlast));

  // a bubble request closes the next slot that would otherwise be open
  assign in_bubble_go = in_bubble_q & ~slot_hold & ~slot_phase & in_open_q & ~in_skip_q &
      ~in_pace_q & (in_blank_q == {BLANK_W{1'b0}});

  // flip at the boundary after an odd cycle that leaves no header open
  assign in_flip_go = ~slot_hold & slot_phase & ~in_skip_d & csr_flip_req & in_arm_q;

  // min(window, max_parse) + max_growth > 128 is split into two compares.
  // With contiguous tkeep the window compare is one keep bit.
  assign in_grow_now = prs_epoch ? prs_pace_b1[PACE_GROW_LO+:PACE_FIELD_W] :
      prs_pace_b0[PACE_GROW_LO+:PACE_FIELD_W];
  assign in_idx0 = WIN_BYTES_8[KEEP_IDX_W-1:0] - in_grow_now[KEEP_IDX_W-1:0];
  assign in_pace0 = (in_grow_now > WIN_BYTES_8) |
      ((in_grow_now > BEAT_BYTES) & s_axis_tkeep[in_idx0]);

  assign in_pace_c1 = in_epoch_c1 ? prs_pace_b1 : prs_pace_b0;
  assign in_grow_c1 = in_pace_c1[PACE_GROW_LO+:PACE_FIELD_W];
  assign in_parse_c1 = in_pace_c1[PACE_PARSE_LO+:PACE_FIELD_W];
  assign in_idx1 = BEAT_BYTES[KEEP_IDX_W-1:0] - in_grow_c1[KEEP_IDX_W-1:0];
  assign in_pace1 = (in_grow_c1 > BEAT_BYTES) |
      ((in_grow_c1 != {PACE_FIELD_W{1'b0}}) & s_axis_tkeep[in_idx1]);
  assign in_pace_cap = ({1'b0, in_parse_c1} + {1'b0, in_grow_c1}) > PACE_LIMIT;
  assign in_pace_hit = in_vld_c1 & in_pace_cap & (in_second_c1 ? in_pace1 : in_pace0_c1);

  // input state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open_q <= 1'b0;
      in_skip_q <= 1'b0;
      in_pace_q <= 1'b0;
      in_arm_q <= 1'b1;
      in_bubble_q <= 1'b0;
      in_blank_q <= {BLANK_W{1'b0}};
      prs_epoch <= 1'b0;
      prs_flip_ack <= 1'b0;
      prs_pkt_in <= 1'b0;
    end else begin
      in_open_q <= csr_sweep_done;
      prs_pkt_in <= in_first_c0;
      prs_flip_ack <= in_flip_go;
      if (!slot_hold) begin
        in_skip_q <= in_skip_d;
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

  // first beat
  always @(posedge gclk_pipe or negedge rst_n) begin
    if (!rst_n) begin
      in_vld_c1  <= 1'b0;
      in_last_c1 <= 1'b0;
    end else begin
      if (!slot_hold && !slot_phase) begin
        in_vld_c1 <= in_first_c0;
      end
      if (in_first_c0) begin
        in_last_c1 <= s_axis_tlast;
      end
    end
  end

  always @(posedge gclk_pipe) begin
    if (in_first_c0) begin
      in_epoch_c1 <= prs_epoch;
      in_beat_c1  <= s_axis_tdata & in_keep_mask;
      in_tuser_c1 <= s_axis_tuser;
      in_pace0_c1 <= in_pace0;
    end
  end

  // second beat
  always @(posedge gclk_pipe or negedge rst_n) begin
    if (!rst_n) begin
      in_vld_c2 <= 1'b0;
    end else if (!slot_hold && slot_phase) begin
      in_vld_c2 <= in_vld_c1;
    end
  end

  always @(posedge gclk_pipe) begin
    if (!slot_hold && slot_phase && in_vld_c1) begin
      in_epoch_c2 <= in_epoch_c1;
      in_win_c2 <= {(in_second_c1 ? (s_axis_tdata & in_keep_mask) : {AXIS_W{1'b0}}), in_beat_c1};
      in_tuser_c2 <= in_tuser_c1;
      in_state_c2 <= in_epoch_c1 ? prs_start_b1[START_STATE_LO+:PST_W] :
          prs_start_b0[START_STATE_LO+:PST_W];
      in_la_c2 <= in_epoch_c1 ? prs_start_b1[START_LA_LO+:LA_W] : prs_start_b0[START_LA_LO+:LA_W];
      in_drop_c2 <= in_gap_c1;
      in_reason_c2 <= in_gap_c1 ? RSN_GAP : RSN_NONE;
    end
  end

  // capture bank, the slot, flip, blank and pace flops above stay on the free clock
  assign in_bank_en = ~slot_hold & (slot_phase ? in_vld_c1 | in_vld_c2 : in_first_c0 | in_vld_c1);

endmodule
