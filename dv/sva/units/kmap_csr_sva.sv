module kmap_csr_sva #(
    parameter int STAGES = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              slot_hold,
    input logic              csr_cfg_wr,
    input logic              csr_cfg_rd,
    input logic [      13:0] csr_cfg_addr,
    input logic              csr_cfg_copy,
    input logic              csr_tbl_req,
    input logic [       2:0] csr_tbl_tgt,
    input logic [       1:0] csr_tbl_op,
    input logic              csr_tbl_view,
    input logic [       2:0] csr_tbl_stage,
    input logic [       2:0] csr_tbl_unit,
    input logic [      11:0] csr_tbl_index,
    input logic [     767:0] csr_tbl_wdata,
    input logic              prs_tbl_ack,
    input logic [STAGES-1:0] stg_tbl_ack,
    input logic              csr_cmd_busy,
    input logic              csr_commit_busy,
    input logic [       2:0] csr_cm_state,
    input logic              csr_flip_req,
    input logic              prs_flip_ack,
    input logic              csr_sweep_done,
    input logic [STAGES-1:0] stg_copy_busy,
    input logic              csr_cfg_pass,
    input logic [       7:0] csr_arb_weights,
    input logic              prs_pkt_in,
    input logic              prs_pkt_egr
);

  `include "kmap_defs.vh"
  `include "kmap_regs.vh"

  localparam [2:0] CM_IDLE = 3'd0;
  localparam [2:0] CM_FLIP = 3'd2;
  localparam [2:0] CM_DRAIN = 3'd3;
  localparam [2:0] CM_SETTLE = 3'd4;
  localparam [2:0] CM_WAIT_COPY = 3'd5;

  // A memory, instruction or parser command waits at most for one odd cycle and a read
  // pipeline. An ordered command waits for an idle slot, at most 160 slots that are not held,
  // and then for its write-back.
  localparam logic [9:0] ACK_LIMIT = 10'd8;
  localparam logic [9:0] ORD_ACK_LIMIT = 10'd336;

  logic tbl_open;
  logic [9:0] tbl_age;
  logic tbl_ordered;
  logic any_ack;
  logic [2:0] cm_next;
  logic [7:0] drain_age;

  assign any_ack = prs_tbl_ack || (stg_tbl_ack != '0);
  assign tbl_ordered = csr_tbl_tgt == TGT_TERN || csr_tbl_tgt == TGT_REG || csr_tbl_tgt == TGT_METER ||
      csr_tbl_tgt == TGT_COUNT;
  assign cm_next = (csr_cm_state == CM_WAIT_COPY) ? CM_IDLE : csr_cm_state + 3'd1;

  // open command and its age in cycles that are not held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_open <= 1'b0;
      tbl_age  <= '0;
    end else begin
      if (csr_tbl_req) begin
        tbl_open <= !any_ack;
        tbl_age  <= '0;
      end else if (any_ack) begin
        tbl_open <= 1'b0;
      end
      if (tbl_open && !slot_hold && !any_ack) tbl_age <= tbl_age + 10'd1;
    end
  end

  // cycles that are not held since the flip
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_age <= '0;
    end else if (prs_flip_ack) begin
      drain_age <= '0;
    end else if (!slot_hold && drain_age != 8'hFF) begin
      drain_age <= drain_age + 8'd1;
    end
  end

  // table bus request and answer
  a_tbl_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_tbl_req |=> !csr_tbl_req);
  a_tbl_req_idle :
  assert property (@(posedge clk) disable iff (!rst_n) csr_tbl_req |-> !tbl_open);
  a_tbl_req_busy :
  assert property (@(posedge clk) disable iff (!rst_n) csr_tbl_req |-> csr_cmd_busy);
  a_tbl_req_swept :
  assert property (@(posedge clk) disable iff (!rst_n) csr_tbl_req |-> csr_sweep_done);
  a_tbl_req_no_commit :
  assert property (@(posedge clk) disable iff (!rst_n) csr_tbl_req |-> !csr_commit_busy);
  a_tbl_ack_open :
  assert property (@(posedge clk) disable iff (!rst_n) any_ack |-> tbl_open);
  a_tbl_ack_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({prs_tbl_ack, stg_tbl_ack}));
  a_tbl_ack_prs :
  assert property (@(posedge clk) disable iff (!rst_n) prs_tbl_ack |-> csr_tbl_tgt == TGT_PARSER);
  a_tbl_ack_stage :
  assert property (@(posedge clk) disable iff (!rst_n) stg_tbl_ack != '0 |->
                   stg_tbl_ack == (STAGES'(1) << csr_tbl_stage) &&
                   (csr_tbl_tgt == TGT_MEM || csr_tbl_tgt == TGT_INSTR || tbl_ordered));
  a_tbl_ack_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_open |-> tbl_age < (tbl_ordered ? ORD_ACK_LIMIT : ACK_LIMIT));
  a_tbl_busy_open :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_open |-> csr_cmd_busy);

  // command fields held from the request to the acknowledge
  a_tbl_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (csr_tbl_req || tbl_open) && !any_ack |=>
                   $stable(
      csr_tbl_tgt
  ) && $stable(
      csr_tbl_op
  ) && $stable(
      csr_tbl_view
  ) && $stable(
      csr_tbl_stage
  ) && $stable(
      csr_tbl_unit
  ) && $stable(
      csr_tbl_index
  ) && $stable(
      csr_tbl_wdata
  ));

  // configuration bus
  a_cfg_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(csr_cfg_wr && csr_cfg_rd));
  a_cfg_wr_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cfg_wr |-> !csr_cfg_addr[VIEW_BIT-2]);
  a_cfg_wr_no_commit :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cfg_wr |-> !csr_commit_busy);
  a_cfg_copy_alone :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cfg_copy |-> !csr_cfg_wr);

  // commit sequence
  a_cm_order :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> csr_cm_state == $past(
      csr_cm_state
  ) || csr_cm_state == $past(
      cm_next
  ));
  a_cm_legal :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cm_state <= CM_WAIT_COPY);
  a_cm_flip_req :
  assert property (@(posedge clk) disable iff (!rst_n) csr_flip_req == (csr_cm_state == CM_FLIP));
  a_cm_flip_no_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) csr_flip_req |-> !csr_cmd_busy);
  a_cm_flip_ack :
  assert property (@(posedge clk) disable iff (!rst_n) prs_flip_ack |-> csr_flip_req);
  a_cm_copy_step :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cfg_copy |->
                   csr_cm_state == CM_SETTLE && $past(
      csr_cm_state
  ) == CM_DRAIN);
  a_cm_copy_idle :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cfg_copy |-> stg_copy_busy == '0);
  a_cm_copy_busy :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cfg_copy |=> stg_copy_busy != '0);
  a_cm_copy_drain :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cfg_copy |->
                   drain_age >= LAT_PRS + STAGES * LAT_STAGE + LAT_DEP + LAT_OUT);
  a_cm_copy_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cfg_copy |=> !csr_cfg_copy);

  // sweep end is final
  a_sweep_final :
  assert property (@(posedge clk) disable iff (!rst_n) csr_sweep_done |=> csr_sweep_done);

  // the pass select holds still for the program access that reads it
  a_pass_steady :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cfg_wr || csr_cfg_rd |-> $stable(
      csr_cfg_pass
  ));

  // an egress header is also a header in
  a_pkt_egr_in :
  assert property (@(posedge clk) disable iff (!rst_n) prs_pkt_egr |-> prs_pkt_in);

  // pass and weights out of reset
  a_pass_reset :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> !csr_cfg_pass && csr_arb_weights == {ARB_EGR_RESET, ARB_ING_RESET});

endmodule
