module kmap_seq_sel (
    clk,
    rst_n,
    seq_slot_end,
    seq_bank0_q,
    seq_bank1_q,
    act_hash_any_b0,
    act_hash_any_b1,
    seq_run_c2,
    seq_md_c2,
    kx_hash0_c2,
    kx_hash1_c2,
    seq_run_c4,
    seq_md_c4,
    seq_phv_c4,
    em_way_addr_c4,
    em_xext_c5,
    tc_bkt_c5,
    tc_ext_c5,
    seq_hit_c5,
    act_ctl_c5,
    seq_sel_cont_c5,
    seq_cont_bucket_c5,
    seq_xbucket_c5,
    seq_tbucket_c5,
    seq_xsel_ext_c5,
    seq_tsel_ext_c5,
    seq_hash_load,
    seq_hop_c5,
    seq_hop_c6,
    seq_hop_c8,
    seq_hash0_c4,
    seq_hash1_c4,
    seq_hash0_c6,
    seq_hash1_c6,
    seq_hash0_c8,
    seq_hash1_c8
);

  // shared constants, partly used
  // verilator lint_off UNUSEDPARAM
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  `include "kmap_seq_word.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer N_WAY = 4;
  localparam integer N_HOP = 2;
  localparam integer HOP_HIT = 0;
  localparam integer HOP_DEF = 1;

  input wire clk;
  input wire rst_n;
  input wire seq_slot_end;
  input wire [N_PASS*SQC_W-1:0] seq_bank0_q;
  input wire [N_PASS*SQC_W-1:0] seq_bank1_q;
  input wire act_hash_any_b0;
  input wire act_hash_any_b1;
  input wire seq_run_c2;
  input wire [MD_W-1:0] seq_md_c2;
  input wire [CRC_W-1:0] kx_hash0_c2;
  input wire [CRC_W-1:0] kx_hash1_c2;
  input wire seq_run_c4;
  input wire [MD_W-1:0] seq_md_c4;
  // verilator lint_off UNUSEDSIGNAL
  // low byte of each container
  input wire [PHV_W-1:0] seq_phv_c4;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // low bits of the way indexes of hash 0 and hash 1
  input wire [N_WAY*MU_AW-1:0] em_way_addr_c4;
  // verilator lint_on UNUSEDSIGNAL
  input wire [MU_EXT_W-1:0] em_xext_c5;
  input wire [SEL_B_W-1:0] tc_bkt_c5;
  input wire [MU_EXT_W-1:0] tc_ext_c5;
  input wire seq_hit_c5;
  // verilator lint_off UNUSEDSIGNAL
  // hash_op only
  input wire [CTL_W-1:0] act_ctl_c5;
  // verilator lint_on UNUSEDSIGNAL
  output wire [CONT_NUM_W-1:0] seq_sel_cont_c5;
  output reg [SEL_B_W-1:0] seq_cont_bucket_c5;
  output reg [SEL_B_W-1:0] seq_xbucket_c5;
  output wire [SEL_B_W-1:0] seq_tbucket_c5;
  output wire [MU_EXT_W-1:0] seq_xsel_ext_c5;
  output wire [MU_EXT_W-1:0] seq_tsel_ext_c5;
  output wire [2:0] seq_hash_load;
  output wire [N_HOP-1:0] seq_hop_c5;
  output reg [N_HOP-1:0] seq_hop_c6;
  output reg [N_HOP-1:0] seq_hop_c8;
  output reg [CRC_W-1:0] seq_hash0_c4;
  output reg [CRC_W-1:0] seq_hash1_c4;
  output reg [CRC_W-1:0] seq_hash0_c6;
  output reg [CRC_W-1:0] seq_hash1_c6;
  output reg [CRC_W-1:0] seq_hash0_c8;
  output reg [CRC_W-1:0] seq_hash1_c8;

  // Group mask 2^k - 1, with k above 8 read as 8, and the bucket merged into
  // the action data pointer and the immediate counter index. Bit 8 of both is
  // never masked, so a group stays inside its aligned block of one unit.
  function [MU_EXT_W-1:0] seq_bucketed;
    input [MU_EXT_W-1:0] ext;
    input [SEL_B_W-1:0] bucket;
    reg [SEL_B_W-1:0] mask;
    begin
      mask = ~({SEL_B_W{1'b1}} << ext[EXT_SEL_K_LO+:EXT_SEL_K_W]);
      if (ext[EXT_SEL_SRC_LO+:EXT_SEL_SRC_W] == SELS_NONE) begin
        mask = {SEL_B_W{1'b0}};
      end
      seq_bucketed = ext;
      seq_bucketed[EXT_AD_LO+:SEL_B_W] = (ext[EXT_AD_LO+:SEL_B_W] & ~mask) | (bucket & mask);
      seq_bucketed[EXT_CNT_LO+:SEL_B_W] = (ext[EXT_CNT_LO+:SEL_B_W] & ~mask) | (bucket & mask);
    end
  endfunction

  // bucket container of the header's epoch and pass
  wire [SEL_B_W-1:0] seq_cont_low_c5[0:N_CONT-1];

  genvar cont;
  generate
    for (cont = 0; cont < N_CONT; cont = cont + 1) begin : g_cont_low
      if (cont < CONT_H_BASE) begin : g_byte
        assign seq_cont_low_c5[cont] = seq_phv_c4[PHV_B_LO+8*cont+:SEL_B_W];
      end else if (cont < CONT_W_BASE) begin : g_half
        assign seq_cont_low_c5[cont] = seq_phv_c4[PHV_H_LO+16*(cont-CONT_H_BASE)+:SEL_B_W];
      end else begin : g_word
        assign seq_cont_low_c5[cont] = seq_phv_c4[PHV_W_LO+32*(cont-CONT_W_BASE)+:SEL_B_W];
      end
    end
  endgenerate

  assign seq_sel_cont_c5 = seq_md_c4[MD_EPOCH] ?
      seq_bank1_q[SQC_W*seq_md_c4[MD_PASS]+SQC_SEL_LO+:CONT_NUM_W] :
      seq_bank0_q[SQC_W*seq_md_c4[MD_PASS]+SQC_SEL_LO+:CONT_NUM_W];

  always @* begin
    if (seq_sel_cont_c5 < N_CONT[CONT_NUM_W-1:0]) begin
      seq_cont_bucket_c5 = seq_cont_low_c5[seq_sel_cont_c5];
    end else begin
      seq_cont_bucket_c5 = {SEL_B_W{1'b0}};
    end
  end

  // Bucket of each candidate entry. The exact hashes come from the way
  // indexes of cycle 4, and the ternary hash bucket from kmap_tcam, so no
  // register loads for a stage without groups. Both candidates are bucketed
  // from their own flops, beside the table priority of kmap_seq_res.
  always @* begin
    case (em_xext_c5[EXT_SEL_SRC_LO+:EXT_SEL_SRC_W])
      SELS_HASH0: seq_xbucket_c5 = em_way_addr_c4[0+:SEL_B_W];
      SELS_HASH1: seq_xbucket_c5 = em_way_addr_c4[MU_AW+:SEL_B_W];
      SELS_CONT: seq_xbucket_c5 = seq_cont_bucket_c5;
      default: seq_xbucket_c5 = {SEL_B_W{1'b0}};
    endcase
  end

  assign seq_tbucket_c5 = tc_ext_c5[EXT_SEL_SRC_LO+:EXT_SEL_SRC_W] == SELS_CONT ?
      seq_cont_bucket_c5 : tc_bkt_c5;

  assign seq_xsel_ext_c5 = seq_bucketed(em_xext_c5, seq_xbucket_c5);
  assign seq_tsel_ext_c5 = seq_bucketed(tc_ext_c5, seq_tbucket_c5);

  // hash operand use
  wire seq_hash_prog_c3;
  wire seq_def_hop_c3;
  wire seq_def_hop_c5;

  assign seq_def_hop_c3 = seq_md_c2[MD_EPOCH] ?
      seq_bank1_q[SQC_W*seq_md_c2[MD_PASS]+SQC_DEFCTL_LO+CTL_HASH_OP] :
      seq_bank0_q[SQC_W*seq_md_c2[MD_PASS]+SQC_DEFCTL_LO+CTL_HASH_OP];
  assign seq_hash_prog_c3 = seq_run_c2 &
      (seq_def_hop_c3 | (seq_md_c2[MD_EPOCH] ? act_hash_any_b1 : act_hash_any_b0));

  assign seq_def_hop_c5 = seq_md_c4[MD_EPOCH] ?
      seq_bank1_q[SQC_W*seq_md_c4[MD_PASS]+SQC_DEFCTL_LO+CTL_HASH_OP] :
      seq_bank0_q[SQC_W*seq_md_c4[MD_PASS]+SQC_DEFCTL_LO+CTL_HASH_OP];
  assign seq_hop_c5[HOP_HIT] = seq_run_c4 & seq_hit_c5 & act_ctl_c5[CTL_HASH_OP];
  assign seq_hop_c5[HOP_DEF] = seq_run_c4 & seq_def_hop_c5;

  // Hash carriage. The hashes of cycle 3 load only in an epoch whose program
  // has a hash operand, and from cycle 5 on only for a header whose action,
  // or the default action that may replace it, reads one.
  wire [2:0] seq_hash_gclk;
  wire seq_hop_load;
  wire seq_hop_gclk;

  assign seq_hash_load = {3{seq_slot_end}} & {|seq_hop_c6, |seq_hop_c5, seq_hash_prog_c3};
  assign seq_hop_load  = seq_slot_end & (|seq_hop_c5 | (|seq_hop_c6) | (|seq_hop_c8));

  genvar gate;
  generate
    for (gate = 0; gate < 3; gate = gate + 1) begin : g_hash
      kmap_icg u_icg (
          .clk        (clk),
          .icg_en     (seq_hash_load[gate]),
          .icg_test_en(1'b0),
          .icg_gclk   (seq_hash_gclk[gate])
      );
    end
  endgenerate

  kmap_icg u_hop_icg (
      .clk        (clk),
      .icg_en     (seq_hop_load),
      .icg_test_en(1'b0),
      .icg_gclk   (seq_hop_gclk)
  );

  always @(posedge seq_hash_gclk[0]) begin
    if (seq_hash_load[0]) begin
      seq_hash0_c4 <= kx_hash0_c2;
      seq_hash1_c4 <= kx_hash1_c2;
    end
  end

  always @(posedge seq_hash_gclk[1]) begin
    if (seq_hash_load[1]) begin
      seq_hash0_c6 <= seq_hash0_c4;
      seq_hash1_c6 <= seq_hash1_c4;
    end
  end

  always @(posedge seq_hash_gclk[2]) begin
    if (seq_hash_load[2]) begin
      seq_hash0_c8 <= seq_hash0_c6;
      seq_hash1_c8 <= seq_hash1_c6;
    end
  end

  // the flags return to zero in the slot after a hash operand header
  always @(posedge seq_hop_gclk or negedge rst_n) begin
    if (!rst_n) begin
      seq_hop_c6 <= {N_HOP{1'b0}};
      seq_hop_c8 <= {N_HOP{1'b0}};
    end else begin
      if (seq_slot_end && (|seq_hop_c5 || |seq_hop_c6)) begin
        seq_hop_c6 <= seq_hop_c5;
      end
      if (seq_slot_end && (|seq_hop_c6 || |seq_hop_c8)) begin
        seq_hop_c8 <= seq_hop_c6;
      end
    end
  end

endmodule
