dv/sva/units/kmap_csr_sva.sv
dv/sva/units/kmap_csr_rspq_sva.sv
dv/sva/units/kmap_prs_sva.sv
dv/sva/units/kmap_prs_in_sva.sv
dv/sva/units/kmap_stage_sva.sv
dv/sva/units/kmap_seq_sva.sv
dv/sva/units/kmap_seq_sel_sva.sv
dv/sva/units/kmap_em_sva.sv
dv/sva/units/kmap_em_cmd_sva.sv
dv/sva/units/kmap_em_mu_sva.sv
dv/sva/units/kmap_sram_sva.sv
dv/sva/units/kmap_tcam_sva.sv
dv/sva/units/kmap_act_imem_sva.sv
dv/sva/units/kmap_act_vliw_sva.sv
dv/sva/units/kmap_pwr_sva.sv
dv/sva/units/kmap_dep_sva.sv
dv/sva/units/kmap_dep_obuf_sva.sv
dv/sva/units/kmap_fmap_copy_sva.sv
dv/sva/units/kmap_slot_sva.sv
dv/sva/units/kmap_rmw_sva.sv
dv/sva/units/kmap_sfu_sva.sv
dv/sva/units/kmap_sfu_alu_sva.sv
dv/sva/units/kmap_bank_sva.sv
dv/sva/units/kmap_rmw_gate_sva.sv
dv/sva/units/kmap_units_bind.sv
dv/sva/units/kmap_sram_bind.sv
dv/sva/units/kmap_pwr_bind.sv
dv/sva/units/kmap_sfu_bind.sv
dv/sva/units/kmap_mtr_sva.sv
