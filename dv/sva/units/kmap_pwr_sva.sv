module kmap_pwr_sva #(
    parameter integer BANKS = 8,
    parameter integer COUNTERS = 1,
    parameter integer COUNT_W = 32,
    parameter integer CARRIAGE = 1,
    parameter integer RMW_W = 3,
    parameter integer MEMEN_W = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [     BANKS-1:0] pwr_bank_en,
    input logic                  pwr_test_en,
    input logic [     BANKS-1:0] pwr_gate_en,
    input logic [     BANKS-1:0] pwr_gclk,
    input logic [     BANKS-1:0] pwr_open,
    input logic [  CARRIAGE-1:0] pwr_carriage_en,
    input logic [  CARRIAGE-1:0] pwr_carriage_gclk,
    input logic                  pwr_ev_slot,
    input logic                  pwr_ev_xlook,
    input logic                  pwr_ev_tlook,
    input logic [     RMW_W-1:0] pwr_ev_rmw,
    input logic [   MEMEN_W-1:0] pwr_ev_memen,
    input logic [          12:0] pwr_clear,
    input logic [13*COUNT_W-1:0] pwr_counts,
    input logic                  pwr_event_en,
    input logic                  pwr_event_gclk,
    input logic [          12:0] pwr_counter_en,
    input logic [          12:0] pwr_counter_gclk
);

  localparam int N_COUNT = 13;
  localparam int N_GCOUNT = N_COUNT - 1;
  localparam int N_EVENT = 5;
  localparam int BANK_OWN = BANKS - 1;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // a gated bank's clock does not pulse
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_gated :
    assert property (@(posedge pwr_gclk[bank]) disable iff (!rst_n) pwr_gate_en[bank] || pwr_test_en);
    if (bank != BANK_OWN) begin : g_unit
      a_enable :
      assert property (@(posedge clk) pwr_gate_en[bank] == pwr_bank_en[bank]);
    end
  end

  // a split carriage: each gate pulses only when enabled, and bank 0 is open when any is
  if (CARRIAGE > 1) begin : g_carriage
    for (genvar carry = 0; carry < CARRIAGE; carry++) begin : g_carry
      a_carry_gated :
      assert property (@(posedge pwr_carriage_gclk[carry]) pwr_carriage_en[carry] || pwr_test_en);
    end
    a_split_open :
    assert property (@(posedge clk) disable iff (!rst_n) pwr_open[0] == |pwr_carriage_en);
  end

  if (COUNTERS != 0) begin : g_count
    logic [MEMEN_W-1:0] inc[N_COUNT];
    logic [MEMEN_W-1:0] inc_q[N_COUNT];
    logic [N_COUNT-1:0] clear_q;
    logic [COUNT_W-1:0] step_q[N_COUNT];
    logic [N_COUNT-1:0] pulse_q;

    // events of the cycle, one per counter
    always_comb begin
      inc[0] = MEMEN_W'(pwr_ev_slot);
      inc[1] = MEMEN_W'(pwr_ev_xlook);
      inc[2] = MEMEN_W'(pwr_ev_tlook);
      inc[3] = MEMEN_W'(pwr_ev_rmw);
      inc[4] = pwr_ev_memen;
      for (int bank = 0; bank < BANKS; bank++) begin
        inc[N_EVENT+bank] = MEMEN_W'(pwr_open[bank] || pwr_test_en);
      end
    end

    // the counters take the events and clears of the cycle before
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inc_q   <= '{default: '0};
        clear_q <= '0;
      end else begin
        inc_q   <= inc;
        clear_q <= pwr_clear;
      end
    end

    // bank 7 is open when another counter's gate is
    a_own_open :
    assert property (@(posedge clk) disable iff (!rst_n)
                     pwr_open[BANK_OWN] == |pwr_counter_en[N_GCOUNT-1:0]);

    // the event registers load through a gate of their own
    a_event_gated :
    assert property (@(posedge pwr_event_gclk) disable iff (!rst_n) pwr_event_en || pwr_test_en);

    for (genvar count = 0; count < N_COUNT; count++) begin : g_gate
      // toggles on every pulse of the counter's gated clock
      always_ff @(posedge pwr_counter_gclk[count] or negedge rst_n) begin
        if (!rst_n) pulse_q[count] <= 1'b0;
        else pulse_q[count] <= !pulse_q[count];
      end

      // the gate opens exactly when the counter is cleared or can still count
      a_counter_en :
      assert property (@(posedge clk) disable iff (!rst_n) pwr_counter_en[count] == (clear_q[count] ||
                       (inc_q[count] != '0 && pwr_counts[COUNT_W*count+:COUNT_W] != COUNT_MAX)));
      a_counter_gated :
      assert property (@(posedge pwr_counter_gclk[count]) disable iff (!rst_n)
                       pwr_counter_en[count] || pwr_test_en);

      // a counter changes only on a pulse of its own clock
      a_counter_clock :
      assert property (@(posedge clk) disable iff (!rst_n) $changed(
          pwr_counts[COUNT_W*count+:COUNT_W]
      ) |-> $changed(
          pulse_q[count]
      ));
    end

    // each counter plus its registered events, saturated
    always_ff @(posedge clk) begin
      for (int count = 0; count < N_COUNT; count++) begin
        logic [COUNT_W:0] sum;
        sum = {1'b0, pwr_counts[COUNT_W*count+:COUNT_W]} + (COUNT_W + 1)'(inc_q[count]);
        step_q[count] <= sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];
      end
    end

    // counters step by the registered events, clear to zero and stay at the top
    for (genvar count = 0; count < N_COUNT; count++) begin : g_step
      a_count :
      assert property (@(posedge clk) disable iff (!rst_n) !clear_q[count] |=>
                       pwr_counts[COUNT_W*count+:COUNT_W] == step_q[count]);
      a_rise :
      assert property (@(posedge clk) disable iff (!rst_n) !pwr_clear[count] |=> ##1
                       pwr_counts[COUNT_W*count+:COUNT_W] >= $past(
          pwr_counts[COUNT_W*count+:COUNT_W]
      ));
      a_clear :
      assert property (@(posedge clk) disable iff (!rst_n) pwr_clear[count] |=> ##1
                       pwr_counts[COUNT_W*count+:COUNT_W] == '0);
      a_saturate :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !pwr_clear[count] ##1 pwr_counts[COUNT_W*count+:COUNT_W] == COUNT_MAX |=>
                       pwr_counts[COUNT_W*count+:COUNT_W] == COUNT_MAX);
    end
  end

endmodule
