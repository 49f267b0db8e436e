module kmap_seq_cov (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] stg_id,
    input logic         slot_phase,
    input logic         slot_hold,
    input logic         stg_vld_i,
    input logic [133:0] stg_md_i,
    input logic         seq_bypass_c1,
    input logic         seq_active_c0,
    input logic         seq_skip_c1,
    input logic [  1:0] seq_mode_c1,
    input logic         seq_gate_c1,
    input logic         seq_run_c4,
    input logic         seq_xapply_c4,
    input logic         seq_tapply_c4,
    input logic         em_xdbe_c5,
    input logic         seq_xwin_c5,
    input logic         seq_twin_c5,
    input logic         seq_tern_c5,
    input logic         seq_hit_c5
);

  `include "kmap_defs.vh"
  `include "kmap_isa.vh"

  logic odd;
  logic live_c1;

  assign odd = slot_phase && !slot_hold;
  assign live_c1 = odd && stg_vld_i && !stg_md_i[MD_DROP];

  // gateway and next table
  c_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) live_c1 && seq_bypass_c1);
  c_ntbl_jump :
  cover property (@(posedge clk) disable iff (!rst_n) live_c1 && !seq_bypass_c1 &&
                  stg_md_i[MD_NTBL_LO+:MD_NTBL_W] > {1'b0, stg_id});
  c_gate_skip :
  cover property (@(posedge clk) disable iff (!rst_n) odd && seq_active_c0 && seq_skip_c1);

  // table priority
  c_tern_beats_exact :
  cover property (@(posedge clk) disable iff (!rst_n) odd && seq_xwin_c5 && seq_twin_c5 && seq_tern_c5);
  c_exact_beats_tern :
  cover property (@(posedge clk) disable iff (!rst_n) odd && seq_xwin_c5 && seq_twin_c5 && !seq_tern_c5);
  c_dbe_tern_decides :
  cover property (@(posedge clk) disable iff (!rst_n) odd && seq_xapply_c4 && em_xdbe_c5 && seq_twin_c5);

endmodule
