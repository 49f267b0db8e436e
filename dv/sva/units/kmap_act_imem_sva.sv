module kmap_act_imem_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         slot_phase,
    input logic         slot_hold,
    input logic         csr_cfg_copy,
    input logic         seq_ins_rd_c6,
    input logic         act_sweep_done,
    input logic         act_copy_busy,
    input logic         imem_sweep_go,
    input logic         imem_pkt_go,
    input logic         imem_copy_go,
    input logic         imem_cmd_go,
    input logic         imem_cmd_mine,
    input logic         imem_cmd_pend,
    input logic         imem_cmd_wr,
    input logic         imem_men,
    input logic         imem_wen,
    input logic         imem_to_word,
    input logic [  1:0] imem_raw_src,
    input logic         act_tbl_ack,
    input logic         imem_dbe_c9,
    input logic         imem_bank_en,
    input logic         imem_rd_q,
    input logic         imem_raw_vld,
    input logic [  5:0] imem_raw_addr,
    input logic         imem_sbe_q,
    input logic         imem_dbe_q,
    input logic         imem_ack_rd,
    input logic [  5:0] imem_sweep_addr,
    input logic [  4:0] imem_copy_index,
    input logic         act_err_sbe,
    input logic         act_err_dbe,
    input logic [522:0] imem_raw_q,
    input logic [522:0] imem_word_q,
    input logic         prs_epoch,
    input logic [  1:0] csr_tbl_op,
    input logic [ 11:0] csr_tbl_index,
    input logic [767:0] csr_tbl_wdata,
    input logic         seq_epoch_c6,
    input logic [  4:0] seq_instr_c6,
    input logic         imem_copy_write,
    input logic         imem_cmd_bank,
    input logic [ 10:0] imem_wr_chk,
    input logic [  2:0] imem_group_men,
    input logic [  2:0] imem_group_wen,
    input logic [ 17:0] imem_group_addr,
    input logic [522:0] imem_group_wdata
);

  localparam [1:0] RD_PKT = 2'd0;
  localparam [1:0] OP_WRITE = 2'd1;

  // port as the select of the access cycle forms it
  logic [  5:0] select_addr;
  logic [522:0] select_wdata;

  always_comb begin
    select_addr  = {imem_cmd_bank, csr_tbl_index[4:0]};
    select_wdata = csr_tbl_wdata[522:0];
    if (imem_sweep_go) begin
      select_addr  = imem_sweep_addr;
      select_wdata = '0;
    end else if (imem_pkt_go) begin
      select_addr = {seq_epoch_c6, seq_instr_c6};
    end else if (imem_copy_go) begin
      select_addr  = {prs_epoch ^ imem_copy_write, imem_copy_index};
      select_wdata = imem_raw_q;
    end else if (csr_tbl_op == OP_WRITE) begin
      select_wdata = {imem_wr_chk, csr_tbl_wdata[511:0]};
    end
  end

  // every group's port registers hold what the select gives in the cycles the macros sample them
  a_group_men :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (imem_group_men & {3{!slot_hold}}) == {3{imem_men}});
  a_group_wen :
  assert property (@(posedge clk) disable iff (!rst_n) imem_men |-> imem_group_wen == {3{imem_wen}});
  a_group_addr :
  assert property (@(posedge clk) disable iff (!rst_n) imem_men |-> imem_group_addr == {3{select_addr}});
  a_group_wdata :
  assert property (@(posedge clk) disable iff (!rst_n) imem_men && imem_wen |-> imem_group_wdata == select_wdata);

  // one port user per cycle, never in a held cycle
  a_men_hold :
  assert property (@(posedge clk) disable iff (!rst_n) slot_hold |-> !imem_men);
  a_one_src :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {imem_sweep_go, imem_pkt_go, imem_copy_go, imem_cmd_go}
  ));
  a_men_src :
  assert property (@(posedge clk) disable iff (!rst_n) imem_men |->
                   imem_sweep_go || imem_pkt_go || imem_copy_go || imem_cmd_go);

  // packets read in even cycles, copy and commands use odd ones
  a_pkt_even :
  assert property (@(posedge clk) disable iff (!rst_n) imem_pkt_go |-> !slot_phase && !imem_wen);
  a_spare_odd :
  assert property (@(posedge clk) disable iff (!rst_n) imem_copy_go || imem_cmd_go |-> slot_phase);
  a_pkt_served :
  assert property (@(posedge clk) disable iff (!rst_n) act_sweep_done && seq_ins_rd_c6 && !slot_phase && !slot_hold |->
                   imem_pkt_go);
  a_even_no_wr :
  assert property (@(posedge clk) disable iff (!rst_n) act_sweep_done && !slot_phase |-> !imem_wen);

  // the shared word register relies on packet words landing in even cycles
  a_word_phase :
  assert property (@(posedge clk) disable iff (!rst_n) imem_to_word |-> slot_phase == (imem_raw_src != RD_PKT));

  // copy and commands
  a_copy_start :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cfg_copy |-> !act_copy_busy);
  a_cmd_single :
  assert property (@(posedge clk) disable iff (!rst_n) imem_cmd_mine |-> !imem_cmd_pend);
  a_cmd_no_copy :
  assert property (@(posedge clk) disable iff (!rst_n) imem_cmd_mine |-> !act_copy_busy);
  a_cmd_wr_ack :
  assert property (@(posedge clk) disable iff (!rst_n) imem_cmd_go && imem_cmd_wr |=> act_tbl_ack);
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) act_tbl_ack |=> !act_tbl_ack);
  a_sweep_final :
  assert property (@(posedge clk) disable iff (!rst_n) act_sweep_done |=> act_sweep_done);

  // instruction path registers hold while their bank is closed
  a_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !imem_bank_en |=> $stable(
      imem_rd_q
  ) && $stable(
      imem_raw_vld
  ) && $stable(
      imem_raw_addr
  ) && $stable(
      imem_sbe_q
  ) && $stable(
      imem_dbe_q
  ) && $stable(
      imem_ack_rd
  ) && $stable(
      act_tbl_ack
  ) && $stable(
      imem_sweep_addr
  ) && $stable(
      imem_copy_index
  ) && $stable(
      act_copy_busy
  ) && $stable(
      imem_cmd_pend
  ) && $stable(
      act_err_sbe
  ) && $stable(
      act_err_dbe
  ));

  // the raw word loads only in the cycle after a read, the decoded word only when one is decoded
  a_raw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !(imem_rd_q && !slot_hold) |=> $stable(
      imem_raw_q
  ));
  a_word_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !(imem_to_word && !slot_hold) |=> $stable(
      imem_word_q
  ));

  // the instruction memory reads in an even cycle only for a hit
  a_men_reason :
  assert property (@(posedge clk) disable iff (!rst_n) imem_men && !slot_phase && act_sweep_done |-> seq_ins_rd_c6);

endmodule
