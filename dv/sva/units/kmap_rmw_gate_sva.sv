module kmap_rmw_gate_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       slot_hold,
    input logic [2:0] stg_id,
    input logic       seq_active_c0,
    input logic       csr_tbl_req,
    input logic [2:0] csr_tbl_tgt,
    input logic [2:0] csr_tbl_stage,
    input logic       sfu_tbl_ack,
    input logic       mtr_tbl_ack,
    input logic       sfu_bank_en,
    input logic       mtr_bank_en
);

  `include "kmap_defs.vh"
  `include "kmap_regs.vh"

  // unheld cycles from a header's apply decision to its last write-back and
  // error report, and from a command's acknowledge to its last forwarding flop
  localparam logic [4:0] HDR_SPAN = 5'd20;
  localparam logic [3:0] CMD_TAIL = 4'd8;

  logic cmd_mine;
  logic cmd_busy;
  logic [4:0] hdr_left;
  logic [3:0] cmd_left;

  assign cmd_mine = csr_tbl_req && csr_tbl_stage == stg_id &&
      (csr_tbl_tgt == TGT_REG || csr_tbl_tgt == TGT_METER || csr_tbl_tgt == TGT_COUNT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_left <= '0;
      cmd_busy <= 1'b0;
      cmd_left <= '0;
    end else begin
      if (seq_active_c0) hdr_left <= HDR_SPAN;
      else if (!slot_hold && hdr_left != '0) hdr_left <= hdr_left - 5'd1;
      if (cmd_mine) cmd_busy <= 1'b1;
      else if (sfu_tbl_ack || mtr_tbl_ack) cmd_busy <= 1'b0;
      if (sfu_tbl_ack || mtr_tbl_ack) cmd_left <= CMD_TAIL;
      else if (!slot_hold && cmd_left != '0) cmd_left <= cmd_left - 4'd1;
    end
  end

  // Headers that apply nothing (a bypassed stage, a drop, a later next table)
  // leave the read-modify-write bank closed, which only a command opens.
  a_rmw_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (sfu_bank_en || mtr_bank_en) |->
                   hdr_left != '0 || cmd_mine || cmd_busy || cmd_left != '0)
  else $error("read-modify-write bank open without an active header or a command");

endmodule
