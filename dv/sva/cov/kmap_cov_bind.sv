bind kmap_top kmap_top_cov u_top_cov (.*);
// A hierarchical build leaves the binds into the stage, parser and deparser
// out of the top model, which sees those blocks by their ports only.
`ifndef KMAP_HIER_TOP
bind kmap_prs kmap_prs_cov u_prs_cov (.*);
bind kmap_prs kmap_arb_cov u_arb_cov (.*);
`endif
`ifndef KMAP_HIER_TOP
bind kmap_stage kmap_stage_cov u_stage_cov (.*);
`endif
bind kmap_kx kmap_kx_cov u_kx_cov (
    .clk(gclk_match),
    .*
);
// bit 0 of the sequencer program is the stage bypass
bind kmap_seq kmap_seq_cov u_seq_cov (
    .seq_bypass_c1(seq_prog_c0[0]),
    .*
);
bind kmap_seq kmap_pass_cov u_pass_cov (
    .seq_bypass_c1(seq_prog_c0[0]),
    .*
);
bind kmap_seq kmap_sel_cov u_sel_cov (.*);
bind kmap_em kmap_em_cov u_em_cov (
    .em_way_hit_c4(u_way.em_way_hit_c4),
    .*
);
bind kmap_tcam kmap_tcam_cov u_tc_cov (.*);
bind kmap_rmw kmap_rmw_cov #(.CLIENT(CLIENT)) u_rmw_cov (.*);
bind kmap_act_alu kmap_act_alu_cov #(.WIDTH(WIDTH)) u_alu_cov (.*);
bind kmap_act_vliw kmap_act_vliw_cov u_vliw_cov (.*);
bind kmap_mtr_meter kmap_mtr_meter_cov u_meter_cov (.*);
bind kmap_csr kmap_csr_cov u_csr_cov (.*);
bind kmap_dep_obuf kmap_dep_obuf_cov u_obuf_cov (.*);
