module kmap_em_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         slot_phase,
    input logic         slot_hold,
    input logic         seq_xapply_c2,
    input logic         seq_ad_rd_c6,
    input logic         em_sweep_done,
    input logic [  7:0] em_men,
    input logic [  7:0] em_wen,
    input logic         em_pkt_way,
    input logic         em_pkt_ad,
    input logic [  7:0] em_way_units_c2,
    input logic [  7:0] em_ad_unit_c6,
    input logic         em_cmd_go,
    input logic         em_cmd_wr,
    input logic [  7:0] em_cmd_port,
    input logic [  7:0] em_rmw_req_units,
    input logic [  7:0] em_rmw_wr_units,
    input logic         em_xhit_c5,
    input logic         em_xdbe_c5,
    input logic         em_match_en,
    input logic         em_ad_en,
    input logic [  7:0] em_rd_q,
    input logic [ 31:0] em_rmw_sel_q,
    input logic         em_look_c3,
    input logic         em_look_c4,
    input logic [127:0] em_key_c4,
    input logic [  4:0] em_xinstr_c5,
    input logic [  7:0] em_ad_unit_c7,
    input logic [  7:0] em_ad_unit_c8,
    input logic [  8:0] em_ad_addr_c8,
    input logic         em_ad_vld_c9,
    input logic [127:0] em_ad_c9,
    input logic         em_ad_dbe_c9
);

  logic [7:0] way_req;
  logic [7:0] ad_req;
  logic [7:0] cmd_req;

  assign way_req = {8{em_pkt_way}} & em_way_units_c2;
  assign ad_req  = {8{em_pkt_ad}} & em_ad_unit_c6;
  assign cmd_req = {8{em_cmd_go}} & em_cmd_port;

  // enables only for the sweep, a packet, a command or a client, never in a held cycle
  a_men_hold :
  assert property (@(posedge clk) disable iff (!rst_n) slot_hold |-> em_men == '0);
  a_men_source :
  assert property (@(posedge clk) disable iff (!rst_n) em_sweep_done |->
                   (em_men & ~(way_req | ad_req | cmd_req | em_rmw_req_units)) == '0);
  a_wen_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) em_sweep_done |->
                   (em_men & em_wen) == ((cmd_req & {8{em_cmd_wr}}) | em_rmw_wr_units));

  // packet reads in even cycles, commands and client write-backs in odd ones
  a_way_even :
  assert property (@(posedge clk) disable iff (!rst_n) em_sweep_done && slot_phase |->
                   (em_men & ~(cmd_req | em_rmw_wr_units)) == '0);
  a_rmw_read_even :
  assert property (@(posedge clk) disable iff (!rst_n) slot_phase |-> (em_rmw_req_units & ~em_rmw_wr_units) == '0);
  a_cmd_odd :
  assert property (@(posedge clk) disable iff (!rst_n) em_sweep_done && !slot_phase |-> (em_men & cmd_req) == '0);
  a_way_all :
  assert property (@(posedge clk) disable iff (!rst_n) em_sweep_done && !slot_hold && !slot_phase && seq_xapply_c2 |->
                   (em_men & em_way_units_c2) == em_way_units_c2);

  // one access per memory unit and cycle
  genvar unit;
  generate
    for (unit = 0; unit < 8; unit = unit + 1) begin : g_unit
      a_unit_one :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {way_req[unit], ad_req[unit], cmd_req[unit], em_rmw_req_units[unit]}
      ));
    end
  endgenerate

  // action data from one unit
  a_ad_unit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(em_ad_unit_c6));
  a_ad_unit_rd :
  assert property (@(posedge clk) disable iff (!rst_n) em_ad_unit_c6 != '0 |-> seq_ad_rd_c6);

  // a double-bit error in a way word never hits
  a_dbe_no_hit :
  assert property (@(posedge clk) disable iff (!rst_n) em_xdbe_c5 |-> !em_xhit_c5);

  // match and action data registers hold while their part of the bank enable is low
  a_match_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !em_match_en |=> $stable(
      em_rd_q
  ) && $stable(
      em_rmw_sel_q
  ) && $stable(
      em_look_c3
  ) && $stable(
      em_look_c4
  ) && $stable(
      em_key_c4
  ) && $stable(
      em_xhit_c5
  ) && $stable(
      em_xdbe_c5
  ) && $stable(
      em_xinstr_c5
  ));
  a_ad_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !em_ad_en |=> $stable(
      em_ad_unit_c7
  ) && $stable(
      em_ad_unit_c8
  ) && $stable(
      em_ad_addr_c8
  ) && $stable(
      em_ad_vld_c9
  ) && $stable(
      em_ad_c9
  ) && $stable(
      em_ad_dbe_c9
  ));

  // action data is zero in every slot that read none
  a_ad_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !em_ad_vld_c9 |-> em_ad_c9 == '0 && !em_ad_dbe_c9);

endmodule
