module kmap_slot_sva (
    input logic clk,
    input logic rst_n,
    input logic slot_hold,
    input logic slot_phase
);

  // every copy equals the reference copy of the top level
  a_copy_hold :
  assert property (@(posedge clk) disable iff (!rst_n) slot_hold == kmap_top.u_slot.slot_hold)
  else $error("slot hold copy %m differs from the reference");
  a_copy_phase :
  assert property (@(posedge clk) disable iff (!rst_n) slot_phase == kmap_top.u_slot.slot_phase)
  else $error("slot phase copy %m differs from the reference");

endmodule
