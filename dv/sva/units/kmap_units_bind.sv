bind kmap_csr kmap_csr_sva #(
    .STAGES(STAGES)
) u_csr_sva (
    .*
);
bind kmap_csr_rspq kmap_csr_rspq_sva #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_rspq_sva (
    .*
);
bind kmap_prs kmap_prs_sva u_prs_sva (.*);
bind kmap_stage kmap_stage_sva u_stage_sva (.*);
bind kmap_seq kmap_seq_sva u_seq_sva (.*);
bind kmap_em kmap_em_sva u_em_sva (.*);
bind kmap_act_imem kmap_act_imem_sva u_imem_sva (.*);
bind kmap_act_vliw kmap_act_vliw_sva u_vliw_sva (.*);
bind kmap_dep kmap_dep_sva u_dep_sva (.*);
bind kmap_dep_obuf kmap_dep_obuf_sva u_obuf_sva (.*);
bind kmap_slot kmap_slot_sva u_slot_sva (.*);
