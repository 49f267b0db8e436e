module kmap_pwr_sva #(
    parameter integer BANKS = 8,
    parameter integer COUNT_W = 32
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [      BANKS-1:0] pwr_bank_en,
    input logic                   pwr_test_en,
    input logic [      BANKS-1:0] pwr_gate_en,
    input logic [      BANKS-1:0] pwr_gclk,
    input logic [           12:0] pwr_clear,
    input logic [13*COUNT_W-1:0] pwr_counts
);

  localparam int N_COUNT = 13;
  localparam int N_GCOUNT = N_COUNT - 1;
  localparam int BANK_OWN = BANKS - 1;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // a gated bank's clock does not pulse
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_gated : assert property (@(posedge pwr_gclk[bank]) pwr_gate_en[bank] || pwr_test_en);
    if (bank != BANK_OWN) begin : g_unit
      a_enable : assert property (@(posedge clk) pwr_gate_en[bank] == pwr_bank_en[bank]);
    end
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
