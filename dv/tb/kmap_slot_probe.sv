// reference slot register of the top, for the copies' check in a
// hierarchical build
module kmap_slot_probe (
    input logic clk,
    input logic rst_n,
    input logic slot_rst_n,
    input logic slot_hold,
    input logic slot_phase
);
  import "DPI-C" function void kmap_slot_put(
    input int top,
    input int hold,
    input int phase
  );
  import "DPI-C" function int kmap_slot_check();

  int differ;
  bit reset_seen = 1'b0;

  always @(posedge clk) if (slot_rst_n) kmap_slot_put(1, int'(slot_hold), int'(slot_phase));

  // compared from the first reset on, not at the random start values
  always @(negedge rst_n) reset_seen <= 1'b1;

  always @(negedge clk) begin
    differ = kmap_slot_check();
    if (reset_seen && rst_n && differ != 0)
      $error("a slot register copy differs from the reference");
  end
endmodule

bind kmap_top kmap_slot_probe u_slot_probe (
    .clk       (clk),
    .rst_n     (rst_n),
    .slot_rst_n(u_slot.rst_n),
    .slot_hold (u_slot.slot_hold),
    .slot_phase(u_slot.slot_phase)
);
