module kmap_rmw_cov #(
    parameter int CLIENT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic slot_phase,
    input logic slot_hold,
    input logic rmw_vld_c9,
    input logic rmw_hdr_c9,
    input logic rmw_near_c9,
    input logic rmw_far_c9,
    input logic rmw_cmd_pend,
    input logic rmw_bubble_req,
    input logic rmw_keep_c10
);

  `include "kmap_defs.vh"

  logic op_c9;
  logic cmd_c9;

  assign op_c9  = slot_phase && !slot_hold && rmw_hdr_c9;
  assign cmd_c9 = slot_phase && !slot_hold && rmw_vld_c9 && !rmw_hdr_c9;

  // forwarding from the previous slot and from the one before it, per client
  c_near_register :
  cover property (@(posedge clk) disable iff (!rst_n) CLIENT <= RMW_SFU1 && op_c9 && rmw_near_c9);
  c_far_register :
  cover property (@(posedge clk) disable iff (!rst_n) CLIENT <= RMW_SFU1 && op_c9 && rmw_far_c9 && !rmw_near_c9);
  c_near_meter :
  cover property (@(posedge clk) disable iff (!rst_n) CLIENT == RMW_MTR && op_c9 && rmw_near_c9);
  c_far_meter :
  cover property (@(posedge clk) disable iff (!rst_n) CLIENT == RMW_MTR && op_c9 && rmw_far_c9 && !rmw_near_c9);
  c_near_counter :
  cover property (@(posedge clk) disable iff (!rst_n) CLIENT == RMW_CNT && op_c9 && rmw_near_c9);
  c_far_counter :
  cover property (@(posedge clk) disable iff (!rst_n) CLIENT == RMW_CNT && op_c9 && rmw_far_c9 && !rmw_near_c9);

  // ordered commands
  c_cmd_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_c9 && (rmw_near_c9 || rmw_far_c9));
  c_hdr_near_cmd :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_c9 ##[1:4] (op_c9 && (rmw_near_c9 || rmw_far_c9)));
  c_cmd_bubble :
  cover property (@(posedge clk) disable iff (!rst_n) rmw_cmd_pend && rmw_bubble_req);

endmodule
