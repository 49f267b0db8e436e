bind kmap_csr kmap_csr_sva #(.STAGES(STAGES)) u_csr_sva (.*);
bind kmap_csr_rspq kmap_csr_rspq_sva #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_rspq_sva (.*);
// A hierarchical build leaves the binds into the stage, parser and deparser
// out of the top model, which sees those blocks by their ports only.
`ifndef KMAP_HIER_TOP
bind kmap_prs kmap_prs_sva u_prs_sva (.*);
bind kmap_prs_in kmap_prs_in_sva u_in_sva (.*);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_stage kmap_stage_sva u_stage_sva (.*);
`endif
// the word checks also read the copy selects of the resolution cycles
bind kmap_seq kmap_seq_sva #(
    .WORD_W(SQC_W)
) u_seq_sva (
    .seq_idx_sel_c4(u_res.seq_idx_sel_c4),
    .seq_def_ctl_c5(u_res.seq_def_ctl_c5),
    .seq_tfirst_c5 (u_res.seq_tfirst_c5),
    .seq_phv_c2    (u_res.seq_phv_c2),
    .*
);
// The hash carriage check reads the action controls of both epochs through
// the stage, whose scope Verilator refuses across the blocks of a
// hierarchical build, so it runs in the flat builds only.
`ifndef KMAP_HIER
bind kmap_seq kmap_seq_sel_sva #(
    .WORD_W(SQC_W)
) u_sel_sva (
    .act_bank0_q(kmap_stage.u_act.act_bank0_q),
    .act_bank1_q(kmap_stage.u_act.act_bank1_q),
    .*
);
`endif
// the match bank check also covers the key and client select registers
bind kmap_em kmap_em_sva u_em_sva (
    .em_key_c4(u_way.em_key_c4),
    .em_rmw_sel_q(u_client.em_rmw_sel_q),
    .em_sweep_on(u_cmd.em_sweep_on),
    .em_sweep_addr(u_cmd.em_sweep_addr),
    .em_pin_addr({
      g_unit[7].u_mu.mu_addr,
      g_unit[6].u_mu.mu_addr,
      g_unit[5].u_mu.mu_addr,
      g_unit[4].u_mu.mu_addr,
      g_unit[3].u_mu.mu_addr,
      g_unit[2].u_mu.mu_addr,
      g_unit[1].u_mu.mu_addr,
      g_unit[0].u_mu.mu_addr
    }),
    .em_pin_wdata({
      g_unit[7].u_mu.mu_wdata,
      g_unit[6].u_mu.mu_wdata,
      g_unit[5].u_mu.mu_wdata,
      g_unit[4].u_mu.mu_wdata,
      g_unit[3].u_mu.mu_wdata,
      g_unit[2].u_mu.mu_wdata,
      g_unit[1].u_mu.mu_wdata,
      g_unit[0].u_mu.mu_wdata
    }),
    .*
);
bind kmap_em_cmd kmap_em_cmd_sva u_cmd_sva (
    .seq_xapply_c2(kmap_em.seq_xapply_c2),
    .seq_ad_rd_c6 (kmap_em.seq_ad_rd_c6),
    .*
);
// each memory unit's copies against the registers of kmap_em_cmd that they copy
bind kmap_em_mu kmap_em_mu_sva u_mu_sva (
    .slot_phase (kmap_em.slot_phase),
    .em_cmd_pend(kmap_em.u_cmd.em_cmd_pend),
    .*
);
bind kmap_act_imem kmap_act_imem_sva u_imem_sva (.*);
bind kmap_act_vliw kmap_act_vliw_sva u_vliw_sva (.*);
// the alu clock is bank 3, so the operand check samples the free clock of the engine
bind kmap_act_alu kmap_bank_sva #(
    .BANK("alu operands"),
    .W($bits({alu_opc_c10, alu_opa_c10, alu_opb_c10}))
) u_operand_sva (
    .clk(kmap_act_vliw.clk),
    .rst_n(rst_n),
    .bank_en(kmap_act_vliw.vliw_operand_en),
    .bank_q({alu_opc_c10, alu_opa_c10, alu_opb_c10})
);
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_dep_sva u_dep_sva (.*);
`endif
bind kmap_dep_obuf kmap_dep_obuf_sva u_obuf_sva (.*);
bind kmap_slot kmap_slot_sva u_slot_sva (.*);
bind kmap_tcam kmap_tcam_sva #(
    .DEPTH(DEPTH),
    .KEY_W(KEY_W)
) u_tc_sva (.*);

// gated banks, each checked on registers that its enable must cover
`ifndef KMAP_HIER_TOP
bind kmap_stage kmap_rmw_gate_sva u_rmw_gate_sva (.*);
`endif
bind kmap_rmw kmap_bank_sva #(
    .BANK("read-modify-write pipeline"),
    .W($bits(
        {
          rmw_cmd_pend,
          rmw_wait_q,
          rmw_bubble_req,
          rmw_vld_c7,
          rmw_idx_c7,
          rmw_vld_c9,
          rmw_data_c9,
          rmw_write_back_vld,
          rmw_write_back_wr,
          rmw_write_back_addr,
          rmw_write_back_data,
          rmw_old_data,
          rmw_tbl_ack,
          rmw_answer_word,
          rmw_err_dbe
        }
    ))
) u_bank_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(rmw_bank_en),
    .bank_q({
      rmw_cmd_pend,
      rmw_wait_q,
      rmw_bubble_req,
      rmw_vld_c7,
      rmw_idx_c7,
      rmw_vld_c9,
      rmw_data_c9,
      rmw_write_back_vld,
      rmw_write_back_wr,
      rmw_write_back_addr,
      rmw_write_back_data,
      rmw_old_data,
      rmw_tbl_ack,
      rmw_answer_word,
      rmw_err_dbe
    })
);
bind kmap_sfu kmap_bank_sva #(
    .BANK("stateful update"),
    .W($bits({sfu_pkt_dbe_c11, sfu_res_vld_c11, sfu_res_cont_c11, sfu_res_val_c11}))
) u_bank_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(sfu_bank_en),
    .bank_q({sfu_pkt_dbe_c11, sfu_res_vld_c11, sfu_res_cont_c11, sfu_res_val_c11})
);
bind kmap_sfu kmap_bank_sva #(
    .BANK("stateful program"),
    .W($bits({sfu_bank0_q, sfu_bank1_q, sfu_cfg_hit, sfu_cfg_rdata}))
) u_cfg_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(sfu_cfg_en),
    .bank_q({sfu_bank0_q, sfu_bank1_q, sfu_cfg_hit, sfu_cfg_rdata})
);
bind kmap_mtr kmap_bank_sva #(
    .BANK("meter update"),
    .W($bits(
        {
          mtr_req_c7,
          mtr_epoch_c9,
          mtr_op_c10,
          mtr_cancel_c10,
          mtr_dst_c10,
          mtr_col_vld_c11,
          mtr_col_cont_c11,
          mtr_col_c11,
          mtr_pkt_dbe_c11
        }
    ))
) u_bank_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(mtr_bank_en),
    .bank_q({
      mtr_req_c7,
      mtr_epoch_c9,
      mtr_op_c10,
      mtr_cancel_c10,
      mtr_dst_c10,
      mtr_col_vld_c11,
      mtr_col_cont_c11,
      mtr_col_c11,
      mtr_pkt_dbe_c11
    })
);
bind kmap_mtr kmap_bank_sva #(
    .BANK("meter program"),
    .W($bits({mtr_bank0_q, mtr_bank1_q, mtr_cfg_hit, mtr_cfg_rdata}))
) u_cfg_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(mtr_cfg_en),
    .bank_q({mtr_bank0_q, mtr_bank1_q, mtr_cfg_hit, mtr_cfg_rdata})
);
bind kmap_seq kmap_bank_sva #(
    .BANK("sequencer program"),
    .W($bits({seq_bank0_q, seq_bank1_q, seq_cfg_hit, seq_cfg_rdata}))
) u_cfg_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(seq_cfg_en),
    .bank_q({seq_bank0_q, seq_bank1_q, seq_cfg_hit, seq_cfg_rdata})
);
bind kmap_em_prog kmap_bank_sva #(
    .BANK("exact match program"),
    .W($bits({em_bank0_q, em_bank1_q, em_cfg_hit, em_cfg_rdata}))
) u_cfg_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(em_cfg_en),
    .bank_q({em_bank0_q, em_bank1_q, em_cfg_hit, em_cfg_rdata})
);
bind kmap_kx kmap_bank_sva #(
    .BANK("key crossbar"),
    .W($bits({kx_vld_c1, kx_epoch_c1, kx_xkey_c1, kx_xkey_c2, kx_hash0_c2, kx_hash1_c2}))
) u_match_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(kx_match_en),
    .bank_q({kx_vld_c1, kx_epoch_c1, kx_xkey_c1, kx_xkey_c2, kx_hash0_c2, kx_hash1_c2})
);
bind kmap_tcam kmap_bank_sva #(
    .BANK("ternary program"),
    .W($bits({tc_bank0_q, tc_bank1_q, tc_cfg_hit, tc_cfg_rdata}))
) u_cfg_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(tc_cfg_en),
    .bank_q({tc_bank0_q, tc_bank1_q, tc_cfg_hit, tc_cfg_rdata})
);
bind kmap_tcam kmap_bank_sva #(
    .BANK("ternary entries"),
    .W($bits({tc_value_q, tc_mask_q, tc_valid_q, tc_res_q}))
) u_ent_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(tc_ent_en),
    .bank_q({tc_value_q, tc_mask_q, tc_valid_q, tc_res_q})
);
`ifndef KMAP_HIER_TOP
bind kmap_prs kmap_bank_sva #(
    .BANK("parser program"),
    .W($bits(
        {
          prs_fmap_b0,
          prs_fmap_b1,
          prs_hlen_b0,
          prs_hlen_b1,
          prs_cfg_hit,
          prs_cfg_rdata,
          tbl_busy_q,
          prs_tbl_ack,
          prs_tbl_rdata
        }
    ))
) u_cfg_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(prs_bank_en[PRS_BANK_CFG]),
    .bank_q({
      prs_fmap_b0,
      prs_fmap_b1,
      prs_hlen_b0,
      prs_hlen_b1,
      prs_cfg_hit,
      prs_cfg_rdata,
      tbl_busy_q,
      prs_tbl_ack,
      prs_tbl_rdata
    })
);
`endif
// one check per deparser gate and module, bound into kmap_dep so that the
// eight-stage build can keep the deparser as a hierarchical block
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser valid chain"),
    .W($bits({dep_vld_q}))
) u_vld_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_VLD]),
    .bank_q({dep_vld_q})
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c2"),
    .W($bits({dep_phv_c2}))
) u_c2_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C2]),
    .bank_q({dep_phv_c2})
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c4"),
    .W($bits({dep_phv_c4}))
) u_c4_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C4]),
    .bank_q({dep_phv_c4})
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c6"),
    .W($bits({dep_phv_c6}))
) u_c6_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C6]),
    .bank_q({dep_phv_c6})
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c1"),
    .W($bits(
        {
          u_plan.plan_sum1_c1,
          u_plan.plan_nonzero_c1,
          u_plan.plan_epoch_c1,
          u_plan.plan_ip_ok_c1,
          u_plan.plan_ip_hdr_c1,
          u_plan.plan_ip_len_c1,
          u_plan.plan_ip_sum_c1
        }
    ))
) u_plan_c1_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C1]),
    .bank_q({
      u_plan.plan_sum1_c1,
      u_plan.plan_nonzero_c1,
      u_plan.plan_epoch_c1,
      u_plan.plan_ip_ok_c1,
      u_plan.plan_ip_hdr_c1,
      u_plan.plan_ip_len_c1,
      u_plan.plan_ip_sum_c1
    })
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c2"),
    .W($bits({u_plan.plan_sum3_c2, u_plan.plan_nonzero_c2, u_plan.plan_epoch_c2}))
) u_plan_c2_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C2]),
    .bank_q({u_plan.plan_sum3_c2, u_plan.plan_nonzero_c2, u_plan.plan_epoch_c2})
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c3"),
    .W($bits(
        {
          u_plan.plan_sum5_c3,
          u_plan.plan_nonzero_c3,
          u_plan.plan_epoch_c3,
          u_plan.plan_ip_ok_c3,
          u_plan.plan_ip_hdr_c3,
          u_plan.plan_ip_len_c3,
          u_plan.plan_ip_sum_c3
        }
    ))
) u_plan_c3_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C3]),
    .bank_q({
      u_plan.plan_sum5_c3,
      u_plan.plan_nonzero_c3,
      u_plan.plan_epoch_c3,
      u_plan.plan_ip_ok_c3,
      u_plan.plan_ip_hdr_c3,
      u_plan.plan_ip_len_c3,
      u_plan.plan_ip_sum_c3
    })
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c4"),
    .W($bits(
        {
          u_plan.plan_mark_c4,
          u_plan.plan_mark_hdr_c4,
          u_plan.dep_total_c4,
          u_plan.plan_epoch_c4,
          u_plan.csum_en_c4,
          u_plan.plan_ip_first_c4,
          u_plan.plan_ip_len_c4,
          u_plan.plan_ip_sum_c4
        }
    ))
) u_plan_c4_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C4]),
    .bank_q({
      u_plan.plan_mark_c4,
      u_plan.plan_mark_hdr_c4,
      u_plan.dep_total_c4,
      u_plan.plan_epoch_c4,
      u_plan.csum_en_c4,
      u_plan.plan_ip_first_c4,
      u_plan.plan_ip_len_c4,
      u_plan.plan_ip_sum_c4
    })
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c5"),
    .W($bits(
        {
          u_plan.dep_epoch_c5,
          u_plan.dep_byte_hdr_c5,
          u_plan.dep_byte_off_c5,
          u_plan.dep_byte_vld_c5,
          u_plan.dep_live_c5,
          u_plan.dep_csum_en_c5,
          u_plan.dep_ip_first_c5,
          u_plan.dep_ip_len_c5,
          u_plan.dep_ip_sum_c5
        }
    ))
) u_plan_c5_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C5]),
    .bank_q({
      u_plan.dep_epoch_c5,
      u_plan.dep_byte_hdr_c5,
      u_plan.dep_byte_off_c5,
      u_plan.dep_byte_vld_c5,
      u_plan.dep_live_c5,
      u_plan.dep_csum_en_c5,
      u_plan.dep_ip_first_c5,
      u_plan.dep_ip_len_c5,
      u_plan.dep_ip_sum_c5
    })
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c1"),
    .W($bits({u_dsc.dsc_raw_c1}))
) u_dsc_c1_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C1]),
    .bank_q({u_dsc.dsc_raw_c1})
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c3"),
    .W($bits({u_dsc.dsc_raw_c3}))
) u_dsc_c3_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C3]),
    .bank_q({u_dsc.dsc_raw_c3})
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c5"),
    .W($bits({u_dsc.dsc_c5, u_dsc.dsc_last_c5}))
) u_dsc_c5_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C5]),
    .bank_q({u_dsc.dsc_c5, u_dsc.dsc_last_c5})
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c7"),
    .W($bits({u_dsc.dsc_c7, u_dsc.dsc_last_c7}))
) u_dsc_c7_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C7]),
    .bank_q({u_dsc.dsc_c7, u_dsc.dsc_last_c7})
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c9"),
    .W($bits({u_dsc.dsc_c9, u_dsc.dsc_last_c9}))
) u_dsc_c9_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C9]),
    .bank_q({u_dsc.dsc_c9, u_dsc.dsc_last_c9})
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c11"),
    .W($bits({u_dsc.dep_dsc_c11, u_dsc.dep_last_c11}))
) u_dsc_c11_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C11]),
    .bank_q({u_dsc.dep_dsc_c11, u_dsc.dep_last_c11})
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser crossbar index"),
    .W($bits({u_xbar.xbar_idx_q, u_xbar.xbar_idx_vld_q}))
) u_xbar_idx_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_IDX]),
    .bank_q({u_xbar.xbar_idx_q, u_xbar.xbar_idx_vld_q})
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c7"),
    .W($bits({u_xbar.dep_xbar_lo_c7}))
) u_xbar_c7_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C7]),
    .bank_q({u_xbar.dep_xbar_lo_c7})
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c8"),
    .W($bits({u_xbar.dep_xbar_hi_c8}))
) u_xbar_c8_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C8]),
    .bank_q({u_xbar.dep_xbar_hi_c8})
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c7"),
    .W($bits(
        {u_csum.csum_mask_c7, u_csum.csum_ip_first_c7, u_csum.csum_en_c7, u_csum.csum_ip_sum_c7}
    ))
) u_csum_c7_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C7]),
    .bank_q({
      u_csum.csum_mask_c7, u_csum.csum_ip_first_c7, u_csum.csum_en_c7, u_csum.csum_ip_sum_c7
    })
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c8"),
    .W($bits({u_csum.csum_rows_lo_c8}))
) u_csum_c8_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C8]),
    .bank_q({u_csum.csum_rows_lo_c8})
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c9"),
    .W($bits(
        {
          u_csum.csum_rows_hi_c9,
          u_csum.csum_data_c9,
          u_csum.csum_old_c9,
          u_csum.csum_ip_first_c9,
          u_csum.csum_en_c9,
          u_csum.csum_ip_sum_c9
        }
    ))
) u_csum_c9_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C9]),
    .bank_q({
      u_csum.csum_rows_hi_c9,
      u_csum.csum_data_c9,
      u_csum.csum_old_c9,
      u_csum.csum_ip_first_c9,
      u_csum.csum_en_c9,
      u_csum.csum_ip_sum_c9
    })
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c10"),
    .W($bits({u_csum.csum_new_c10}))
) u_csum_c10_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C10]),
    .bank_q({u_csum.csum_new_c10})
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser c11"),
    .W($bits({u_csum.dep_data_c11}))
) u_csum_c11_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_C11]),
    .bank_q({u_csum.dep_data_c11})
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser buffer entry 0"),
    .W($bits({u_obuf.buf_data0_q, u_obuf.buf_dsc0_q, u_obuf.buf_last0_q}))
) u_obuf_buf0_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_BUF0]),
    .bank_q({u_obuf.buf_data0_q, u_obuf.buf_dsc0_q, u_obuf.buf_last0_q})
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser buffer entry 1"),
    .W($bits({u_obuf.buf_data1_q, u_obuf.buf_dsc1_q, u_obuf.buf_last1_q}))
) u_obuf_buf1_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_BUF1]),
    .bank_q({u_obuf.buf_data1_q, u_obuf.buf_dsc1_q, u_obuf.buf_last1_q})
);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_dep kmap_bank_sva #(
    .BANK("deparser program"),
    .W($bits(
        {
          dep_csum_b0,
          dep_csum_b1,
          dep_order_b0,
          dep_order_b1,
          dep_dsc_b0,
          dep_dsc_b1,
          dep_hlen_b0,
          dep_hlen_b1,
          dep_fmap_b0,
          dep_fmap_b1,
          dep_cfg_hit,
          dep_cfg_rdata
        }
    ))
) u_cfg_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_en(dep_bank_en[DEP_BANK_CFG]),
    .bank_q({
      dep_csum_b0,
      dep_csum_b1,
      dep_order_b0,
      dep_order_b1,
      dep_dsc_b0,
      dep_dsc_b1,
      dep_hlen_b0,
      dep_hlen_b1,
      dep_fmap_b0,
      dep_fmap_b1,
      dep_cfg_hit,
      dep_cfg_rdata
    })
);
`endif

// the deparser's field map copy against the parser's own, from the top. The
// hierarchical build cannot see inside the parser and deparser blocks, so the
// check runs in the flat builds only.
`ifndef KMAP_HIER
bind kmap_top kmap_fmap_copy_sva u_fmap_copy_sva (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .prs_hlen_b0(u_prs.prs_hlen_b0),
    .prs_hlen_b1(u_prs.prs_hlen_b1),
    .prs_fmap_b0(u_prs.prs_fmap_b0),
    .prs_fmap_b1(u_prs.prs_fmap_b1),
    .dep_hlen_b0(u_dep.dep_hlen_b0),
    .dep_hlen_b1(u_dep.dep_hlen_b1),
    .dep_fmap_b0(u_dep.dep_fmap_b0),
    .dep_fmap_b1(u_dep.dep_fmap_b1)
);
`endif
