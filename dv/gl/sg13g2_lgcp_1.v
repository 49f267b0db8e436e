module sg13g2_lgcp_1 (
    input  wire CLK,
    input  wire GATE,
    output wire GCLK
);

  // latch open while the clock is low
  reg gate_latch;

  // verilator lint_off LATCH
  always @(*) begin
    if (!CLK) begin
      gate_latch = GATE;
    end
  end
  // verilator lint_on LATCH

  assign GCLK = CLK & gate_latch;

endmodule
