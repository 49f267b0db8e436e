module kmap_em_cmd_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         seq_xapply_c2,
    input logic         seq_ad_rd_c6,
    input logic         em_sweep_on,
    input logic         em_sweep_done,
    input logic         em_cmd_mine,
    input logic         em_cmd_pend,
    input logic         em_cmd_go,
    input logic         em_cmd_wr,
    input logic         em_cmd_done,
    input logic         em_ans_en,
    input logic         em_tbl_ack,
    input logic [191:0] em_tbl_word
);

  // sweep runs alone
  a_sweep_alone :
  assert property (@(posedge clk) disable iff (!rst_n) em_sweep_on |-> !seq_xapply_c2 && !seq_ad_rd_c6 && !em_cmd_pend);
  a_sweep_final :
  assert property (@(posedge clk) disable iff (!rst_n) em_sweep_done |=> em_sweep_done);

  // commands
  a_cmd_single :
  assert property (@(posedge clk) disable iff (!rst_n) em_cmd_mine |-> !em_cmd_pend);
  a_cmd_go_once :
  assert property (@(posedge clk) disable iff (!rst_n) em_cmd_go |=> !em_cmd_pend);
  a_cmd_wr_ack :
  assert property (@(posedge clk) disable iff (!rst_n) em_cmd_go && em_cmd_wr |=> em_tbl_ack);
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) em_tbl_ack |=> !em_tbl_ack);

  // the answer word holds outside a read return and its acknowledge, and is zero unless acknowledged
  a_ans_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !em_ans_en |=> $stable(em_tbl_word));
  a_ans_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !em_tbl_ack |-> em_tbl_word == '0);
  a_ans_en :
  assert property (@(posedge clk) disable iff (!rst_n) em_ans_en |-> em_cmd_done || em_tbl_ack);

endmodule
