module kmap_em_mu_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         slot_hold,
    input logic         slot_phase,
    input logic         em_cmd_pend,
    input logic         em_cmd_sel,
    input logic         em_cmd_wr,
    input logic [  8:0] em_cmd_index,
    input logic         mu_hold,
    input logic         mu_phase,
    input logic         mu_cmd,
    input logic         mu_cmd_wr,
    input logic [  8:0] mu_index,
    input logic         mu_rd_q,
    input logic         mu_word_en,
    input logic [191:0] mu_word_q
);

  // slot copies equal their sources, command copies while a command is pending
  a_port_slot :
  assert property (@(posedge clk) disable iff (!rst_n) mu_hold == slot_hold && mu_phase == slot_phase);
  a_port_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) mu_cmd == (em_cmd_pend && em_cmd_sel));
  a_port_index :
  assert property (@(posedge clk) disable iff (!rst_n) em_cmd_pend |-> mu_index == em_cmd_index && mu_cmd_wr == em_cmd_wr);

  // the read data register loads only in the cycle after a read, never in a held cycle
  a_word_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !mu_word_en |=> $stable(mu_word_q));
  a_word_read :
  assert property (@(posedge clk) disable iff (!rst_n) mu_word_en |-> mu_rd_q && !slot_hold);

endmodule
