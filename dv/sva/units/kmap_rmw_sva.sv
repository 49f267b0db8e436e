module kmap_rmw_sva #(
    parameter int CELL_W  = 32,
    parameter int IDX_W   = 11,
    parameter int WORD_AW = 9,
    parameter int DATA_W  = 183,
    parameter int CHK_W   = 9
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    slot_phase,
    input logic                    slot_hold,
    input logic                    rmw_men,
    input logic                    rmw_wen,
    input logic [     WORD_AW-1:0] rmw_addr,
    input logic [DATA_W+CHK_W-1:0] rmw_wdata,
    input logic                    rmw_hdr_go,
    input logic                    rmw_cmd_go,
    input logic                    rmw_rd_c6,
    input logic                    rmw_cmd_mine,
    input logic                    rmw_cmd_pend,
    input logic                    rmw_tbl_ack,
    input logic                    rmw_tbl_sbe,
    input logic                    rmw_tbl_dbe,
    input logic                    rmw_bubble_req,
    input logic                    rmw_bank_en,
    input logic                    rmw_live_c9,
    input logic [             2:0] rmw_unit_c9,
    input logic [     WORD_AW-1:0] rmw_addr_c9,
    input logic [      DATA_W-1:0] rmw_data_c9,
    input logic [      DATA_W-1:0] rmw_cur_data,
    input logic [             2:0] rmw_write_back_unit,
    input logic [     WORD_AW-1:0] rmw_write_back_addr,
    input logic                    rmw_near_c9,
    input logic                    rmw_far_c9,
    input logic [             6:0] rmw_wait_q,
    input logic                    rmw_vld_c7,
    input logic                    rmw_vld_c9,
    input logic                    rmw_write_back_vld,
    input logic                    rmw_write_back_wr,
    input logic                    rmw_keep_c10,
    input logic                    rmw_pkt_dbe_c10,
    input logic                    rmw_err_sbe,
    input logic                    rmw_err_dbe,
    input logic [      DATA_W-1:0] rmw_write_back_data,
    input logic [      DATA_W-1:0] rmw_old_data
);

  localparam int WAIT_BOUND = 150;

  // reads and writes of the last five cycles that were not held
  logic [4:0] rd_hist;
  logic [WORD_AW-1:0] rd_addr_hist[5];
  logic wr_prev;
  logic wr_prev2;
  logic [2:0] wr_unit_prev;
  logic [2:0] wr_unit_prev2;
  logic [WORD_AW-1:0] wr_addr_prev;
  logic [WORD_AW-1:0] wr_addr_prev2;
  logic [DATA_W-1:0] wr_data_prev;
  logic [DATA_W-1:0] wr_data_prev2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_hist  <= '0;
      wr_prev  <= 1'b0;
      wr_prev2 <= 1'b0;
    end else if (!slot_hold) begin
      rd_hist <= {rd_hist[3:0], rmw_men & ~rmw_wen};
      rd_addr_hist[0] <= rmw_addr;
      for (int i = 1; i < 5; i++) rd_addr_hist[i] <= rd_addr_hist[i-1];
      wr_prev <= rmw_wen;
      wr_prev2 <= wr_prev;
      wr_unit_prev <= rmw_write_back_unit;
      wr_unit_prev2 <= wr_unit_prev;
      wr_addr_prev <= rmw_addr;
      wr_addr_prev2 <= wr_addr_prev;
      wr_data_prev <= rmw_wdata[DATA_W-1:0];
      wr_data_prev2 <= wr_data_prev;
    end
  end

  // commands open until their answer, and the slots they wait
  logic cmd_open;
  int   wait_slots;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_open   <= 1'b0;
      wait_slots <= 0;
    end else begin
      if (rmw_cmd_mine) cmd_open <= 1'b1;
      else if (rmw_tbl_ack) cmd_open <= 1'b0;
      if (rmw_cmd_mine || rmw_cmd_go) wait_slots <= 0;
      else if (rmw_cmd_pend && !slot_phase && !slot_hold) wait_slots <= wait_slots + 1;
    end
  end

  // the operand of cycle 9 is the word left by every earlier operation: a
  // write of this cycle or of two cycles before lands after the read
  logic [DATA_W-1:0] newest;
  logic check_operand;

  assign check_operand = rst_n && slot_phase && !slot_hold && rmw_live_c9;
  assign newest = (rmw_wen && rmw_write_back_unit == rmw_unit_c9 && rmw_addr == rmw_addr_c9) ?
      rmw_wdata[DATA_W-1:0] :
      (wr_prev2 && wr_unit_prev2 == rmw_unit_c9 && wr_addr_prev2 == rmw_addr_c9) ?
      wr_data_prev2 : rmw_data_c9;

  // memory port timing
  a_no_en_held :
  assert property (@(posedge clk) disable iff (!rst_n) slot_hold |-> !rmw_men);
  a_rd_even :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_men && !rmw_wen |-> !slot_phase);
  a_wr_odd :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_wen |-> rmw_men && slot_phase);
  a_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) !(rmw_hdr_go && rmw_cmd_go));
  a_wr_after_rd :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_wen |-> rd_hist[4] && rd_addr_hist[4] == rmw_addr);
  a_rd_is_op :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_men && !rmw_wen |-> rmw_rd_c6);

  // forwarding
  a_operand :
  assert property (@(posedge clk) disable iff (!rst_n) check_operand |-> rmw_cur_data == newest);
  a_near_early :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_near_c9 == (rmw_live_c9 && rmw_write_back_wr &&
      rmw_write_back_unit == rmw_unit_c9 && rmw_write_back_addr == rmw_addr_c9));
  a_far_early :
  assert property (@(posedge clk) disable iff (!rst_n) check_operand |-> rmw_far_c9 == (wr_prev2 &&
      wr_unit_prev2 == rmw_unit_c9 && wr_addr_prev2 == rmw_addr_c9));
  a_far_live :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_far_c9 |-> rmw_live_c9);

  // commands
  a_ack_open :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_tbl_ack |-> cmd_open);
  a_ack_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !rmw_tbl_ack |-> !rmw_tbl_sbe && !rmw_tbl_dbe);
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_tbl_ack |=> !rmw_tbl_ack);
  a_one_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_cmd_mine |-> !cmd_open);
  a_enter_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_cmd_pend |-> wait_slots < WAIT_BOUND);
  a_bubble_once :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_bubble_req |-> rmw_wait_q == 7'd64);
  a_bubble_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_bubble_req && !slot_hold |=> !rmw_bubble_req);

  // a bank that is not enabled keeps every register
  a_gated :
  assert property (@(posedge clk) disable iff (!rst_n) !rmw_bank_en |=> $stable(
      {
        rmw_cmd_pend,
        rmw_wait_q,
        rmw_vld_c7,
        rmw_vld_c9,
        rmw_write_back_vld,
        rmw_write_back_wr,
        rmw_keep_c10,
        rmw_pkt_dbe_c10,
        rmw_err_sbe,
        rmw_err_dbe,
        rmw_tbl_ack,
        rmw_bubble_req,
        rmw_data_c9,
        rmw_write_back_data,
        rmw_old_data
      }
  ));

endmodule
