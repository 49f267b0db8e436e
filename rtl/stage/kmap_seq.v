module kmap_seq (
    clk,
    gclk_slot2,
    gclk_slot4,
    gclk_slot6,
    gclk_slot8,
    gclk_match,
    gclk_imem,
    gclk_cfg,
    rst_n,
    stg_id,
    slot_phase,
    slot_hold,
    prs_epoch,
    csr_cfg_pass,
    csr_cfg_sel,
    csr_cfg_wr,
    csr_cfg_rd,
    csr_cfg_addr,
    csr_cfg_wdata,
    csr_cfg_copy,
    seq_cfg_rdata,
    seq_cfg_hit,
    seq_cfg_en,
    stg_vld_i,
    stg_phv_i,
    stg_hv_i,
    stg_md_i,
    stg_epochs_i,
    stg_passes_i,
    stg_reaches_i,
    kx_phv_c0,
    kx_hash0_c2,
    kx_hash1_c2,
    seq_xapply_c2,
    seq_epoch_c2,
    seq_look_group_c0,
    seq_active_c0,
    seq_run_c1,
    seq_xapply_c1,
    seq_epoch_c1,
    seq_tapply_c1,
    seq_tepoch_c1,
    em_xhit_c5,
    em_xdbe_c5,
    em_xinstr_c5,
    em_xext_c5,
    em_way_addr_c4,
    tc_hit_c5,
    tc_instr_c5,
    tc_ext_c5,
    tc_bkt_c5,
    seq_instr_c5,
    seq_epoch_c5,
    seq_hit_c5,
    act_ctl_c5,
    act_hash_any_b0,
    act_hash_any_b1,
    seq_ad_rd_c5,
    seq_ad_ptr_c5,
    seq_ad_tern_c5,
    seq_rmw_req_c5,
    seq_rmw_idx_c5,
    seq_ad_rd_c6,
    seq_ad_ptr_c6,
    seq_ad_tern_c6,
    seq_epoch_c6,
    seq_rmw_req_c6,
    seq_rmw_idx_c6,
    seq_sfu_prog_c6,
    seq_ins_rd_c6,
    seq_instr_c6,
    seq_vld_c8,
    seq_phv_c8,
    seq_hv_c8,
    seq_md_c8,
    seq_run_c8,
    seq_used_c8,
    seq_hit_c8,
    seq_ntbl_c8,
    seq_def_instr_c8,
    seq_def_ad_c8,
    seq_def_ntbl_c8,
    seq_hop_c8,
    seq_hash0_c8,
    seq_hash1_c8,
    seq_slot_en,
    seq_match_en,
    seq_imem_en
);

  // shared constants, partly used
  // verilator lint_off UNUSEDPARAM
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  `include "kmap_seq_word.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire gclk_slot2;
  input wire gclk_slot4;
  input wire gclk_slot6;
  input wire gclk_slot8;
  input wire gclk_match;
  input wire gclk_imem;
  input wire gclk_cfg;
  input wire rst_n;
  input wire [2:0] stg_id;
  input wire slot_phase;
  input wire slot_hold;
  input wire prs_epoch;
  input wire csr_cfg_pass;
  input wire csr_cfg_sel;
  input wire csr_cfg_wr;
  input wire csr_cfg_rd;
  input wire [13:0] csr_cfg_addr;
  input wire [31:0] csr_cfg_wdata;
  input wire csr_cfg_copy;
  output wire [31:0] seq_cfg_rdata;
  output wire seq_cfg_hit;
  output wire seq_cfg_en;
  input wire stg_vld_i;
  input wire [PHV_W-1:0] stg_phv_i;
  input wire [N_HDR-1:0] stg_hv_i;
  input wire [MD_W-1:0] stg_md_i;
  input wire [N_ISO_GROUP-1:0] stg_epochs_i;
  input wire [N_ISO_GROUP-1:0] stg_passes_i;
  input wire [N_ISO_GROUP-1:0] stg_reaches_i;
  input wire [PHV_W-1:0] kx_phv_c0;
  input wire [CRC_W-1:0] kx_hash0_c2;
  input wire [CRC_W-1:0] kx_hash1_c2;
  output wire seq_xapply_c2;
  output wire seq_epoch_c2;
  output wire [N_ISO_GROUP-1:0] seq_look_group_c0;
  output wire seq_active_c0;
  output wire seq_run_c1;
  output wire seq_xapply_c1;
  output wire seq_epoch_c1;
  output wire seq_tapply_c1;
  output wire seq_tepoch_c1;
  input wire em_xhit_c5;
  input wire em_xdbe_c5;
  input wire [4:0] em_xinstr_c5;
  input wire [MU_EXT_W-1:0] em_xext_c5;
  input wire [4*MU_AW-1:0] em_way_addr_c4;
  input wire [MU_EXT_W-1:0] tc_ext_c5;
  input wire [SEL_B_W-1:0] tc_bkt_c5;
  input wire tc_hit_c5;
  input wire [4:0] tc_instr_c5;
  output wire [4:0] seq_instr_c5;
  output wire seq_epoch_c5;
  output wire seq_hit_c5;
  input wire [CTL_W-1:0] act_ctl_c5;
  input wire act_hash_any_b0;
  input wire act_hash_any_b1;
  output wire seq_ad_rd_c5;
  output wire [EXT_AD_W-1:0] seq_ad_ptr_c5;
  output wire seq_ad_tern_c5;
  output wire [N_RMW-1:0] seq_rmw_req_c5;
  output wire [N_RMW*RMW_IDX_W-1:0] seq_rmw_idx_c5;
  output wire seq_ad_rd_c6;
  output wire [EXT_AD_W-1:0] seq_ad_ptr_c6;
  output wire seq_ad_tern_c6;
  output reg seq_epoch_c6;
  output reg [N_RMW-1:0] seq_rmw_req_c6;
  output wire [N_RMW*RMW_IDX_W-1:0] seq_rmw_idx_c6;
  output wire [N_SFU*SFU_PROG_W-1:0] seq_sfu_prog_c6;
  output wire seq_ins_rd_c6;
  output wire [4:0] seq_instr_c6;
  output reg seq_vld_c8;
  output reg [PHV_W-1:0] seq_phv_c8;
  output reg [N_HDR-1:0] seq_hv_c8;
  output reg [MD_W-1:0] seq_md_c8;
  output reg seq_run_c8;
  output reg [N_ISO_GROUP-1:0] seq_used_c8;
  output reg seq_hit_c8;
  output reg [CTL_NTBL_W-1:0] seq_ntbl_c8;
  output wire [INS_W-1:0] seq_def_instr_c8;
  output wire [AD_W-1:0] seq_def_ad_c8;
  output wire [CTL_NTBL_W-1:0] seq_def_ntbl_c8;
  output wire [1:0] seq_hop_c8;
  output wire [CRC_W-1:0] seq_hash0_c8;
  output wire [CRC_W-1:0] seq_hash1_c8;
  output wire [N_SEQ_SLOT-1:0] seq_slot_en;
  output wire seq_match_en;
  output wire seq_imem_en;

  // program banks and access
  wire [N_PASS*SQC_W-1:0] seq_bank0_q;
  wire [N_PASS*SQC_W-1:0] seq_bank1_q;
  wire seq_shadow_en;
  wire [N_PASS-1:0] seq_shadow_bypass;

  // cycles 0 and 1
  wire [SQC_W-1:0] seq_prog_c0;
  wire seq_tapply_run_c1;
  wire [MD_W-1:0] seq_md_c1;

  // cycles 2 to 5
  wire seq_slot_end;
  wire [N_SEQ_SLOT-1:0] seq_vector_en;
  wire [N_SEQ_SLOT-1:0] seq_vector_gclk;
  wire seq_vld_c2;
  wire seq_run_c2;
  wire [MD_W-1:0] seq_md_c2;
  wire seq_vld_c4;
  wire seq_run_c4;
  wire [PHV_W-1:0] seq_phv_c4;
  wire [N_HDR-1:0] seq_hv_c4;
  wire [RMW_IDX_W-1:0] seq_hash_idx0_c4;
  wire [RMW_IDX_W-1:0] seq_hash_idx1_c4;
  wire [N_RMW*RMW_IDX_W-1:0] seq_cont_idx_c5;
  wire seq_tern_c5;
  wire [MU_EXT_W-1:0] seq_xsel_ext_c5;
  wire [MU_EXT_W-1:0] seq_tsel_ext_c5;
  wire [MU_EXT_W-1:0] seq_ext_c5;
  wire [CTL_USED_W-1:0] seq_ctl_c5;
  wire [CTL_NTBL_W-1:0] seq_ntbl_c5;
  wire [MD_W-1:0] seq_md_c5;

  // side-effect requests
  wire [N_RMW-1:0] seq_rmw_en_c5;

  // verilator lint_off UNUSEDSIGNAL
  // read by checkers only
  wire seq_look_c0;
  wire [N_GW-1:0] seq_cond_c1;
  wire [1:0] seq_mode_c1;
  wire seq_gate_c1;
  wire seq_skip_c1;
  wire seq_xapply_c4;
  wire seq_tapply_c4;
  wire [MD_W-1:0] seq_md_c4;
  wire seq_xwin_c5;
  wire seq_twin_c5;
  wire [CONT_NUM_W-1:0] seq_sel_cont_c5;
  wire [SEL_B_W-1:0] seq_cont_bucket_c5;
  wire [SEL_B_W-1:0] seq_xbucket_c5;
  wire [SEL_B_W-1:0] seq_tbucket_c5;
  wire [2:0] seq_hash_load;
  wire [1:0] seq_hop_c5;
  wire [1:0] seq_hop_c6;
  wire [CRC_W-1:0] seq_hash0_c4;
  wire [CRC_W-1:0] seq_hash1_c4;
  wire [CRC_W-1:0] seq_hash0_c6;
  wire [CRC_W-1:0] seq_hash1_c6;
  // verilator lint_on UNUSEDSIGNAL

  kmap_seq_prog u_prog (
      .gclk_cfg(gclk_cfg),
      .rst_n(rst_n),
      .csr_cfg_sel(csr_cfg_sel),
      .prs_epoch(prs_epoch),
      .csr_cfg_pass(csr_cfg_pass),
      .csr_cfg_wr(csr_cfg_wr),
      .csr_cfg_rd(csr_cfg_rd),
      .csr_cfg_addr(csr_cfg_addr),
      .csr_cfg_wdata(csr_cfg_wdata),
      .csr_cfg_copy(csr_cfg_copy),
      .seq_cfg_rdata(seq_cfg_rdata),
      .seq_cfg_hit(seq_cfg_hit),
      .seq_cfg_en(seq_cfg_en),
      .seq_bank0_q(seq_bank0_q),
      .seq_bank1_q(seq_bank1_q),
      .seq_shadow_en(seq_shadow_en),
      .seq_shadow_bypass(seq_shadow_bypass)
  );

  // Gateway and apply decision, from the copy of the header's epoch and pass.
  // The four-way select of each bit takes its epoch and pass from a group's
  // flag copies, spread over the groups, because the metadata bits alone
  // would drive every select of the word through a long buffer chain.
  genvar word_bit;
  generate
    for (word_bit = 0; word_bit < SQC_W; word_bit = word_bit + 1) begin : g_prog_c0
      localparam integer COPY = word_bit % N_ISO_GROUP;
      wire [N_PASS-1:0] copies_epoch0;
      wire [N_PASS-1:0] copies_epoch1;

      assign copies_epoch0 = {seq_bank0_q[SQC_W+word_bit], seq_bank0_q[word_bit]};
      assign copies_epoch1 = {seq_bank1_q[SQC_W+word_bit], seq_bank1_q[word_bit]};
      assign seq_prog_c0[word_bit] = stg_epochs_i[COPY] ? copies_epoch1[stg_passes_i[COPY]] :
          copies_epoch0[stg_passes_i[COPY]];
    end
  endgenerate

  kmap_seq_gw u_gw (
      .gclk_match(gclk_match),
      .gclk_cfg(gclk_cfg),
      .rst_n(rst_n),
      .stg_id(stg_id),
      .slot_phase(slot_phase),
      .slot_hold(slot_hold),
      .prs_epoch(prs_epoch),
      .seq_shadow_en(seq_shadow_en),
      .seq_shadow_bypass(seq_shadow_bypass),
      .stg_vld_i(stg_vld_i),
      .stg_md_i(stg_md_i),
      .stg_epochs_i(stg_epochs_i),
      .stg_passes_i(stg_passes_i),
      .stg_reaches_i(stg_reaches_i),
      .kx_phv_c0(kx_phv_c0),
      .seq_prog_c0(seq_prog_c0),
      .seq_look_group_c0(seq_look_group_c0),
      .seq_look_c0(seq_look_c0),
      .seq_cond_c1(seq_cond_c1),
      .seq_mode_c1(seq_mode_c1),
      .seq_gate_c1(seq_gate_c1),
      .seq_skip_c1(seq_skip_c1),
      .seq_active_c0(seq_active_c0),
      .seq_run_c1(seq_run_c1),
      .seq_xapply_c1(seq_xapply_c1),
      .seq_tapply_run_c1(seq_tapply_run_c1),
      .seq_tapply_c1(seq_tapply_c1),
      .seq_tepoch_c1(seq_tepoch_c1),
      .seq_md_c1(seq_md_c1)
  );

  // slot registers and resolution
  assign seq_slot_end = slot_phase & ~slot_hold;
  assign seq_epoch_c1 = seq_md_c1[MD_EPOCH];
  assign seq_epoch_c2 = seq_md_c2[MD_EPOCH];

  kmap_seq_res u_res (
      .gclk_slot2(gclk_slot2),
      .gclk_slot4(gclk_slot4),
      .gclk_vector2(seq_vector_gclk[0]),
      .gclk_vector4(seq_vector_gclk[1]),
      .gclk_match(gclk_match),
      .rst_n(rst_n),
      .slot_phase(slot_phase),
      .slot_hold(slot_hold),
      .seq_slot_end(seq_slot_end),
      .stg_vld_i(stg_vld_i),
      .stg_phv_i(stg_phv_i),
      .stg_hv_i(stg_hv_i),
      .seq_md_c1(seq_md_c1),
      .seq_run_c1(seq_run_c1),
      .seq_xapply_c1(seq_xapply_c1),
      .seq_tapply_run_c1(seq_tapply_run_c1),
      .kx_hash0_c2(kx_hash0_c2),
      .kx_hash1_c2(kx_hash1_c2),
      .seq_bank0_q(seq_bank0_q),
      .seq_bank1_q(seq_bank1_q),
      .em_xhit_c5(em_xhit_c5),
      .em_xdbe_c5(em_xdbe_c5),
      .em_xinstr_c5(em_xinstr_c5),
      .em_xext_c5(seq_xsel_ext_c5),
      .tc_hit_c5(tc_hit_c5),
      .tc_instr_c5(tc_instr_c5),
      .tc_ext_c5(seq_tsel_ext_c5),
      .act_ctl_c5(act_ctl_c5),
      .seq_vld_c2(seq_vld_c2),
      .seq_run_c2(seq_run_c2),
      .seq_xapply_c2(seq_xapply_c2),
      .seq_md_c2(seq_md_c2),
      .seq_vld_c4(seq_vld_c4),
      .seq_run_c4(seq_run_c4),
      .seq_xapply_c4(seq_xapply_c4),
      .seq_tapply_c4(seq_tapply_c4),
      .seq_phv_c4(seq_phv_c4),
      .seq_hv_c4(seq_hv_c4),
      .seq_md_c4(seq_md_c4),
      .seq_hash_idx0_c4(seq_hash_idx0_c4),
      .seq_hash_idx1_c4(seq_hash_idx1_c4),
      .seq_cont_idx_c5(seq_cont_idx_c5),
      .seq_epoch_c5(seq_epoch_c5),
      .seq_xwin_c5(seq_xwin_c5),
      .seq_twin_c5(seq_twin_c5),
      .seq_tern_c5(seq_tern_c5),
      .seq_hit_c5(seq_hit_c5),
      .seq_instr_c5(seq_instr_c5),
      .seq_ext_c5(seq_ext_c5),
      .seq_ctl_c5(seq_ctl_c5),
      .seq_ntbl_c5(seq_ntbl_c5),
      .seq_md_c5(seq_md_c5)
  );

  // selector buckets and hash carriage
  kmap_seq_sel u_sel (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_slot_end      (seq_slot_end),
      .seq_bank0_q       (seq_bank0_q),
      .seq_bank1_q       (seq_bank1_q),
      .act_hash_any_b0   (act_hash_any_b0),
      .act_hash_any_b1   (act_hash_any_b1),
      .seq_run_c2        (seq_run_c2),
      .seq_md_c2         (seq_md_c2),
      .kx_hash0_c2       (kx_hash0_c2),
      .kx_hash1_c2       (kx_hash1_c2),
      .seq_run_c4        (seq_run_c4),
      .seq_md_c4         (seq_md_c4),
      .seq_phv_c4        (seq_phv_c4),
      .em_way_addr_c4    (em_way_addr_c4),
      .em_xext_c5        (em_xext_c5),
      .tc_bkt_c5         (tc_bkt_c5),
      .tc_ext_c5         (tc_ext_c5),
      .seq_hit_c5        (seq_hit_c5),
      .act_ctl_c5        (act_ctl_c5),
      .seq_sel_cont_c5   (seq_sel_cont_c5),
      .seq_cont_bucket_c5(seq_cont_bucket_c5),
      .seq_xbucket_c5    (seq_xbucket_c5),
      .seq_tbucket_c5    (seq_tbucket_c5),
      .seq_xsel_ext_c5   (seq_xsel_ext_c5),
      .seq_tsel_ext_c5   (seq_tsel_ext_c5),
      .seq_hash_load     (seq_hash_load),
      .seq_hop_c5        (seq_hop_c5),
      .seq_hop_c6        (seq_hop_c6),
      .seq_hop_c8        (seq_hop_c8),
      .seq_hash0_c4      (seq_hash0_c4),
      .seq_hash1_c4      (seq_hash1_c4),
      .seq_hash0_c6      (seq_hash0_c6),
      .seq_hash1_c6      (seq_hash1_c6),
      .seq_hash0_c8      (seq_hash0_c8),
      .seq_hash1_c8      (seq_hash1_c8)
  );

  // requests, cycles 5 and 6
  assign seq_ad_rd_c5   = seq_hit_c5 & seq_ctl_c5[CTL_AD_EN];
  assign seq_ad_ptr_c5  = seq_ext_c5[EXT_AD_LO+:EXT_AD_W];
  assign seq_ad_tern_c5 = seq_tern_c5;
  assign seq_rmw_req_c5 = seq_rmw_en_c5;

  kmap_seq_req u_req (
      .gclk_slot6(gclk_slot6),
      .gclk_imem(gclk_imem),
      .rst_n(rst_n),
      .seq_slot_end(seq_slot_end),
      .seq_run_c4(seq_run_c4),
      .seq_hash_idx0_c4(seq_hash_idx0_c4),
      .seq_hash_idx1_c4(seq_hash_idx1_c4),
      .seq_cont_idx_c5(seq_cont_idx_c5),
      .seq_hit_c5(seq_hit_c5),
      .seq_tern_c5(seq_tern_c5),
      .seq_instr_c5(seq_instr_c5),
      .seq_ext_c5(seq_ext_c5),
      .seq_ctl_c5(seq_ctl_c5),
      .seq_rmw_en_c5(seq_rmw_en_c5),
      .seq_rmw_idx_c5(seq_rmw_idx_c5),
      .seq_ad_rd_c6(seq_ad_rd_c6),
      .seq_ad_ptr_c6(seq_ad_ptr_c6),
      .seq_ad_tern_c6(seq_ad_tern_c6),
      .seq_ins_rd_c6(seq_ins_rd_c6),
      .seq_instr_c6(seq_instr_c6),
      .seq_rmw_idx_c6(seq_rmw_idx_c6),
      .seq_sfu_prog_c6(seq_sfu_prog_c6)
  );

  // cycles 6 to 9 registers
  reg seq_vld_c6;
  reg seq_run_c6;
  reg seq_hit_c6;
  reg [CTL_NTBL_W-1:0] seq_ntbl_c6;
  reg [PHV_W-1:0] seq_phv_c6;
  reg [N_HDR-1:0] seq_hv_c6;
  reg [MD_W-1:0] seq_md_c6;

  // The epoch of cycle 6 loads for running headers only and holds across the
  // others. Every reader qualifies it with a request, and the requests of a
  // default action use it without a hit.
  always @(posedge gclk_slot6 or negedge rst_n) begin
    if (!rst_n) begin
      seq_epoch_c6 <= 1'b0;
      seq_rmw_req_c6 <= {N_RMW{1'b0}};
      seq_vld_c6 <= 1'b0;
      seq_run_c6 <= 1'b0;
      seq_hit_c6 <= 1'b0;
      seq_ntbl_c6 <= {CTL_NTBL_W{1'b0}};
    end else if (seq_slot_end) begin
      seq_rmw_req_c6 <= seq_rmw_en_c5;
      if (seq_run_c4) begin
        seq_epoch_c6 <= seq_epoch_c5;
      end
      seq_vld_c6  <= seq_vld_c4;
      seq_run_c6  <= seq_run_c4;
      seq_hit_c6  <= seq_hit_c5;
      seq_ntbl_c6 <= seq_ntbl_c5;
    end
  end

  always @(posedge seq_vector_gclk[2]) begin
    if (seq_slot_end && seq_vld_c4) begin
      seq_phv_c6 <= seq_phv_c4;
      seq_hv_c6  <= seq_hv_c4;
      seq_md_c6  <= seq_md_c5;
    end
  end

  always @(posedge gclk_slot8 or negedge rst_n) begin
    if (!rst_n) begin
      seq_vld_c8  <= 1'b0;
      seq_run_c8  <= 1'b0;
      seq_hit_c8  <= 1'b0;
      seq_ntbl_c8 <= {CTL_NTBL_W{1'b0}};
    end else if (seq_slot_end) begin
      seq_vld_c8  <= seq_vld_c6;
      seq_run_c8  <= seq_run_c6;
      seq_hit_c8  <= seq_hit_c6;
      seq_ntbl_c8 <= seq_ntbl_c6;
    end
  end

  // Run flag of the vector held in cycle 8, kept until the next header. One
  // copy drives the isolation of each group, and keep holds the copies apart.
  genvar group;
  generate
    for (group = 0; group < N_ISO_GROUP; group = group + 1) begin : g_used
      (* keep *)
      always @(posedge seq_vector_gclk[3] or negedge rst_n) begin
        if (!rst_n) begin
          seq_used_c8[group] <= 1'b0;
        end else if (seq_slot_end && seq_vld_c6) begin
          seq_used_c8[group] <= seq_run_c6;
        end
      end
    end
  endgenerate

  always @(posedge seq_vector_gclk[3]) begin
    if (seq_slot_end && seq_vld_c6) begin
      seq_phv_c8 <= seq_phv_c6;
      seq_hv_c8  <= seq_hv_c6;
      seq_md_c8  <= seq_md_c6;
    end
  end

  // clock bank enables
  assign seq_slot_en = {N_SEQ_SLOT{seq_slot_end}} & {
    seq_vld_c6 | seq_vld_c8,
    seq_vld_c4 | seq_vld_c6,
    seq_vld_c2 | seq_vld_c4,
    stg_vld_i | seq_vld_c2
  };

  // The vectors load only with a header, and the flags beside them also load
  // the zero behind it. The vectors have gates of their own, so a lone header
  // clocks each of them once.
  assign seq_vector_en = {N_SEQ_SLOT{seq_slot_end}} & {
    seq_vld_c6, seq_vld_c4, seq_vld_c2, stg_vld_i
  };

  genvar vector;
  generate
    for (vector = 0; vector < N_SEQ_SLOT; vector = vector + 1) begin : g_vector
      kmap_icg u_icg (
          .clk        (clk),
          .icg_en     (seq_vector_en[vector]),
          .icg_test_en(1'b0),
          .icg_gclk   (seq_vector_gclk[vector])
      );
    end
  endgenerate

  assign seq_match_en = ~slot_hold & (slot_phase ? seq_run_c2 : seq_active_c0 | seq_run_c4);
  assign seq_imem_en  = seq_slot_end & (seq_hit_c5 | seq_ins_rd_c6);

  // default action of the epoch and pass
  // Each bit of the default words takes its epoch and pass from a group's
  // copy, as in cycle 0, because the two metadata bits alone would drive the
  // selects of all 644 bits through one buffer chain.
  localparam integer DEF_W = INS_W + AD_W + CTL_NTBL_W;

  reg [N_ISO_GROUP-1:0] seq_epochs_c8;
  reg [N_ISO_GROUP-1:0] seq_passes_c8;
  wire [DEF_W-1:0] seq_def_c8;

  generate
    for (group = 0; group < N_ISO_GROUP; group = group + 1) begin : g_def_copy
      (* keep *)
      always @(posedge seq_vector_gclk[3]) begin
        if (seq_slot_end && seq_vld_c6) begin
          seq_epochs_c8[group] <= seq_md_c6[MD_EPOCH];
          seq_passes_c8[group] <= seq_md_c6[MD_PASS];
        end
      end
    end
  endgenerate

  genvar def_bit;
  generate
    for (def_bit = 0; def_bit < DEF_W; def_bit = def_bit + 1) begin : g_def
      localparam integer COPY = def_bit % N_ISO_GROUP;
      localparam integer WORD_BIT = def_bit < INS_W ? SQC_DEFINS_LO + def_bit :
          def_bit < INS_W + AD_W ? SQC_DEFAD_LO + def_bit - INS_W :
          SQC_DEFCTL_LO + CTL_NTBL_LO + def_bit - INS_W - AD_W;
      wire [N_PASS-1:0] def_epoch0;
      wire [N_PASS-1:0] def_epoch1;

      assign def_epoch0 = {seq_bank0_q[SQC_W+WORD_BIT], seq_bank0_q[WORD_BIT]};
      assign def_epoch1 = {seq_bank1_q[SQC_W+WORD_BIT], seq_bank1_q[WORD_BIT]};
      assign seq_def_c8[def_bit] = seq_epochs_c8[COPY] ? def_epoch1[seq_passes_c8[COPY]] :
          def_epoch0[seq_passes_c8[COPY]];
    end
  endgenerate

  assign {seq_def_ntbl_c8, seq_def_ad_c8, seq_def_instr_c8} = seq_def_c8;

endmodule
