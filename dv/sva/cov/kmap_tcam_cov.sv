module kmap_tcam_cov (
    input logic clk,
    input logic rst_n,
    input logic slot_phase,
    input logic slot_hold,
    input logic tc_look_q,
    input logic tc_chain_q,
    input logic tc_hit_c5,
    input logic tc_cmd_go,
    input logic tc_cmd_wr
);

  // chained and single lookups
  c_hit_single :
  cover property (@(posedge clk) disable iff (!rst_n) slot_phase && tc_hit_c5 && !tc_chain_q);
  c_hit_chained :
  cover property (@(posedge clk) disable iff (!rst_n) slot_phase && tc_hit_c5 && tc_chain_q);

  // entry write beside a lookup in flight
  c_write_beside_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) tc_cmd_go && tc_cmd_wr && tc_look_q);

endmodule
