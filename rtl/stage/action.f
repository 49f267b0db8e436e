rtl/stage/kmap_seq.v
rtl/stage/kmap_seq_prog.v
rtl/stage/kmap_seq_gw.v
rtl/stage/kmap_seq_res.v
rtl/stage/kmap_seq_req.v
rtl/stage/kmap_seq_sel.v
rtl/stage/kmap_act.v
rtl/stage/kmap_act_imem.v
rtl/stage/kmap_act_vliw.v
rtl/stage/kmap_act_opsel.v
rtl/stage/kmap_act_alu.v
