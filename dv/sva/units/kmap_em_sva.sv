module kmap_em_sva (
    input logic          clk,
    input logic          rst_n,
    input logic          slot_phase,
    input logic          slot_hold,
    input logic          seq_xapply_c2,
    input logic          seq_ad_rd_c6,
    input logic          em_sweep_done,
    input logic [   7:0] em_men,
    input logic [   7:0] em_wen,
    input logic          em_pkt_way,
    input logic          em_pkt_ad,
    input logic [   7:0] em_way_units_c2,
    input logic [   7:0] em_ad_unit_c6,
    input logic          em_cmd_go,
    input logic          em_cmd_wr,
    input logic [   7:0] em_cmd_port,
    input logic [   3:0] rmw_men,
    input logic [   3:0] rmw_wen,
    input logic [  35:0] rmw_addr,
    input logic [ 767:0] rmw_wdata,
    input logic [  31:0] em_rmw_bind,
    input logic          em_sweep_on,
    input logic [   8:0] em_sweep_addr,
    input logic [  31:0] em_ways_c2,
    input logic [  35:0] em_way_addr_c2,
    input logic [  10:0] seq_ad_ptr_c6,
    input logic [  11:0] csr_tbl_index,
    input logic [ 191:0] em_cmd_word,
    input logic [  71:0] em_pin_addr,
    input logic [1535:0] em_pin_wdata,
    input logic          em_xhit_c5,
    input logic          em_xdbe_c5,
    input logic          em_match_en,
    input logic          em_ad_en,
    input logic [   7:0] em_rd_q,
    input logic [  31:0] em_rmw_sel_q,
    input logic          em_look_c3,
    input logic          em_look_c4,
    input logic [ 127:0] em_key_c4,
    input logic [   4:0] em_xinstr_c5,
    input logic [   7:0] em_ad_unit_c7,
    input logic [   7:0] em_ad_unit_c8,
    input logic [   8:0] em_ad_addr_c8,
    input logic          em_ad_vld_c9,
    input logic [ 127:0] em_ad_c9,
    input logic          em_ad_dbe_c9
);

  logic [7:0] way_req;
  logic [7:0] ad_req;
  logic [7:0] cmd_req;
  logic [7:0] em_rmw_req_units;
  logic [7:0] em_rmw_wr_units;

  assign way_req = {8{em_pkt_way}} & em_way_units_c2;
  assign ad_req  = {8{em_pkt_ad}} & em_ad_unit_c6;
  assign cmd_req = {8{em_cmd_go}} & em_cmd_port;

  always_comb begin
    em_rmw_req_units = '0;
    em_rmw_wr_units  = '0;
    for (int client = 0; client < 4; client++) begin
      em_rmw_req_units |= em_rmw_bind[8*client+:8] & {8{rmw_men[client]}};
      em_rmw_wr_units |= em_rmw_bind[8*client+:8] & {8{rmw_men[client] && rmw_wen[client]}};
    end
  end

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

  // Every unit's port registers hold what the select of the access cycle
  // gives, in every cycle in which the macros sample them.
  generate
    for (unit = 0; unit < 8; unit = unit + 1) begin : g_port
      logic select_men;
      logic select_wen;
      logic [8:0] select_addr;
      logic [191:0] select_wdata;

      always_comb begin
        select_men = !slot_hold && (em_sweep_on || cmd_req[unit] || em_rmw_req_units[unit] ||
            (!slot_phase && ((seq_xapply_c2 && em_way_units_c2[unit]) || em_ad_unit_c6[unit])));
        select_wen = em_sweep_on || (cmd_req[unit] && em_cmd_wr) || em_rmw_wr_units[unit];
        select_addr = '0;
        for (int way = 0; way < 4; way++) begin
          if (em_ways_c2[8*way+unit]) select_addr = em_way_addr_c2[9*way+:9];
        end
        if (em_sweep_on) select_addr = em_sweep_addr;
        else if (slot_phase) select_addr = csr_tbl_index[8:0];
        else if (em_ad_unit_c6[unit]) select_addr = seq_ad_ptr_c6[8:0];
        select_wdata = em_sweep_on ? '0 : em_cmd_word;
        for (int client = 0; client < 4; client++) begin
          if (!em_sweep_on && rmw_men[client] && em_rmw_bind[8*client+unit]) begin
            select_addr  = rmw_addr[9*client+:9];
            select_wdata = rmw_wdata[192*client+:192];
          end
        end
      end

      a_pin_men :
      assert property (@(posedge clk) disable iff (!rst_n) em_men[unit] == select_men);
      a_pin_wen :
      assert property (@(posedge clk) disable iff (!rst_n) em_men[unit] |-> em_wen[unit] == select_wen);
      a_pin_addr :
      assert property (@(posedge clk) disable iff (!rst_n) em_men[unit] |->
                       em_pin_addr[9*unit+:9] == select_addr);
      a_pin_wdata :
      assert property (@(posedge clk) disable iff (!rst_n) em_men[unit] && em_wen[unit] |->
                       em_pin_wdata[192*unit+:192] == select_wdata);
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
