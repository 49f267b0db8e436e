module kmap_pnr_mu (
    clk,
    gclk_match,
    rst_n,
    slot_hold,
    slot_hold_next,
    em_sweep_next,
    em_sweep_addr_next,
    em_cmd_mine,
    em_cmd_go,
    em_cmd_wr,
    em_cmd_sel,
    em_cmd_index,
    em_cmd_word,
    em_rmw_role_act,
    em_ways_next,
    em_way_addr_next,
    em_ad_unit_next,
    em_ad_addr_next,
    rmw_men_next,
    rmw_addr_next,
    rmw_wdata,
    em_rmw_bind_next,
    em_rmw_req_next,
    em_rmw_wr_next,
    em_men,
    em_wen,
    em_rd_q,
    em_word_q
);

  // verilator lint_off UNUSEDPARAM
  `include "kmap_defs.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer N_WAY = 4;

  input wire clk;
  input wire gclk_match;
  input wire rst_n;
  input wire slot_hold;
  input wire slot_hold_next;
  input wire em_sweep_next;
  input wire [MU_AW-1:0] em_sweep_addr_next;
  input wire em_cmd_mine;
  input wire em_cmd_go;
  input wire em_cmd_wr;
  input wire em_cmd_sel;
  input wire [MU_AW-1:0] em_cmd_index;
  input wire [MU_W-1:0] em_cmd_word;
  input wire em_rmw_role_act;
  input wire [N_WAY-1:0] em_ways_next;
  input wire [N_WAY*MU_AW-1:0] em_way_addr_next;
  input wire em_ad_unit_next;
  input wire [MU_AW-1:0] em_ad_addr_next;
  input wire [N_RMW-1:0] rmw_men_next;
  input wire [N_RMW*MU_AW-1:0] rmw_addr_next;
  input wire [N_RMW*MU_W-1:0] rmw_wdata;
  input wire [N_RMW-1:0] em_rmw_bind_next;
  input wire em_rmw_req_next;
  input wire em_rmw_wr_next;
  output wire em_men;
  output wire em_wen;
  output wire em_rd_q;
  output wire [MU_W-1:0] em_word_q;

  // shared gate of kmap_em
  wire em_port_cmd_gclk;

  kmap_icg u_port_cmd_icg (
      .clk        (clk),
      .icg_en     (em_cmd_mine | em_cmd_go | ~rst_n),
      .icg_test_en(1'b0),
      .icg_gclk   (em_port_cmd_gclk)
  );

  kmap_em_mu u_mu (
      .clk               (clk),
      .gclk_match        (gclk_match),
      .gclk_cmd          (em_port_cmd_gclk),
      .rst_n             (rst_n),
      .slot_hold         (slot_hold),
      .slot_hold_next    (slot_hold_next),
      .em_sweep_next     (em_sweep_next),
      .em_sweep_addr_next(em_sweep_addr_next),
      .em_cmd_mine       (em_cmd_mine),
      .em_cmd_go         (em_cmd_go),
      .em_cmd_wr         (em_cmd_wr),
      .em_cmd_sel        (em_cmd_sel),
      .em_cmd_index      (em_cmd_index),
      .em_cmd_word       (em_cmd_word),
      .em_rmw_role_act   (em_rmw_role_act),
      .em_ways_next      (em_ways_next),
      .em_way_addr_next  (em_way_addr_next),
      .em_ad_unit_next   (em_ad_unit_next),
      .em_ad_addr_next   (em_ad_addr_next),
      .rmw_men_next      (rmw_men_next),
      .rmw_addr_next     (rmw_addr_next),
      .rmw_wdata         (rmw_wdata),
      .em_rmw_bind_next  (em_rmw_bind_next),
      .em_rmw_req_next   (em_rmw_req_next),
      .em_rmw_wr_next    (em_rmw_wr_next),
      .mu_men            (em_men),
      .mu_wen            (em_wen),
      .mu_rd_q           (em_rd_q),
      .mu_word_q         (em_word_q)
  );

endmodule
