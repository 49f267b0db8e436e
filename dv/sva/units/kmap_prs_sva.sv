module kmap_prs_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         slot_phase,
    input logic         slot_hold,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic         s_axis_tlast,
    input logic         s_axis_egr_tvalid,
    input logic         s_axis_egr_tready,
    input logic         s_axis_egr_tlast,
    input logic         csr_sweep_done,
    input logic         csr_flip_req,
    input logic         stg_roles_diff,
    input logic         prs_flip_ack,
    input logic         prs_epoch,
    input logic         prs_pkt_in,
    input logic         prs_pkt_egr,
    input logic         csr_tbl_req,
    input logic [  2:0] csr_tbl_tgt,
    input logic         prs_tbl_ack,
    input logic [767:0] prs_tbl_rdata,
    input logic         prs_vld_o,
    input logic [133:0] prs_md_o,
    input logic [ 27:0] prs_epochs_o,
    input logic [ 27:0] prs_passes_o,
    input logic [ 32:0] prs_bank_en
);

  `include "kmap_defs.vh"
  `include "kmap_regs.vh"

  // the flip slot is the first of the five empty slots, the counter covers the other four
  localparam [2:0] FLIP_BLANK_MORE = 3'd4;

  // bank numbers of kmap_prs
  localparam int BANK_IN_C1 = 1;
  localparam int BANK_IN_C2 = 2;
  localparam int BANK_EXT_C19 = 3;
  localparam int BANK_EXT_C20 = 4;
  localparam int BANK_EXT_OUT = 5;
  localparam int BANK_CSUM_C19 = 6;
  localparam int BANK_CSUM_C20 = 7;
  localparam int BANK_CSUM_C21 = 8;
  localparam int BANK_STEP = 9;

  logic beat;
  logic first;
  logic in_hdr;
  logic egr_beat;
  logic egr_first;
  logic egr_in_hdr;
  logic [2:0] blank_left;

  assign beat = s_axis_tvalid && s_axis_tready;
  assign first = beat && !in_hdr;
  assign egr_beat = s_axis_egr_tvalid && s_axis_egr_tready;
  assign egr_first = egr_beat && !egr_in_hdr;

  // header framing and the empty slots after a role-changing flip
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_hdr     <= 1'b0;
      egr_in_hdr <= 1'b0;
      blank_left <= '0;
    end else begin
      if (beat) in_hdr <= !s_axis_tlast;
      if (egr_beat) egr_in_hdr <= !s_axis_egr_tlast;
      if (prs_flip_ack) begin
        blank_left <= stg_roles_diff ? FLIP_BLANK_MORE : 3'd0;
      end else if (blank_left != '0 && !slot_phase && !slot_hold) begin
        blank_left <= blank_left - 3'd1;
      end
    end
  end

  // input handshake
  a_ready_hold :
  assert property (@(posedge clk) disable iff (!rst_n) slot_hold |-> !s_axis_tready &&
                   !s_axis_egr_tready);
  a_ready_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !csr_sweep_done |-> !s_axis_tready &&
                   !s_axis_egr_tready);
  a_ready_odd :
  assert property (@(posedge clk) disable iff (!rst_n) slot_phase && s_axis_tready |-> in_hdr);
  a_ready_odd_egr :
  assert property (@(posedge clk) disable iff (!rst_n) slot_phase && s_axis_egr_tready |->
                   egr_in_hdr);
  a_first_even :
  assert property (@(posedge clk) disable iff (!rst_n) first || egr_first |-> !slot_phase);
  a_first_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(first && egr_first));
  a_ready_open :
  assert property (@(posedge clk) disable iff (!rst_n) in_hdr && !slot_hold |-> s_axis_tready);
  a_ready_open_egr :
  assert property (@(posedge clk) disable iff (!rst_n) egr_in_hdr && !slot_hold |->
                   s_axis_egr_tready);
  a_blank :
  assert property (@(posedge clk) disable iff (!rst_n) (prs_flip_ack && stg_roles_diff) || blank_left != '0 |->
                   !first && !egr_first);

  // one count per accepted header, of either input
  a_pkt_in :
  assert property (@(posedge clk) disable iff (!rst_n) first || egr_first |=> prs_pkt_in);
  a_pkt_in_only :
  assert property (@(posedge clk) disable iff (!rst_n) !first && !egr_first |=> !prs_pkt_in);
  a_pkt_egr :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> prs_pkt_egr == $past(egr_first));

  // epoch flip
  a_flip_req :
  assert property (@(posedge clk) disable iff (!rst_n) prs_flip_ack |-> csr_flip_req);
  a_flip_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) prs_flip_ack |=> !prs_flip_ack);
  a_flip_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (prs_epoch != $past(
      prs_epoch
  )) == prs_flip_ack);
  a_flip_slot :
  assert property (@(posedge clk) disable iff (!rst_n) prs_flip_ack |-> !slot_phase && !in_hdr &&
                   !egr_in_hdr);

  // stage 0 boundary loads at the end of odd cycles that are not held
  a_vld_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !(slot_phase && !slot_hold) |=> $stable(
      prs_vld_o
  ) && $stable(
      prs_md_o
  ));
  a_drop_reason :
  assert property (@(posedge clk) disable iff (!rst_n) prs_vld_o && prs_md_o[MD_DROP] |->
                   prs_md_o[MD_REASON_LO+:MD_REASON_W] != RSN_NONE);
  a_pass_copies :
  assert property (@(posedge clk) disable iff (!rst_n) prs_vld_o |->
                   prs_passes_o == {28{prs_md_o[MD_PASS]}} && prs_epochs_o == {28{prs_md_o[MD_EPOCH]}});
  a_drop_pend :
  assert property (@(posedge clk) disable iff (!rst_n) prs_vld_o && prs_md_o[MD_DROP] |->
                   prs_md_o[MD_PEND_LO+:MD_PEND_W] == '0);

  // parser entries answer two cycles after the request
  a_tbl_ack :
  assert property (@(posedge clk) disable iff (!rst_n) csr_tbl_req && csr_tbl_tgt == TGT_PARSER |->
                   ##2 prs_tbl_ack);
  a_tbl_ack_req :
  assert property (@(posedge clk) disable iff (!rst_n) prs_tbl_ack |-> $past(
      csr_tbl_req, 2
  ) && $past(
      csr_tbl_tgt, 2
  ) == TGT_PARSER);
  a_tbl_rdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !prs_tbl_ack |-> prs_tbl_rdata == '0);

  // The registers behind a closed pipeline gate keep their value. They are
  // read through the instance names of kmap_prs.
  a_gate_in_c1 :
  assert property (@(posedge clk) disable iff (!rst_n) !prs_bank_en[BANK_IN_C1] |=> $stable(
      {
        u_in.in_vld_c1,
        u_in.in_last_c1,
        u_in.in_src_c1,
        u_in.in_epoch_c1,
        u_in.in_beat_c1,
        u_in.in_tuser_c1,
        u_in.in_pace0_c1
      }
  ));
  a_gate_in_c2 :
  assert property (@(posedge clk) disable iff (!rst_n) !prs_bank_en[BANK_IN_C2] |=> $stable(
      {
        u_in.in_vld_c2,
        u_in.in_epoch_c2,
        u_in.in_win_c2,
        u_in.in_tuser_c2,
        u_in.in_state_c2,
        u_in.in_la_c2,
        u_in.in_drop_c2,
        u_in.in_reason_c2
      }
  ));
  a_gate_ext_c19 :
  assert property (@(posedge clk) disable iff (!rst_n) !prs_bank_en[BANK_EXT_C19] |=> $stable(
      {
        u_ext.ext_vld_c19,
        u_ext.ext_epoch_c19,
        u_ext.ext_tuser_c19,
        u_ext.ext_drop_c19,
        u_ext.ext_reason_c19,
        u_ext.ext_pend_c19,
        u_ext.ext_hvld_c19,
        u_ext.ext_ip_found_c19,
        u_ext.ext_iphdr_c19,
        u_ext.ext_addr_c19,
        u_ext.ext_ok_c19
      }
  ));
  a_gate_ext_c20 :
  assert property (@(posedge clk) disable iff (!rst_n) !prs_bank_en[BANK_EXT_C20] |=> $stable(
      {
        u_ext.ext_vld_c20,
        u_ext.ext_epoch_c20,
        u_ext.ext_tuser_c20,
        u_ext.ext_drop_c20,
        u_ext.ext_reason_c20,
        u_ext.ext_pend_c20,
        u_ext.ext_hvld_c20,
        u_ext.ext_ip_found_c20,
        u_ext.ext_iphdr_c20,
        u_ext.ext_cand_c20,
        u_ext.ext_sel_c20,
        u_ext.ext_ok_c20
      }
  ));
  a_gate_ext_out :
  assert property (@(posedge clk) disable iff (!rst_n) !prs_bank_en[BANK_EXT_OUT] |=> $stable(
      {
        u_ext.prs_vld_o,
        u_ext.prs_phv_o,
        u_ext.prs_hv_o,
        u_ext.prs_md_o,
        u_ext.prs_epochs_o,
        u_ext.prs_passes_o,
        u_ext.prs_reaches_o
      }
  ));
  a_gate_csum_c19 :
  assert property (@(posedge clk) disable iff (!rst_n) !prs_bank_en[BANK_CSUM_C19] |=> $stable(
      {u_csum.csum_from_c19, u_csum.csum_end_c19, u_csum.csum_odd_c19}
  ));
  a_gate_csum_c20 :
  assert property (@(posedge clk) disable iff (!rst_n) !prs_bank_en[BANK_CSUM_C20] |=> $stable(
      {u_csum.csum_part_c20, u_csum.csum_odd_c20}
  ));
  a_gate_csum_c21 :
  assert property (@(posedge clk) disable iff (!rst_n) !prs_bank_en[BANK_CSUM_C21] |=> $stable(
      {u_csum.csum_total_c21, u_csum.csum_odd_c21}
  ));

  // A register that loads, or a valid flag that changes, must find its gate
  // open. The conditions are those of the register processes, so a gate
  // enable that leaves out a load fails here.
  logic even;
  logic odd;

  assign even = !slot_hold && !slot_phase;
  assign odd  = !slot_hold && slot_phase;

  a_load_in_c1 :
  assert property (@(posedge clk) disable iff (!rst_n) u_in.in_take_c0 ||
                   (even && u_in.in_vld_c1) |-> prs_bank_en[BANK_IN_C1]);
  a_load_in_c2 :
  assert property (@(posedge clk) disable iff (!rst_n) odd && (u_in.in_vld_c1 || u_in.in_vld_c2)
                   |-> prs_bank_en[BANK_IN_C2]);
  a_load_ext_c19 :
  assert property (@(posedge clk) disable iff (!rst_n) even &&
                   (u_ext.ext_vld_c18 || u_ext.ext_vld_c19) |-> prs_bank_en[BANK_EXT_C19]);
  a_load_ext_c20 :
  assert property (@(posedge clk) disable iff (!rst_n) odd &&
                   (u_ext.ext_vld_c19 || u_ext.ext_vld_c20) |-> prs_bank_en[BANK_EXT_C20]);
  a_load_ext_out :
  assert property (@(posedge clk) disable iff (!rst_n) odd && (u_ext.ext_vld_c20 || prs_vld_o)
                   |-> prs_bank_en[BANK_EXT_OUT]);
  a_load_csum_c19 :
  assert property (@(posedge clk) disable iff (!rst_n) even && u_csum.csum_vld_c18 |->
                   prs_bank_en[BANK_CSUM_C19]);
  a_load_csum_c20 :
  assert property (@(posedge clk) disable iff (!rst_n) odd && u_csum.csum_vld_c19 |->
                   prs_bank_en[BANK_CSUM_C20]);
  a_load_csum_c21 :
  assert property (@(posedge clk) disable iff (!rst_n) even && u_csum.csum_vld_c20 |->
                   prs_bank_en[BANK_CSUM_C21]);

  // every pipeline gate opens
  c_gate_in_c1 :
  cover property (@(posedge clk) disable iff (!rst_n) prs_bank_en[BANK_IN_C1]);
  c_gate_in_c2 :
  cover property (@(posedge clk) disable iff (!rst_n) prs_bank_en[BANK_IN_C2]);
  c_gate_ext_c19 :
  cover property (@(posedge clk) disable iff (!rst_n) prs_bank_en[BANK_EXT_C19]);
  c_gate_ext_c20 :
  cover property (@(posedge clk) disable iff (!rst_n) prs_bank_en[BANK_EXT_C20]);
  c_gate_ext_out :
  cover property (@(posedge clk) disable iff (!rst_n) prs_bank_en[BANK_EXT_OUT]);
  c_gate_csum_c19 :
  cover property (@(posedge clk) disable iff (!rst_n) prs_bank_en[BANK_CSUM_C19]);
  c_gate_csum_c20 :
  cover property (@(posedge clk) disable iff (!rst_n) prs_bank_en[BANK_CSUM_C20]);
  c_gate_csum_c21 :
  cover property (@(posedge clk) disable iff (!rst_n) prs_bank_en[BANK_CSUM_C21]);

  // parse step gates
  for (genvar k = 0; k < N_PSTEP; k++) begin : g_step_gate
    localparam int BANK = BANK_STEP + 3 * k;

    a_gate_c1 :
    assert property (@(posedge clk) disable iff (!rst_n) !prs_bank_en[BANK] |=> $stable(
        {
          g_step[k].u_step.stp_act_c1,
          g_step[k].u_step.stp_drop_c1,
          g_step[k].u_step.stp_reason_c1,
          g_step[k].u_step.stp_pos_c1
        }
    ));
    a_gate_look :
    assert property (@(posedge clk) disable iff (!rst_n) !prs_bank_en[BANK+1] |=> $stable(
        g_step[k].u_step.stp_look_c1
    ));
    a_gate_c2 :
    assert property (@(posedge clk) disable iff (!rst_n) !prs_bank_en[BANK+2] |=> $stable(
        {
          g_step[k].u_step.stp_vld_o,
          g_step[k].u_step.stp_epoch_o,
          g_step[k].u_step.stp_win_o,
          g_step[k].u_step.stp_tuser_o,
          g_step[k].u_step.stp_state_o,
          g_step[k].u_step.stp_pos_o,
          g_step[k].u_step.stp_adv_o,
          g_step[k].u_step.stp_advance_len_o,
          g_step[k].u_step.stp_la_o,
          g_step[k].u_step.stp_done_o,
          g_step[k].u_step.stp_drop_o,
          g_step[k].u_step.stp_reason_o,
          g_step[k].u_step.stp_header_start_o,
          g_step[k].u_step.stp_hvld_o,
          g_step[k].u_step.stp_ip_found_o,
          g_step[k].u_step.stp_iphdr_o
        }
    ));

    a_load_c1 :
    assert property (@(posedge clk) disable iff (!rst_n) even &&
                     (g_step[k].u_step.stp_vld_i || g_step[k].u_step.stp_act_c1) |->
                     prs_bank_en[BANK]);
    a_load_look :
    assert property (@(posedge clk) disable iff (!rst_n) even && g_step[k].u_step.stp_vld_i &&
                     !g_step[k].u_step.stp_drop_i && !g_step[k].u_step.stp_done_i |->
                     prs_bank_en[BANK+1]);
    a_load_c2 :
    assert property (@(posedge clk) disable iff (!rst_n) odd &&
                     (g_step[k].u_step.stp_vld_i || g_step[k].u_step.stp_vld_o) |->
                     prs_bank_en[BANK+2]);

    c_gate_c1 :
    cover property (@(posedge clk) disable iff (!rst_n) prs_bank_en[BANK]);
    c_gate_look :
    cover property (@(posedge clk) disable iff (!rst_n) prs_bank_en[BANK+1]);
    c_gate_c2 :
    cover property (@(posedge clk) disable iff (!rst_n) prs_bank_en[BANK+2]);
  end

endmodule
