module kmap_slot_sva (
    input logic clk,
    input logic rst_n,
    input logic slot_hold,
    input logic slot_phase
);

`ifdef KMAP_HIER
  // A copy inside a hierarchical block cannot name the top's register, so
  // every copy stores its value at the clock edge, and the testbench compares
  // them with the reference copy's at the falling edge.
  import "DPI-C" function void kmap_slot_put(
    input int top,
    input int hold,
    input int phase
  );

  always @(posedge clk) if (rst_n) kmap_slot_put(0, int'(slot_hold), int'(slot_phase));
`else
  // every copy equals the reference copy of the top level
  a_copy_hold :
  assert property (@(posedge clk) disable iff (!rst_n) slot_hold == kmap_top.u_slot.slot_hold)
  else $error("slot hold copy %m differs from the reference");
  a_copy_phase :
  assert property (@(posedge clk) disable iff (!rst_n) slot_phase == kmap_top.u_slot.slot_phase)
  else $error("slot phase copy %m differs from the reference");
`endif

endmodule
