module kmap_icg (
    input  wire clk,
    input  wire icg_en,
    input  wire icg_test_en,
    output wire icg_gclk
);

`ifdef SYNTHESIS

  sg13g2_lgcp_1 u_cell (
      .CLK (clk),
      .GATE(icg_en | icg_test_en),
      .GCLK(icg_gclk)
  );

`else

  // latch open while the clock is low
  reg icg_latch;

  // verilator lint_off LATCH
  always @(*) begin
    if (!clk) begin
      icg_latch = icg_en | icg_test_en;
    end
  end

  // verilator lint_on LATCH

  assign icg_gclk = clk & icg_latch;

`endif

endmodule
