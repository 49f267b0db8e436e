module kmap_sfu_alu_sva (
    input logic          clk,
    input logic          rst_n,
    input logic          slot_phase,
    input logic          slot_hold,
    input logic          alu_issue_c7,
    input logic          alu_issue_c9,
    input logic [  95:0] alu_bpick_c8,
    input logic          alu_bconst_c8,
    input logic          alu_btime_c8,
    input logic [   3:0] alu_ad_pick_c8,
    input logic [  31:0] alu_b_partial_c8,
    input logic [  31:0] alu_b_partial_c9,
    input logic [   3:0] alu_ad_pick_c9,
    input logic [  31:0] alu_b_ad_c9,
    input logic [  31:0] alu_b_c9,
    input logic [  30:0] alu_pctl_c9,
    input logic [  31:0] alu_k_c9,
    input logic [1791:0] seq_phv_c8,
    input logic [ 133:0] seq_md_c8,
    input logic          seq_hit_c8,
    input logic [ 127:0] seq_def_ad_c8,
    input logic [ 127:0] em_ad_c9
);

  `include "kmap_defs.vh"
  `include "kmap_isa.vh"

  // operand B from the interface specification, as seen in cycle 9
  function automatic logic [31:0] operand_b(logic [30:0] pctl, logic [31:0] k, logic [1791:0] phv,
                                            logic [133:0] md, logic hit, logic [127:0] default_ad,
                                            logic [127:0] hit_ad);
    int number;
    logic [127:0] ad;
    number = int'(pctl[SFUP_BSEL_LO+:7]);
    ad = hit ? hit_ad : default_ad;
    case (pctl[SFUP_BKIND_LO+:2])
      SBK_CONT: begin
        if (number < 32) return {24'd0, phv[PHV_B_LO+8*number+:8]};
        if (number < 64) return {16'd0, phv[PHV_H_LO+16*(number-32)+:16]};
        if (number < 96) return phv[PHV_W_LO+32*(number-64)+:32];
        return 32'd0;
      end
      SBK_AD: return ad[32*pctl[SFUP_ADW_LO+:2]+:32];
      SBK_CONST: return k;
      default: return md[MD_TS_LO+:32];
    endcase
  endfunction

  // operand isolation: the early operand registers load only for an issued operation
  a_operands_held :
  assert property (@(posedge clk) disable iff (!rst_n) !alu_issue_c7 |=> $stable(
      {alu_bpick_c8, alu_bconst_c8, alu_btime_c8, alu_ad_pick_c8, alu_b_partial_c9, alu_ad_pick_c9}
  ));
  a_pick_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !alu_issue_c7 |-> alu_b_partial_c8 == 0);
  a_ad_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !alu_issue_c9 |-> alu_b_ad_c9 == 0);

  // one operand B source at most
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) alu_issue_c7 && !slot_phase |-> $onehot0(
      {alu_bpick_c8, alu_bconst_c8, alu_btime_c8, alu_ad_pick_c8}
  ));

  // a miss takes the default action data, a hit the word read
  a_ad_hit_only :
  assert property (@(posedge clk) disable iff (!rst_n) alu_issue_c9 && slot_phase && !seq_hit_c8 |->
                   alu_ad_pick_c9 == 0);
  a_operand_b :
  assert property (@(posedge clk) disable iff (!rst_n) alu_issue_c9 && slot_phase |-> alu_b_c9 ==
                   operand_b(
      alu_pctl_c9, alu_k_c9, seq_phv_c8, seq_md_c8, seq_hit_c8, seq_def_ad_c8, em_ad_c9
  ));

endmodule
