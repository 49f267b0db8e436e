module kmap_sfu_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        slot_phase,
    input logic        slot_hold,
    input logic        sfu_cfg_hit,
    input logic [31:0] sfu_cfg_rdata,
    input logic [ 1:0] sfu_ack,
    input logic [ 1:0] sfu_rmw_men,
    input logic [ 1:0] sfu_res_vld_c11,
    input logic [13:0] sfu_res_cont_c11,
    input logic [ 1:0] seq_rmw_req_c6,
    input logic [ 1:0] sfu_go
);

  // results for the merge name a container
  genvar alu;
  generate
    for (alu = 0; alu < 2; alu = alu + 1) begin : g_alu
      a_res_cont :
      assert property (@(posedge clk) disable iff (!rst_n) sfu_res_vld_c11[alu] |->
                       sfu_res_cont_c11[7*alu+:7] < 7'd96);
      a_cmd_free_slot :
      assert property (@(posedge clk) disable iff (!rst_n) sfu_go[alu] |-> !seq_rmw_req_c6[alu]);
    end
  endgenerate

  // one command at a time, so at most one ALU answers
  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sfu_ack));
  a_men_held :
  assert property (@(posedge clk) disable iff (!rst_n) slot_hold |-> sfu_rmw_men == 2'b00);
  a_cfg_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !sfu_cfg_hit |-> sfu_cfg_rdata == 0);

endmodule
