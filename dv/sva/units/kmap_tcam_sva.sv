module kmap_tcam_sva #(
    parameter int DEPTH = 64,
    parameter int KEY_W = 80
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     slot_phase,
    input logic                     slot_hold,
    input logic                     seq_tapply_c1,
    input logic                     seq_tepoch_c1,
    input logic [        KEY_W-1:0] kx_tkey_c0,
    input logic [            127:0] kx_xkey_c1,
    input logic                     tc_bank0_q,
    input logic                     tc_bank1_q,
    input logic [        KEY_W-1:0] tc_key0_q,
    input logic [        KEY_W-1:0] tc_key1_q,
    input logic                     tc_chain_q,
    input logic [2*DEPTH*KEY_W-1:0] tc_value_q,
    input logic [2*DEPTH*KEY_W-1:0] tc_mask_q,
    input logic [      2*DEPTH-1:0] tc_valid_q,
    input logic [   2*DEPTH*53-1:0] tc_res_q,
    input logic                     tc_cmd_mine,
    input logic                     tc_cmd_pend,
    input logic                     tc_cmd_go,
    input logic                     tc_wr_go,
    input logic                     tc_ent_en,
    input logic                     tc_tbl_ack,
    input logic [              1:0] tc_mem_en,
    input logic                     tc_hit_c5,
    input logic [              4:0] tc_instr_c5,
    input logic [             47:0] tc_ext_c5,
    input logic [             31:0] kx_hash0_c2,
    input logic [             31:0] kx_hash1_c2,
    input logic [              7:0] tc_bkt_c5,
    input logic                     tc_bkt_load,
    input logic                     tc_key_en,
    input logic                     tc_look_q,
    input logic [      2*DEPTH-1:0] tc_match_q,
    input logic                     tc_match_load,
    input logic                     tc_ans_en,
    input logic [            767:0] tc_tbl_word
);

  localparam int N_ENT = 2 * DEPTH;
  localparam int RES_W = 53;

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [RES_W-1:0] res_t;

  logic step_odd;
  logic step_even;

  assign step_odd  = slot_phase && !slot_hold;
  assign step_even = !slot_phase && !slot_hold;

  // lookup of the table as it stands, lowest matching entry first
  function automatic logic [RES_W:0] lookup(key_t tkey, key_t xkey, logic chain);
    for (int e = 0; e < N_ENT; e++) begin
      if (tc_valid_q[e] && ((tkey ^ tc_value_q[KEY_W*e+:KEY_W]) & tc_mask_q[KEY_W*e+:KEY_W]) == '0 &&
          (e < DEPTH || !chain) && (!chain ||
          ((xkey ^ tc_value_q[KEY_W*(e+DEPTH)+:KEY_W]) & tc_mask_q[KEY_W*(e+DEPTH)+:KEY_W]) == '0)) begin
        return {1'b1, tc_res_q[RES_W*e+:RES_W]};
      end
    end
    return '0;
  endfunction

  // the header's key and mode as the unit received them
  logic applied_q;
  logic chain_q;
  key_t tkey_q;
  key_t xkey_q;
  logic ref_hit_q;
  res_t ref_res_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_q <= 1'b0;
    end else if (step_odd) begin
      applied_q <= seq_tapply_c1;
    end
  end

  always_ff @(posedge clk) begin
    if (step_odd && seq_tapply_c1) begin
      chain_q <= seq_tepoch_c1 ? tc_bank1_q : tc_bank0_q;
      tkey_q  <= kx_tkey_c0;
      xkey_q  <= kx_xkey_c1[KEY_W-1:0];
    end
    if (step_even && applied_q) begin
      {ref_hit_q, ref_res_q} <= lookup(tkey_q, xkey_q, chain_q);
    end
  end

  // the key and the match inputs hold unless a header applies the table
  a_key_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !(step_odd && seq_tapply_c1) |=> $stable(
      tc_key0_q
  ) && $stable(
      tc_key1_q
  ) && $stable(
      tc_chain_q
  ));

  // entries change only at the end of an odd cycle that is not held
  a_wr_odd :
  assert property (@(posedge clk) disable iff (!rst_n) tc_wr_go |-> step_odd);
  a_ent_en :
  assert property (@(posedge clk) disable iff (!rst_n) tc_ent_en == tc_wr_go);
  a_ent_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !tc_wr_go |=> $stable(
      tc_value_q
  ) && $stable(
      tc_mask_q
  ) && $stable(
      tc_valid_q
  ) && $stable(
      tc_res_q
  ));

  // one acknowledge per command
  a_cmd_single :
  assert property (@(posedge clk) disable iff (!rst_n) tc_cmd_mine |-> !tc_cmd_pend);
  a_go_odd :
  assert property (@(posedge clk) disable iff (!rst_n) tc_cmd_go |-> step_odd);
  a_go_once :
  assert property (@(posedge clk) disable iff (!rst_n) tc_cmd_go |=> !tc_cmd_pend);
  a_go_ack :
  assert property (@(posedge clk) disable iff (!rst_n) tc_cmd_go |=> tc_tbl_ack);
  a_ack_go :
  assert property (@(posedge clk) disable iff (!rst_n) tc_tbl_ack |-> $past(tc_cmd_go));
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tc_tbl_ack |=> !tc_tbl_ack);

  // both blocks compare in cycle 2 of a header that applies the table, and only then
  a_men_only :
  assert property (@(posedge clk) disable iff (!rst_n) tc_mem_en != 2'b00 |-> step_even && applied_q);
  a_men_both :
  assert property (@(posedge clk) disable iff (!rst_n) step_even && applied_q |-> tc_mem_en == 2'b11);

  // atomic writes: the result equals a lookup of the whole table as it stood in the compare cycle
  a_atomic :
  assert property (@(posedge clk) disable iff (!rst_n) step_odd && applied_q |=>
                   tc_hit_c5 == ref_hit_q && (!ref_hit_q || {tc_ext_c5, tc_instr_c5} == ref_res_q));
  a_miss :
  assert property (@(posedge clk) disable iff (!rst_n) step_odd && !applied_q |=> !tc_hit_c5);

  // key and result registers hold while the key bank is closed
  a_key_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !tc_key_en |=> $stable(
      tc_look_q
  ) && $stable(
      tc_chain_q
  ) && $stable(
      tc_key0_q
  ) && $stable(
      tc_key1_q
  ) && $stable(
      tc_hit_c5
  ) && $stable(
      tc_instr_c5
  ) && $stable(
      tc_ext_c5
  ) && $stable(
      tc_bkt_c5
  ));

  // The bucket hash loads only with a winning entry that selects on a hash,
  // and then holds the low byte of that hash.
  a_bkt_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !tc_bkt_load |=> $stable(tc_bkt_c5));
  a_bkt_load :
  assert property (@(posedge clk) disable iff (!rst_n) tc_bkt_load |=>
                   tc_hit_c5 && (tc_ext_c5[45:44] == 2'd1 || tc_ext_c5[45:44] == 2'd2));
  a_bkt_hash0 :
  assert property (@(posedge clk) disable iff (!rst_n) step_odd && tc_look_q |=>
                   !(tc_hit_c5 && tc_ext_c5[45:44] == 2'd1) ||
                   tc_bkt_c5 == $past(kx_hash0_c2[7:0]));
  a_bkt_hash1 :
  assert property (@(posedge clk) disable iff (!rst_n) step_odd && tc_look_q |=>
                   !(tc_hit_c5 && tc_ext_c5[45:44] == 2'd2) ||
                   tc_bkt_c5 == $past(kx_hash1_c2[7:0]));

  // every key bank register loads in an odd cycle
  a_key_odd :
  assert property (@(posedge clk) disable iff (!rst_n) tc_key_en |-> step_odd);

  // the match vector loads once per lookup, the answer word for a command and its acknowledge
  a_match_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !tc_match_load |=> $stable(tc_match_q));
  a_ans_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !tc_ans_en |=> $stable(tc_tbl_word));
  a_ans_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !tc_tbl_ack |-> tc_tbl_word == '0);
  a_ans_en :
  assert property (@(posedge clk) disable iff (!rst_n) tc_ans_en |-> tc_cmd_go || tc_tbl_ack);

  // the blocks compare only for a header that applies the table
  a_mem_look :
  assert property (@(posedge clk) disable iff (!rst_n) tc_mem_en != '0 |-> tc_look_q);
  a_look_apply :
  assert property (@(posedge clk) disable iff (!rst_n) step_odd && !seq_tapply_c1 |=> !tc_look_q);

endmodule
