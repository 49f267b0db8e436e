module kmap_em_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        slot_phase,
    input logic        slot_hold,
    input logic        em_pkt_way,
    input logic        em_pkt_ad,
    input logic        em_cmd_go,
    input logic        em_cmd_wr,
    input logic [ 3:0] rmw_men,
    input logic [31:0] em_rmw_bind,
    input logic [ 3:0] em_way_hit_c4,
    input logic [ 3:0] em_way_dbe_c4
);

  logic even;
  logic [7:0] em_rmw_req_units;

  assign even = !slot_phase && !slot_hold;

  always_comb begin
    em_rmw_req_units = '0;
    for (int client = 0; client < 4; client++) begin
      em_rmw_req_units |= em_rmw_bind[8*client+:8] & {8{rmw_men[client]}};
    end
  end

  // every cuckoo way holds live entries
  c_hit_way0 :
  cover property (@(posedge clk) disable iff (!rst_n) even && em_way_hit_c4[0]);
  c_hit_way1 :
  cover property (@(posedge clk) disable iff (!rst_n) even && em_way_hit_c4[1]);
  c_hit_way2 :
  cover property (@(posedge clk) disable iff (!rst_n) even && em_way_hit_c4[2]);
  c_hit_way3 :
  cover property (@(posedge clk) disable iff (!rst_n) even && em_way_hit_c4[3]);

  // entry writes in the spare cycle of a slot that looks up, as in a cuckoo move
  c_write_beside_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) em_pkt_way ##1 (em_cmd_go && em_cmd_wr));
  c_client_beside_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) (em_pkt_way || em_pkt_ad) && em_rmw_req_units != '0);

endmodule
