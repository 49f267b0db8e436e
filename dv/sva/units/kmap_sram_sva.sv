module kmap_sram_sva (
    input logic clk,
    input logic sram_men,
    input logic sram_hold,
    input logic sram_gclk
);

  // macro clock edges, seen from the free clock
  logic edge_q;

  always_ff @(posedge sram_gclk) begin
    edge_q <= !edge_q;
  end

  // The latch of the clock gate starts at a random value, so the first edges
  // of a simulation may pass a clock with the macros disabled. The check
  // starts once the latch has followed the enable for a few cycles.
  logic [1:0] settle = 2'd0;

  always @(posedge clk) begin
    if (settle != 2'd3) begin
      settle <= settle + 2'd1;
    end
  end

  // the macros see an edge in exactly the cycles in which they are enabled and not held
  a_clock_access :
  assert property (@(posedge clk) settle == 2'd3 |=> $changed(
      edge_q
  ) == $past(
      sram_men && !sram_hold
  ))
  else $error("macro clock edge without an access, or an access without a macro clock edge");

endmodule
