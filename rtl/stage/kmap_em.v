module kmap_em (
    clk,
    gclk_match,
    gclk_act,
    gclk_cfg,
    rst_n,
    stg_id,
    slot_phase,
    slot_hold,
    slot_hold_next,
    prs_epoch,
    csr_cfg_sel,
    csr_cfg_wr,
    csr_cfg_rd,
    csr_cfg_addr,
    csr_cfg_wdata,
    csr_cfg_copy,
    em_cfg_rdata,
    em_cfg_hit,
    em_cfg_en,
    csr_tbl_req,
    csr_tbl_tgt,
    csr_tbl_op,
    csr_tbl_view,
    csr_tbl_stage,
    csr_tbl_unit,
    csr_tbl_index,
    csr_tbl_wdata,
    em_tbl_ack,
    em_tbl_rdata,
    em_tbl_sbe,
    em_tbl_dbe,
    kx_hash0_c1,
    kx_hash1_c1,
    seq_xapply_c1,
    seq_epoch_c1,
    kx_xkey_c2,
    kx_hash0_c2,
    kx_hash1_c2,
    seq_xapply_c2,
    seq_epoch_c2,
    seq_ad_rd_c5,
    seq_ad_ptr_c5,
    seq_ad_tern_c5,
    seq_epoch_c5,
    seq_ad_rd_c6,
    seq_ad_ptr_c6,
    seq_ad_tern_c6,
    seq_epoch_c6,
    rmw_men,
    rmw_wen,
    rmw_addr,
    rmw_wdata,
    rmw_epoch,
    rmw_men_next,
    rmw_wen_next,
    rmw_addr_next,
    rmw_epoch_next,
    em_xhit_c5,
    em_xdbe_c5,
    em_xinstr_c5,
    em_xext_c5,
    em_way_addr_c4,
    em_ad_c9,
    em_ad_dbe_c9,
    em_rmw_word,
    em_rmw_has_b0,
    em_rmw_has_b1,
    em_rmw_unit_b0,
    em_rmw_unit_b1,
    em_sweep_done,
    em_roles_diff,
    em_mem_en,
    em_err_sbe,
    em_err_dbe,
    em_err_loc,
    em_match_en,
    em_ad_en
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_regs.vh"
  `include "kmap_em_word.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire gclk_match;
  input wire gclk_act;
  input wire gclk_cfg;
  input wire rst_n;
  input wire [2:0] stg_id;
  input wire slot_phase;
  input wire slot_hold;
  input wire slot_hold_next;
  input wire prs_epoch;
  input wire csr_cfg_sel;
  input wire csr_cfg_wr;
  input wire csr_cfg_rd;
  input wire [13:0] csr_cfg_addr;
  input wire [31:0] csr_cfg_wdata;
  input wire csr_cfg_copy;
  output wire [31:0] em_cfg_rdata;
  output wire em_cfg_hit;
  output wire em_cfg_en;
  input wire csr_tbl_req;
  input wire [2:0] csr_tbl_tgt;
  input wire [1:0] csr_tbl_op;
  // verilator lint_off UNUSEDSIGNAL
  // memory words have no view, take a 9-bit index and at most 192 data bits
  input wire csr_tbl_view;
  input wire [2:0] csr_tbl_stage;
  input wire [UNIT_W-1:0] csr_tbl_unit;
  input wire [CMD_INDEX_W-1:0] csr_tbl_index;
  input wire [STAGING_W-1:0] csr_tbl_wdata;
  // verilator lint_on UNUSEDSIGNAL
  output wire em_tbl_ack;
  output wire [STAGING_W-1:0] em_tbl_rdata;
  output wire em_tbl_sbe;
  output wire em_tbl_dbe;
  input wire [CRC_W-1:0] kx_hash0_c1;
  input wire [CRC_W-1:0] kx_hash1_c1;
  input wire seq_xapply_c1;
  input wire seq_epoch_c1;
  input wire [XKEY_W-1:0] kx_xkey_c2;
  input wire [CRC_W-1:0] kx_hash0_c2;
  input wire [CRC_W-1:0] kx_hash1_c2;
  input wire seq_xapply_c2;
  input wire seq_epoch_c2;
  input wire seq_ad_rd_c5;
  input wire [AD_PTR_W-1:0] seq_ad_ptr_c5;
  input wire seq_ad_tern_c5;
  input wire seq_epoch_c5;
  input wire seq_ad_rd_c6;
  input wire [AD_PTR_W-1:0] seq_ad_ptr_c6;
  input wire seq_ad_tern_c6;
  input wire seq_epoch_c6;
  input wire [N_RMW-1:0] rmw_men;
  input wire [N_RMW-1:0] rmw_wen;
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker
  input wire [N_RMW*MU_AW-1:0] rmw_addr;
  // verilator lint_on UNUSEDSIGNAL
  input wire [N_RMW*MU_W-1:0] rmw_wdata;
  input wire [N_RMW-1:0] rmw_epoch;
  input wire [N_RMW-1:0] rmw_men_next;
  input wire [N_RMW-1:0] rmw_wen_next;
  input wire [N_RMW*MU_AW-1:0] rmw_addr_next;
  input wire [N_RMW-1:0] rmw_epoch_next;
  output wire em_xhit_c5;
  output wire em_xdbe_c5;
  output wire [INSTR_W-1:0] em_xinstr_c5;
  output wire [MU_EXT_W-1:0] em_xext_c5;
  output wire [N_WAY*MU_AW-1:0] em_way_addr_c4;
  output wire [MU_PAY_W-1:0] em_ad_c9;
  output wire em_ad_dbe_c9;
  output wire [N_RMW*MU_W-1:0] em_rmw_word;
  output wire [N_RMW-1:0] em_rmw_has_b0;
  output wire [N_RMW-1:0] em_rmw_has_b1;
  output wire [N_RMW*UNIT_W-1:0] em_rmw_unit_b0;
  output wire [N_RMW*UNIT_W-1:0] em_rmw_unit_b1;
  output wire em_sweep_done;
  output wire em_roles_diff;
  output wire [N_UNIT-1:0] em_mem_en;
  output wire [ERR_CNT_W-1:0] em_err_sbe;
  output wire [EM_GROUP_W-1:0] em_err_dbe;
  output wire [ERR_LOC_W-1:0] em_err_loc;
  output wire em_match_en;
  output wire em_ad_en;

  // program access and role decode
  wire [N_WAY*N_UNIT-1:0] em_ways_b0;
  wire [N_WAY*N_UNIT-1:0] em_ways_b1;
  wire [XKEY_W-1:0] em_kmask_b0;
  wire [XKEY_W-1:0] em_kmask_b1;
  wire [N_RMW*N_UNIT-1:0] em_rmw_units_b0;
  wire [N_RMW*N_UNIT-1:0] em_rmw_units_b1;
  wire [N_UNIT-1:0] em_rmw_role_act;
  wire [N_UNIT-1:0] em_ad_unit_c5;
  wire [N_UNIT-1:0] em_ad_unit_c6;

  kmap_em_prog u_prog (
      .gclk_cfg       (gclk_cfg),
      .rst_n          (rst_n),
      .csr_cfg_sel    (csr_cfg_sel),
      .prs_epoch      (prs_epoch),
      .csr_cfg_wr     (csr_cfg_wr),
      .csr_cfg_rd     (csr_cfg_rd),
      .csr_cfg_addr   (csr_cfg_addr),
      .csr_cfg_wdata  (csr_cfg_wdata),
      .csr_cfg_copy   (csr_cfg_copy),
      .em_cfg_rdata   (em_cfg_rdata),
      .em_cfg_hit     (em_cfg_hit),
      .em_cfg_en      (em_cfg_en),
      .seq_ad_rd_c5   (seq_ad_rd_c5),
      .seq_ad_tern_c5 (seq_ad_tern_c5),
      .seq_epoch_c5   (seq_epoch_c5),
      .em_ad_rank_c5  (seq_ad_ptr_c5[MU_AW+:AD_RANK_W]),
      .seq_ad_rd_c6   (seq_ad_rd_c6),
      .seq_ad_tern_c6 (seq_ad_tern_c6),
      .seq_epoch_c6   (seq_epoch_c6),
      .em_ad_rank_c6  (seq_ad_ptr_c6[MU_AW+:AD_RANK_W]),
      .em_roles_diff  (em_roles_diff),
      .em_ways_b0     (em_ways_b0),
      .em_ways_b1     (em_ways_b1),
      .em_kmask_b0    (em_kmask_b0),
      .em_kmask_b1    (em_kmask_b1),
      .em_rmw_units_b0(em_rmw_units_b0),
      .em_rmw_units_b1(em_rmw_units_b1),
      .em_rmw_has_b0  (em_rmw_has_b0),
      .em_rmw_has_b1  (em_rmw_has_b1),
      .em_rmw_unit_b0 (em_rmw_unit_b0),
      .em_rmw_unit_b1 (em_rmw_unit_b1),
      .em_rmw_role_act(em_rmw_role_act),
      .em_ad_unit_c5  (em_ad_unit_c5),
      .em_ad_unit_c6  (em_ad_unit_c6)
  );

  // initialization sweep, command acceptance and answer
  wire em_sweep_next;
  wire [MU_AW-1:0] em_sweep_addr_next;
  wire em_port_cmd_gclk;
  wire em_cmd_mine;
  wire em_cmd_go;
  wire em_cmd_wr;
  wire em_cmd_raw;
  wire [N_UNIT-1:0] em_cmd_unit;
  wire [MU_W-1:0] em_cmd_word;
  wire em_word_cmd;
  wire [MU_W-1:0] em_word;
  wire [MU_DATA_W-1:0] em_word_fixed;
  wire em_word_sbe;
  wire em_word_dbe;

  kmap_em_cmd u_cmd (
      .clk               (clk),
      .rst_n             (rst_n),
      .stg_id            (stg_id),
      .slot_phase        (slot_phase),
      .slot_hold         (slot_hold),
      .csr_tbl_req       (csr_tbl_req),
      .csr_tbl_tgt       (csr_tbl_tgt),
      .csr_tbl_op        (csr_tbl_op),
      .csr_tbl_stage     (csr_tbl_stage),
      .csr_tbl_unit      (csr_tbl_unit),
      .csr_tbl_wdata     (csr_tbl_wdata[MU_W-1:0]),
      .em_rmw_role_act   (em_rmw_role_act),
      .em_word           (em_word),
      .em_word_fixed     (em_word_fixed),
      .em_word_sbe       (em_word_sbe),
      .em_word_dbe       (em_word_dbe),
      .em_sweep_done     (em_sweep_done),
      .em_sweep_next     (em_sweep_next),
      .em_sweep_addr_next(em_sweep_addr_next),
      .em_port_cmd_gclk  (em_port_cmd_gclk),
      .em_cmd_mine       (em_cmd_mine),
      .em_cmd_go         (em_cmd_go),
      .em_cmd_wr         (em_cmd_wr),
      .em_cmd_raw        (em_cmd_raw),
      .em_cmd_unit       (em_cmd_unit),
      .em_cmd_word       (em_cmd_word),
      .em_word_cmd       (em_word_cmd),
      .em_tbl_ack        (em_tbl_ack),
      .em_tbl_rdata      (em_tbl_rdata),
      .em_tbl_sbe        (em_tbl_sbe),
      .em_tbl_dbe        (em_tbl_dbe)
  );

  // packet and command requests, read by the bound checkers
  // verilator lint_off UNUSEDSIGNAL
  wire [N_UNIT-1:0] em_cmd_port;
  wire [N_UNIT-1:0] em_way_units_c2;
  wire em_pkt_way;
  wire em_pkt_ad;
  wire [N_WAY*N_UNIT-1:0] em_ways_c2;
  wire [N_WAY*MU_AW-1:0] em_way_addr_c2;
  wire [N_RMW*N_UNIT-1:0] em_rmw_bind;
  // verilator lint_on UNUSEDSIGNAL

  assign em_cmd_port = em_cmd_unit & ~em_rmw_role_act;
  assign em_way_units_c2 = em_ways_c2[0+:N_UNIT] | em_ways_c2[N_UNIT+:N_UNIT] |
      em_ways_c2[2*N_UNIT+:N_UNIT] | em_ways_c2[3*N_UNIT+:N_UNIT];
  assign em_pkt_way = ~slot_phase & seq_xapply_c2;
  assign em_pkt_ad = ~slot_phase & seq_ad_rd_c6;

  // client accesses
  wire [N_RMW*N_UNIT-1:0] em_rmw_bind_next;
  wire [N_UNIT-1:0] em_rmw_req_next;
  wire [N_UNIT-1:0] em_rmw_wr_next;
  wire [N_UNIT*MU_W-1:0] em_word_q;

  kmap_em_client u_client (
      .gclk_match      (gclk_match),
      .rst_n           (rst_n),
      .slot_hold       (slot_hold),
      .rmw_men         (rmw_men),
      .rmw_wen         (rmw_wen),
      .rmw_epoch       (rmw_epoch),
      .rmw_men_next    (rmw_men_next),
      .rmw_wen_next    (rmw_wen_next),
      .rmw_epoch_next  (rmw_epoch_next),
      .em_rmw_units_b0 (em_rmw_units_b0),
      .em_rmw_units_b1 (em_rmw_units_b1),
      .em_word_q       (em_word_q),
      .em_rmw_bind     (em_rmw_bind),
      .em_rmw_bind_next(em_rmw_bind_next),
      .em_rmw_req_next (em_rmw_req_next),
      .em_rmw_wr_next  (em_rmw_wr_next),
      .em_rmw_word     (em_rmw_word)
  );

  // next-cycle packet reads of the units
  wire em_slot_end;
  wire [N_WAY*N_UNIT-1:0] em_ways_next;
  wire [N_WAY*MU_AW-1:0] em_way_addr_next;
  wire [N_UNIT-1:0] em_ad_unit_next;
  wire [MU_AW-1:0] em_ad_addr_next;

  assign em_slot_end = slot_phase & ~slot_hold;
  assign em_ad_unit_next = em_slot_end ? em_ad_unit_c5 : em_ad_unit_c6;
  assign em_ad_addr_next = em_slot_end ? seq_ad_ptr_c5[MU_AW-1:0] : seq_ad_ptr_c6[MU_AW-1:0];

  // memory units
  wire [N_UNIT-1:0] em_men;
  wire [N_UNIT-1:0] em_wen;
  wire [N_UNIT-1:0] em_rd_q;

  genvar unit_index;
  genvar way;
  genvar client;
  generate
    for (unit_index = 0; unit_index < N_UNIT; unit_index = unit_index + 1) begin : g_unit
      wire [N_WAY-1:0] ways;
      wire [N_RMW-1:0] bind_clients;

      for (way = 0; way < N_WAY; way = way + 1) begin : g_way_sel
        assign ways[way] = em_ways_next[N_UNIT*way+unit_index];
      end

      for (client = 0; client < N_RMW; client = client + 1) begin : g_bind_sel
        assign bind_clients[client] = em_rmw_bind_next[N_UNIT*client+unit_index];
      end

      kmap_em_mu u_mu (
          .clk               (clk),
          .gclk_match        (gclk_match),
          .gclk_cmd          (em_port_cmd_gclk),
          .rst_n             (rst_n),
          .slot_hold         (slot_hold),
          .slot_hold_next    (slot_hold_next),
          .em_sweep_next     (em_sweep_next),
          .em_sweep_addr_next(em_sweep_addr_next),
          .em_cmd_mine       (em_cmd_mine),
          .em_cmd_go         (em_cmd_go),
          .em_cmd_wr         (em_cmd_wr),
          .em_cmd_sel        (em_cmd_unit[unit_index]),
          .em_cmd_index      (csr_tbl_index[MU_AW-1:0]),
          .em_cmd_word       (em_cmd_word),
          .em_rmw_role_act   (em_rmw_role_act[unit_index]),
          .em_ways_next      (ways),
          .em_way_addr_next  (em_way_addr_next),
          .em_ad_unit_next   (em_ad_unit_next[unit_index]),
          .em_ad_addr_next   (em_ad_addr_next),
          .rmw_men_next      (rmw_men_next),
          .rmw_addr_next     (rmw_addr_next),
          .rmw_wdata         (rmw_wdata),
          .em_rmw_bind_next  (bind_clients),
          .em_rmw_req_next   (em_rmw_req_next[unit_index]),
          .em_rmw_wr_next    (em_rmw_wr_next[unit_index]),
          .mu_men            (em_men[unit_index]),
          .mu_wen            (em_wen[unit_index]),
          .mu_rd_q           (em_rd_q[unit_index]),
          .mu_word_q         (em_word_q[MU_W*unit_index+:MU_W])
      );
    end
  endgenerate

  assign em_mem_en = em_men;

  // way lookup, cycles 2 to 5
  wire em_look_c3;
  wire em_look_c4;
  wire [N_WAY*N_UNIT-1:0] em_ways_c4;
  wire [N_WAY-1:0] em_way_sbe_c4;
  wire [N_WAY-1:0] em_way_dbe_c4;

  kmap_em_way u_way (
      .gclk_match      (gclk_match),
      .rst_n           (rst_n),
      .slot_phase      (slot_phase),
      .slot_hold       (slot_hold),
      .kx_hash0_c1     (kx_hash0_c1),
      .kx_hash1_c1     (kx_hash1_c1),
      .seq_xapply_c1   (seq_xapply_c1),
      .seq_epoch_c1    (seq_epoch_c1),
      .kx_xkey_c2      (kx_xkey_c2),
      .kx_hash0_c2     (kx_hash0_c2),
      .kx_hash1_c2     (kx_hash1_c2),
      .seq_xapply_c2   (seq_xapply_c2),
      .seq_epoch_c2    (seq_epoch_c2),
      .em_ways_b0      (em_ways_b0),
      .em_ways_b1      (em_ways_b1),
      .em_kmask_b0     (em_kmask_b0),
      .em_kmask_b1     (em_kmask_b1),
      .em_word_q       (em_word_q),
      .em_ways_c2      (em_ways_c2),
      .em_way_addr_c2  (em_way_addr_c2),
      .em_ways_next    (em_ways_next),
      .em_way_addr_next(em_way_addr_next),
      .em_look_c3      (em_look_c3),
      .em_look_c4      (em_look_c4),
      .em_ways_c4      (em_ways_c4),
      .em_way_addr_c4  (em_way_addr_c4),
      .em_way_sbe_c4   (em_way_sbe_c4),
      .em_way_dbe_c4   (em_way_dbe_c4),
      .em_xhit_c5      (em_xhit_c5),
      .em_xdbe_c5      (em_xdbe_c5),
      .em_xinstr_c5    (em_xinstr_c5),
      .em_xext_c5      (em_xext_c5)
  );

  // action data, cycles 6 to 9, and the shared decoder
  wire [N_UNIT-1:0] em_ad_unit_c7;
  wire [N_UNIT-1:0] em_ad_unit_c8;
  wire [MU_AW-1:0] em_ad_addr_c8;
  wire [N_UNIT-1:0] em_word_sel;
  wire em_word_ad;
  wire em_ad_vld_c9;

  kmap_em_ad u_ad (
      .gclk_act     (gclk_act),
      .rst_n        (rst_n),
      .slot_phase   (slot_phase),
      .slot_hold    (slot_hold),
      .em_ad_unit_c6(em_ad_unit_c6),
      .em_ad_addr_c6(seq_ad_ptr_c6[MU_AW-1:0]),
      .em_cmd_unit  (em_cmd_unit),
      .em_word_q    (em_word_q),
      .em_ad_unit_c7(em_ad_unit_c7),
      .em_ad_unit_c8(em_ad_unit_c8),
      .em_ad_addr_c8(em_ad_addr_c8),
      .em_word_sel  (em_word_sel),
      .em_word      (em_word),
      .em_word_fixed(em_word_fixed),
      .em_word_sbe  (em_word_sbe),
      .em_word_dbe  (em_word_dbe),
      .em_word_ad   (em_word_ad),
      .em_ad_vld_c9 (em_ad_vld_c9),
      .em_ad_c9     (em_ad_c9),
      .em_ad_dbe_c9 (em_ad_dbe_c9)
  );

  // clock bank enables
  assign em_match_en = ~slot_hold & (
      (~slot_phase & (seq_xapply_c2 | em_look_c3 | em_look_c4 | em_xhit_c5 | em_xdbe_c5)) |
      (slot_phase & (em_look_c3 | em_look_c4)) | (|(em_men & ~em_wen)) | (|em_rd_q) |
      (|(rmw_men & ~rmw_wen)));
  assign em_ad_en = ~slot_hold & (slot_phase ? (|em_ad_unit_c7) | (|em_ad_unit_c8) :
      (|em_ad_unit_c6) | (|em_ad_unit_c7) | (|em_ad_unit_c8) | em_ad_vld_c9);

  // error reports
  kmap_em_err u_err (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_phase    (slot_phase),
      .slot_hold     (slot_hold),
      .em_cmd_index  (csr_tbl_index[MU_AW-1:0]),
      .em_cmd_raw    (em_cmd_raw),
      .em_word_cmd   (em_word_cmd),
      .em_word_ad    (em_word_ad),
      .em_word_sel   (em_word_sel),
      .em_word_sbe   (em_word_sbe),
      .em_word_dbe   (em_word_dbe),
      .em_ad_unit_c8 (em_ad_unit_c8),
      .em_ad_addr_c8 (em_ad_addr_c8),
      .em_ways_c4    (em_ways_c4),
      .em_way_addr_c4(em_way_addr_c4),
      .em_way_sbe_c4 (em_way_sbe_c4),
      .em_way_dbe_c4 (em_way_dbe_c4),
      .em_err_sbe    (em_err_sbe),
      .em_err_dbe    (em_err_dbe),
      .em_err_loc    (em_err_loc)
  );

endmodule
