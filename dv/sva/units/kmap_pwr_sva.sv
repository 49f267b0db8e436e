module kmap_pwr_sva #(
    parameter integer BANKS = 8,
    parameter integer COUNT_W = 32,
    parameter integer CARRIAGE = 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [      BANKS-1:0] pwr_bank_en,
    input logic                   pwr_test_en,
    input logic [      BANKS-1:0] pwr_gate_en,
    input logic [      BANKS-1:0] pwr_gclk,
    input logic [      BANKS-1:0] pwr_open,
    input logic [   CARRIAGE-1:0] pwr_carriage_en,
    input logic [   CARRIAGE-1:0] pwr_carriage_gclk,
    input logic [           12:0] pwr_clear,
    input logic [13*COUNT_W-1:0] pwr_counts
);

  localparam int N_COUNT = 13;
  localparam int N_GCOUNT = N_COUNT - 1;
  localparam int BANK_OWN = BANKS - 1;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // a gated bank's clock does not pulse
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_gated : assert property (@(posedge pwr_gclk[bank]) disable iff (!rst_n) pwr_gate_en[bank] || pwr_test_en);
    if (bank != BANK_OWN) begin : g_unit
      a_enable : assert property (@(posedge clk) pwr_gate_en[bank] == (pwr_bank_en[bank] || !rst_n));
    end
  end

  // every gate is open in reset
  a_reset_open : assert property (@(posedge clk) !rst_n |-> pwr_gate_en == '1);

  // a split carriage: each gate pulses only when enabled, and bank 0 is open when any is
  if (CARRIAGE > 1) begin : g_carriage
    for (genvar carry = 0; carry < CARRIAGE; carry++) begin : g_carry
      a_carry_gated :
      assert property (@(posedge pwr_carriage_gclk[carry]) pwr_carriage_en[carry] || pwr_test_en || !rst_n);
    end
    a_split_open :
    assert property (@(posedge clk) disable iff (!rst_n) pwr_open[0] == |pwr_carriage_en);
  end

  // the counter bank changes only on a pulse of its own clock
  a_own_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !(pwr_gate_en[BANK_OWN] || pwr_test_en) |=>
                   $stable(pwr_counts[N_GCOUNT*COUNT_W-1:0]));

  // counters rise, clear to zero and stay at the top
  for (genvar count = 0; count < N_COUNT; count++) begin : g_count
    a_rise :
    assert property (@(posedge clk) disable iff (!rst_n) !pwr_clear[count] |=>
                     pwr_counts[COUNT_W*count+:COUNT_W] >= $past(pwr_counts[COUNT_W*count+:COUNT_W]));
    a_clear :
    assert property (@(posedge clk) disable iff (!rst_n) pwr_clear[count] |=>
                     pwr_counts[COUNT_W*count+:COUNT_W] == '0);
    a_saturate :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !pwr_clear[count] && pwr_counts[COUNT_W*count+:COUNT_W] == COUNT_MAX |=>
                     pwr_counts[COUNT_W*count+:COUNT_W] == COUNT_MAX);
  end

endmodule
