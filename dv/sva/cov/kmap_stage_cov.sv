module kmap_stage_cov (
    input logic         clk,
    input logic         rst_n,
    input logic         slot_phase,
    input logic         slot_hold,
    input logic         stg_vld_i,
    input logic [133:0] stg_md_i,
    input logic         seq_vld_c8,
    input logic [  1:0] em_err_dbe,
    input logic [  3:0] em_err_sbe,
    input logic         stg_act_dbe_q,
    input logic         stg_act_sbe_q,
    input logic [  3:0] rmw_err_dbe,
    input logic [  3:0] rmw_err_sbe,
    input logic [  2:0] stg_err_dbe,
    input logic         stg_tbl_ack,
    input logic         stg_tbl_dbe,
    input logic         stg_tbl_sbe,
    input logic         act_cancel_c9,
    input logic [  1:0] sfu_res_vld_c11,
    input logic         mtr_col_vld_c11,
    input logic [  1:0] mtr_col_c11,
    input logic         sfu_pkt_dbe_c11,
    input logic         mtr_pkt_dbe_c11,
    input logic [  7:0] pwr_bank_en
);

  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"

  // a double-bit error in every memory kind
  c_dbe_way :
  cover property (@(posedge clk) disable iff (!rst_n) em_err_dbe[0]);
  c_dbe_action_data :
  cover property (@(posedge clk) disable iff (!rst_n) em_err_dbe[1]);
  c_dbe_instruction :
  cover property (@(posedge clk) disable iff (!rst_n) stg_act_dbe_q);
  c_dbe_register :
  cover property (@(posedge clk) disable iff (!rst_n) rmw_err_dbe[RMW_SFU0] || rmw_err_dbe[RMW_SFU1]);
  c_dbe_meter :
  cover property (@(posedge clk) disable iff (!rst_n) rmw_err_dbe[RMW_MTR]);
  c_dbe_counter :
  cover property (@(posedge clk) disable iff (!rst_n) rmw_err_dbe[RMW_CNT]);
  c_dbe_cmd_read :
  cover property (@(posedge clk) disable iff (!rst_n) stg_tbl_ack && stg_tbl_dbe);

  // corrected errors
  c_sbe_way_or_data :
  cover property (@(posedge clk) disable iff (!rst_n) em_err_sbe != '0);
  c_sbe_stateful :
  cover property (@(posedge clk) disable iff (!rst_n) rmw_err_sbe != '0);

  // stateful, meter and side-effect results
  c_sfu_both :
  cover property (@(posedge clk) disable iff (!rst_n) sfu_res_vld_c11 == 2'b11);
  c_meter_yellow :
  cover property (@(posedge clk) disable iff (!rst_n) mtr_col_vld_c11 && mtr_col_c11 == COLOR_YELLOW);
  c_meter_red :
  cover property (@(posedge clk) disable iff (!rst_n) mtr_col_vld_c11 && mtr_col_c11 == COLOR_RED);
  c_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) slot_phase && act_cancel_c9);
  c_pkt_dbe_stateful :
  cover property (@(posedge clk) disable iff (!rst_n) sfu_pkt_dbe_c11);
  c_pkt_dbe_meter :
  cover property (@(posedge clk) disable iff (!rst_n) mtr_pkt_dbe_c11);

  // gating and hold
  c_gated_pass :
  cover property (@(posedge clk) disable iff (!rst_n) stg_vld_i && !stg_md_i[MD_DROP] && !pwr_bank_en[BANK_MATCH] &&
                  !pwr_bank_en[BANK_ACT] && !pwr_bank_en[BANK_TKEY]);
  c_held_slot :
  cover property (@(posedge clk) disable iff (!rst_n) slot_hold && seq_vld_c8);

endmodule
