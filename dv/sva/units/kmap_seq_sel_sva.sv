module kmap_seq_sel_sva #(
    parameter int WORD_W = 857
) (
    input logic                clk,
    input logic                rst_n,
    input logic                slot_phase,
    input logic                slot_hold,
    input logic [2*WORD_W-1:0] seq_bank0_q,
    input logic [2*WORD_W-1:0] seq_bank1_q,
    input logic [       703:0] act_bank0_q,
    input logic [       703:0] act_bank1_q,
    input logic                seq_run_c2,
    input logic [       133:0] seq_md_c2,
    input logic [        31:0] kx_hash0_c2,
    input logic [        31:0] kx_hash1_c2,
    input logic                seq_run_c4,
    input logic [       133:0] seq_md_c4,
    input logic [      1791:0] seq_phv_c4,
    input logic [        47:0] em_xext_c5,
    input logic [        47:0] tc_ext_c5,
    input logic                seq_hit_c5,
    input logic                seq_tern_c5,
    input logic [        47:0] seq_ext_c5,
    input logic [        10:0] seq_ad_ptr_c5,
    input logic [        10:0] seq_ad_ptr_c6,
    input logic [        31:0] act_ctl_c5,
    input logic                seq_vld_c8,
    input logic                seq_run_c8,
    input logic [         1:0] seq_hop_c8,
    input logic [        31:0] seq_hash0_c4,
    input logic [        31:0] seq_hash1_c4,
    input logic [        31:0] seq_hash0_c6,
    input logic [        31:0] seq_hash1_c6,
    input logic [        31:0] seq_hash0_c8,
    input logic [        31:0] seq_hash1_c8
);

  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  `include "kmap_seq_word.vh"

  initial assert (WORD_W == SQC_W);

  logic end_slot;
  assign end_slot = slot_phase && !slot_hold;

  function automatic logic [WORD_W-1:0] copy_of(logic [133:0] md);
    logic [2*WORD_W-1:0] bank;
    bank = md[MD_EPOCH] ? seq_bank1_q : seq_bank0_q;
    return md[MD_PASS] ? bank[WORD_W+:WORD_W] : bank[0+:WORD_W];
  endfunction

  // the low byte of container c of a vector, zero above 95
  function automatic logic [7:0] cont_byte(logic [1791:0] phv, logic [6:0] c);
    if (c < 32) return phv[PHV_B_LO+8*c+:8];
    if (c < 64) return phv[PHV_H_LO+16*(c-32)+:8];
    if (c < 96) return phv[PHV_W_LO+32*(c-64)+:8];
    return 8'd0;
  endfunction

  // Reference of the bucket: the hashes of each header as kx held them in
  // cycle 3, the container named by SEQ_SEL, and the group mask.
  logic [ 7:0] hash0_q;
  logic [ 7:0] hash1_q;
  logic [47:0] raw_c5;
  logic [ 1:0] src_c5;
  logic [ 3:0] exp_c5;
  logic [ 7:0] mask_c5;
  logic [ 7:0] bucket_c5;
  logic [WORD_W-1:0] word_c4;

  always_ff @(posedge clk) begin
    if (end_slot && seq_run_c2) begin
      hash0_q <= kx_hash0_c2[7:0];
      hash1_q <= kx_hash1_c2[7:0];
    end
  end

  assign word_c4 = copy_of(seq_md_c4);
  assign raw_c5 = seq_tern_c5 ? tc_ext_c5 : em_xext_c5;
  assign src_c5 = raw_c5[EXT_SEL_SRC_LO+:2];
  assign exp_c5 = raw_c5[EXT_SEL_K_LO+:4];
  assign mask_c5 = exp_c5 >= 8 ? 8'hFF : 8'((1 << exp_c5) - 1);
  assign bucket_c5 = src_c5 == 2'd1 ? hash0_q : src_c5 == 2'd2 ? hash1_q :
      cont_byte(seq_phv_c4, word_c4[SQC_SEL_LO+:7]);

  // An entry without a bucket source keeps its pointer and counter index.
  a_plain_entry :
  assert property (@(posedge clk) disable iff (!rst_n) seq_hit_c5 && src_c5 == 2'd0 |->
                   seq_ext_c5 == raw_c5 && seq_ad_ptr_c5 == raw_c5[EXT_AD_LO+:EXT_AD_W]);

  // A group entry reads the bucket inside its own aligned group and unit,
  // and counts on the bucket's counter.
  a_group_pointer :
  assert property (@(posedge clk) disable iff (!rst_n) seq_hit_c5 && src_c5 != 2'd0 |->
                   seq_ad_ptr_c5[10:8] == raw_c5[EXT_AD_LO+8+:3] &&
                   (seq_ad_ptr_c5[7:0] & ~mask_c5) == (raw_c5[EXT_AD_LO+:8] & ~mask_c5) &&
                   (seq_ad_ptr_c5[7:0] & mask_c5) == (bucket_c5 & mask_c5));
  a_group_counter :
  assert property (@(posedge clk) disable iff (!rst_n) seq_hit_c5 && src_c5 != 2'd0 |->
                   seq_ext_c5[EXT_CNT_LO+8] == raw_c5[EXT_CNT_LO+8] &&
                   (seq_ext_c5[EXT_CNT_LO+:8] & ~mask_c5) == (raw_c5[EXT_CNT_LO+:8] & ~mask_c5) &&
                   (seq_ext_c5[EXT_CNT_LO+:8] & mask_c5) == (bucket_c5 & mask_c5));
  a_group_rest :
  assert property (@(posedge clk) disable iff (!rst_n) seq_hit_c5 |->
                   seq_ext_c5[EXT_CNT_LO-1:EXT_AD_LO+8] == raw_c5[EXT_CNT_LO-1:EXT_AD_LO+8] &&
                   seq_ext_c5[47:EXT_CNT_LO+8] == raw_c5[47:EXT_CNT_LO+8]);
  a_pointer_c6 :
  assert property (@(posedge clk) disable iff (!rst_n) end_slot && seq_hit_c5 |=>
                   seq_ad_ptr_c6 == $past(seq_ad_ptr_c5));

  // Hash carriage. The registers of cycle 4 load only in an epoch whose
  // program reads a hash operand, and those of cycles 6 and 8 only for a
  // header whose action or default action reads one.
  function automatic logic act_hash_any(logic [703:0] bank);
    logic any;
    any = 1'b0;
    for (int i = 0; i < 32; i++) any |= bank[CTL_USED_W*i+CTL_HASH_OP];
    return any;
  endfunction

  logic [WORD_W-1:0] word_c2;
  logic prog_c3;
  logic [1:0] need_c5;
  logic [1:0] need_c6;
  logic [1:0] need_c8;
  logic [31:0] chk_hash0_c4;
  logic [31:0] chk_hash1_c4;
  logic [31:0] chk_hash0_c6;
  logic [31:0] chk_hash1_c6;
  logic [31:0] chk_hash0_c8;
  logic [31:0] chk_hash1_c8;

  assign word_c2 = copy_of(seq_md_c2);
  assign prog_c3 = seq_run_c2 &&
      (word_c2[SQC_DEFCTL_LO+CTL_HASH_OP] ||
       act_hash_any(seq_md_c2[MD_EPOCH] ? act_bank1_q : act_bank0_q));
  assign need_c5 = {seq_run_c4 && word_c4[SQC_DEFCTL_LO+CTL_HASH_OP],
                    seq_run_c4 && seq_hit_c5 && act_ctl_c5[CTL_HASH_OP]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_c6 <= '0;
      need_c8 <= '0;
    end else if (end_slot) begin
      need_c6 <= need_c5;
      need_c8 <= need_c6;
    end
  end

  always_ff @(posedge clk) begin
    if (end_slot) begin
      chk_hash0_c4 <= kx_hash0_c2;
      chk_hash1_c4 <= kx_hash1_c2;
      chk_hash0_c6 <= chk_hash0_c4;
      chk_hash1_c6 <= chk_hash1_c4;
      chk_hash0_c8 <= chk_hash0_c6;
      chk_hash1_c8 <= chk_hash1_c6;
    end
  end

  a_hash_c4_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(end_slot && prog_c3) |=> $stable(
      {seq_hash0_c4, seq_hash1_c4}
  ));
  a_hash_c6_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(end_slot && need_c5 != '0) |=> $stable(
      {seq_hash0_c6, seq_hash1_c6}
  ));
  a_hash_c8_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(end_slot && need_c6 != '0) |=> $stable(
      {seq_hash0_c8, seq_hash1_c8}
  ));
  a_hop_c8 :
  assert property (@(posedge clk) disable iff (!rst_n) seq_hop_c8 == need_c8);
  a_hash_c8_value :
  assert property (@(posedge clk) disable iff (!rst_n) seq_vld_c8 && seq_run_c8 && need_c8 != '0 |->
                   seq_hash0_c8 == chk_hash0_c8 && seq_hash1_c8 == chk_hash1_c8);

  c_group_hash0 :
  cover property (@(posedge clk) disable iff (!rst_n) seq_hit_c5 && src_c5 == 2'd1 && exp_c5 != 0);
  c_group_hash1 :
  cover property (@(posedge clk) disable iff (!rst_n) seq_hit_c5 && src_c5 == 2'd2 && exp_c5 != 0);
  c_group_cont :
  cover property (@(posedge clk) disable iff (!rst_n) seq_hit_c5 && src_c5 == 2'd3 && exp_c5 != 0);
  c_group_ternary :
  cover property (@(posedge clk) disable iff (!rst_n) seq_hit_c5 && seq_tern_c5 && src_c5 != 2'd0);
  c_hash_operand :
  cover property (@(posedge clk) disable iff (!rst_n) seq_vld_c8 && seq_run_c8 && need_c8 != '0);

endmodule
