module kmap_pass_cov (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] stg_id,
    input logic         slot_phase,
    input logic         slot_hold,
    input logic         stg_vld_i,
    input logic [133:0] stg_md_i,
    input logic         seq_bypass_c1,
    input logic         seq_active_c0,
    input logic         seq_skip_c1
);

  `include "kmap_defs.vh"

  logic odd;
  logic live_c1;
  logic egress;
  logic jumped;

  assign odd = slot_phase && !slot_hold;
  assign live_c1 = odd && stg_vld_i && !stg_md_i[MD_DROP];
  assign egress = stg_md_i[MD_PASS];
  assign jumped = stg_md_i[MD_NTBL_LO+:MD_NTBL_W] > {1'b0, stg_id};

  // every stage state in each pass
  c_bypass_ingress :
  cover property (@(posedge clk) disable iff (!rst_n) live_c1 && !egress && seq_bypass_c1);
  c_bypass_egress :
  cover property (@(posedge clk) disable iff (!rst_n) live_c1 && egress && seq_bypass_c1);
  c_jump_ingress :
  cover property (@(posedge clk) disable iff (!rst_n) live_c1 && !egress && !seq_bypass_c1 && jumped);
  c_jump_egress :
  cover property (@(posedge clk) disable iff (!rst_n) live_c1 && egress && !seq_bypass_c1 && jumped);
  c_active_ingress :
  cover property (@(posedge clk) disable iff (!rst_n) live_c1 && !egress && seq_active_c0 && !seq_skip_c1);
  c_active_egress :
  cover property (@(posedge clk) disable iff (!rst_n) live_c1 && egress && seq_active_c0 && !seq_skip_c1);
  c_skip_ingress :
  cover property (@(posedge clk) disable iff (!rst_n) live_c1 && !egress && seq_active_c0 && seq_skip_c1);
  c_skip_egress :
  cover property (@(posedge clk) disable iff (!rst_n) live_c1 && egress && seq_active_c0 && seq_skip_c1);

endmodule
