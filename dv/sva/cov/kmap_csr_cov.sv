module kmap_csr_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       slot_hold,
    input logic       csr_tbl_req,
    input logic [2:0] csr_tbl_tgt,
    input logic [1:0] csr_tbl_op,
    input logic [2:0] csr_cm_state,
    input logic       csr_commit_busy,
    input logic       csr_cmd_busy,
    input logic       csr_cmd_refuse_c1,
    input logic       csr_commit_refuse_c1,
    input logic       csr_shadow_refuse_c1,
    input logic       csr_sweep_done,
    input logic       csr_dbe_event,
    input logic       csr_sbe_event
);

  `include "kmap_regs.vh"

  localparam logic [2:0] CM_WAIT_CMD = 3'd1;
  localparam logic [2:0] CM_WAIT_COPY = 3'd5;

  // commands of every target, ordered ones included
  c_cmd_mem_write :
  cover property (@(posedge clk) disable iff (!rst_n) csr_tbl_req && csr_tbl_tgt == TGT_MEM && csr_tbl_op == OP_WRITE);
  c_cmd_tern :
  cover property (@(posedge clk) disable iff (!rst_n) csr_tbl_req && csr_tbl_tgt == TGT_TERN);
  c_cmd_reg_read :
  cover property (@(posedge clk) disable iff (!rst_n) csr_tbl_req && csr_tbl_tgt == TGT_REG && csr_tbl_op == OP_READ);
  c_cmd_meter_write :
  cover property (@(posedge clk) disable iff (!rst_n) csr_tbl_req && csr_tbl_tgt == TGT_METER && csr_tbl_op == OP_WRITE);
  c_cmd_count_read :
  cover property (@(posedge clk) disable iff (!rst_n) csr_tbl_req && csr_tbl_tgt == TGT_COUNT && csr_tbl_op == OP_READ);
  c_cmd_raw_write :
  cover property (@(posedge clk) disable iff (!rst_n) csr_tbl_req && csr_tbl_tgt >= TGT_REG && csr_tbl_tgt <= TGT_COUNT &&
                  csr_tbl_op == OP_WRITE_RAW);
  c_cmd_refused :
  cover property (@(posedge clk) disable iff (!rst_n) csr_cmd_refuse_c1);

  // commit
  c_commit_waits_cmd :
  cover property (@(posedge clk) disable iff (!rst_n) csr_cm_state == CM_WAIT_CMD);
  c_commit_waits_copy :
  cover property (@(posedge clk) disable iff (!rst_n) csr_cm_state == CM_WAIT_COPY);
  c_commit_held :
  cover property (@(posedge clk) disable iff (!rst_n) csr_commit_busy && slot_hold);
  c_commit_refused :
  cover property (@(posedge clk) disable iff (!rst_n) csr_commit_refuse_c1 || csr_shadow_refuse_c1);

  // error counters and log

  // a command in the first cycles after the sweep
  c_cmd_after_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(csr_sweep_done) ##[0:4] csr_tbl_req);

endmodule
