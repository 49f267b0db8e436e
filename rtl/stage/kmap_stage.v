module kmap_stage (
    clk,
    rst_n,
    stg_id,
    slot_hold_next,
    prs_epoch,
    stg_vld_i,
    stg_phv_i,
    stg_hv_i,
    stg_md_i,
    stg_vld_o,
    stg_phv_o,
    stg_hv_o,
    stg_md_o,
    csr_cfg_wr,
    csr_cfg_rd,
    csr_cfg_addr,
    csr_cfg_wdata,
    csr_cfg_copy,
    stg_cfg_rdata,
    stg_cfg_hit,
    csr_tbl_req,
    csr_tbl_tgt,
    csr_tbl_op,
    csr_tbl_view,
    csr_tbl_stage,
    csr_tbl_unit,
    csr_tbl_index,
    csr_tbl_wdata,
    stg_tbl_ack,
    stg_tbl_rdata,
    stg_tbl_sbe,
    stg_tbl_dbe,
    stg_sweep_done,
    stg_copy_busy,
    stg_roles_diff,
    stg_err_sbe,
    stg_err_dbe,
    stg_err_loc
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer CRC_W = 32;
  localparam integer INSTR_W = 5;
  localparam integer ERR_CNT_W = 4;
  localparam integer HV_W = 32;
  localparam integer EM_GROUP_W = 2;

  input wire clk;
  input wire rst_n;
  input wire [2:0] stg_id;
  input wire slot_hold_next;
  input wire prs_epoch;
  input wire stg_vld_i;
  input wire [PHV_W-1:0] stg_phv_i;
  input wire [HV_W-1:0] stg_hv_i;
  input wire [MD_W-1:0] stg_md_i;
  output wire stg_vld_o;
  output wire [PHV_W-1:0] stg_phv_o;
  output wire [HV_W-1:0] stg_hv_o;
  output wire [MD_W-1:0] stg_md_o;
  input wire csr_cfg_wr;
  input wire csr_cfg_rd;
  input wire [13:0] csr_cfg_addr;
  input wire [31:0] csr_cfg_wdata;
  input wire csr_cfg_copy;
  output wire [31:0] stg_cfg_rdata;
  output wire stg_cfg_hit;
  input wire csr_tbl_req;
  input wire [CMD_TGT_W-1:0] csr_tbl_tgt;
  input wire [CMD_OP_W-1:0] csr_tbl_op;
  input wire csr_tbl_view;
  input wire [2:0] csr_tbl_stage;
  input wire [2:0] csr_tbl_unit;
  input wire [CMD_INDEX_W-1:0] csr_tbl_index;
  input wire [STAGING_W-1:0] csr_tbl_wdata;
  output wire stg_tbl_ack;
  output wire [STAGING_W-1:0] stg_tbl_rdata;
  output wire stg_tbl_sbe;
  output wire stg_tbl_dbe;
  output wire stg_sweep_done;
  output wire stg_copy_busy;
  output wire stg_roles_diff;
  output wire [ERR_CNT_W-1:0] stg_err_sbe;
  output wire [ERR_DBE_W-1:0] stg_err_dbe;
  output wire [ERR_LOC_W-1:0] stg_err_loc;

  // unit answers
  wire [31:0] kx_cfg_rdata;
  wire kx_cfg_hit;
  wire [31:0] em_cfg_rdata;
  wire em_cfg_hit;
  wire [31:0] seq_cfg_rdata;
  wire seq_cfg_hit;
  wire [31:0] act_cfg_rdata;
  wire act_cfg_hit;
  wire em_tbl_ack;
  wire [STAGING_W-1:0] em_tbl_rdata;
  wire em_tbl_sbe;
  wire em_tbl_dbe;
  wire act_tbl_ack;
  wire [STAGING_W-1:0] act_tbl_rdata;
  wire act_tbl_sbe;
  wire act_tbl_dbe;

  // match path
  wire [XKEY_W-1:0] kx_xkey_c2;
  wire [CRC_W-1:0] kx_hash0_c2;
  wire [CRC_W-1:0] kx_hash1_c2;
  wire seq_xapply_c2;
  wire seq_epoch_c2;
  wire em_xhit_c5;
  wire em_xdbe_c5;
  wire [INSTR_W-1:0] em_xinstr_c5;
  wire [MU_EXT_W-1:0] em_xext_c5;

  // action path
  wire [INSTR_W-1:0] seq_instr_c5;
  wire seq_epoch_c5;
  wire [CTL_W-1:0] act_ctl_c5;
  wire seq_ad_rd_c6;
  wire [EXT_AD_W-1:0] seq_ad_ptr_c6;
  wire seq_epoch_c6;
  wire seq_ins_rd_c6;
  wire [INSTR_W-1:0] seq_instr_c6;
  wire [MU_PAY_W-1:0] em_ad_c9;
  wire em_ad_dbe_c9;

  // carriage and resolved action
  wire seq_vld_c8;
  wire [PHV_W-1:0] seq_phv_c8;
  wire [HV_W-1:0] seq_hv_c8;
  wire [MD_W-1:0] seq_md_c8;
  wire seq_run_c8;
  wire seq_hit_c8;
  wire [CTL_NTBL_W-1:0] seq_ntbl_c8;
  wire [INS_W-1:0] seq_def_instr_c8;
  wire [MU_PAY_W-1:0] seq_def_ad_c8;
  wire [CTL_NTBL_W-1:0] seq_def_ntbl_c8;

  // status
  wire em_sweep_done;
  wire em_roles_diff;
  wire [N_UNIT-1:0] em_mem_en;
  wire [ERR_CNT_W-1:0] em_err_sbe;
  wire [EM_GROUP_W-1:0] em_err_dbe;
  wire [ERR_LOC_W-1:0] em_err_loc;
  wire act_sweep_done;
  wire act_copy_busy;
  wire act_mem_en;
  wire act_err_sbe;
  wire act_err_dbe;
  wire [ERR_LOC_W-1:0] act_err_loc;
  reg stg_act_sbe_q;
  reg stg_act_dbe_q;
  reg [ERR_LOC_W-1:0] stg_act_loc_q;

  // memory enables seen by verification
  // verilator lint_off UNUSEDSIGNAL
  // read only by the bound checkers and the testbench
  wire [N_UNIT:0] stg_mem_en;
  // verilator lint_on UNUSEDSIGNAL

  // slot copies, one per unit, the memory units use the stage copy
  wire slot_phase;
  wire slot_hold;
  wire kx_slot_phase;
  wire kx_slot_hold;
  wire seq_slot_phase;
  wire seq_slot_hold;
  wire act_slot_phase;
  wire act_slot_hold;

  kmap_slot u_slot (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_hold_next(slot_hold_next),
      .slot_hold     (slot_hold),
      .slot_phase    (slot_phase)
  );

  kmap_slot u_slot_kx (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_hold_next(slot_hold_next),
      .slot_hold     (kx_slot_hold),
      .slot_phase    (kx_slot_phase)
  );

  kmap_slot u_slot_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_hold_next(slot_hold_next),
      .slot_hold     (seq_slot_hold),
      .slot_phase    (seq_slot_phase)
  );

  kmap_slot u_slot_act (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_hold_next(slot_hold_next),
      .slot_hold     (act_slot_hold),
      .slot_phase    (act_slot_phase)
  );

  kmap_kx u_kx (
      .clk          (clk),
      .rst_n        (rst_n),
      .stg_id       (stg_id),
      .slot_phase   (kx_slot_phase),
      .slot_hold    (kx_slot_hold),
      .prs_epoch    (prs_epoch),
      .csr_cfg_wr   (csr_cfg_wr),
      .csr_cfg_rd   (csr_cfg_rd),
      .csr_cfg_addr (csr_cfg_addr),
      .csr_cfg_wdata(csr_cfg_wdata),
      .csr_cfg_copy (csr_cfg_copy),
      .kx_cfg_rdata (kx_cfg_rdata),
      .kx_cfg_hit   (kx_cfg_hit),
      .stg_vld_i    (stg_vld_i),
      .stg_phv_i    (stg_phv_i),
      .stg_md_i     (stg_md_i),
      .kx_xkey_c2   (kx_xkey_c2),
      .kx_hash0_c2  (kx_hash0_c2),
      .kx_hash1_c2  (kx_hash1_c2)
  );

  kmap_em u_em (
      .clk          (clk),
      .rst_n        (rst_n),
      .stg_id       (stg_id),
      .slot_phase   (slot_phase),
      .slot_hold    (slot_hold),
      .prs_epoch    (prs_epoch),
      .csr_cfg_wr   (csr_cfg_wr),
      .csr_cfg_rd   (csr_cfg_rd),
      .csr_cfg_addr (csr_cfg_addr),
      .csr_cfg_wdata(csr_cfg_wdata),
      .csr_cfg_copy (csr_cfg_copy),
      .em_cfg_rdata (em_cfg_rdata),
      .em_cfg_hit   (em_cfg_hit),
      .csr_tbl_req  (csr_tbl_req),
      .csr_tbl_tgt  (csr_tbl_tgt),
      .csr_tbl_op   (csr_tbl_op),
      .csr_tbl_view (csr_tbl_view),
      .csr_tbl_stage(csr_tbl_stage),
      .csr_tbl_unit (csr_tbl_unit),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .em_tbl_ack   (em_tbl_ack),
      .em_tbl_rdata (em_tbl_rdata),
      .em_tbl_sbe   (em_tbl_sbe),
      .em_tbl_dbe   (em_tbl_dbe),
      .kx_xkey_c2   (kx_xkey_c2),
      .kx_hash0_c2  (kx_hash0_c2),
      .kx_hash1_c2  (kx_hash1_c2),
      .seq_xapply_c2(seq_xapply_c2),
      .seq_epoch_c2 (seq_epoch_c2),
      .seq_ad_rd_c6 (seq_ad_rd_c6),
      .seq_ad_ptr_c6(seq_ad_ptr_c6),
      .seq_epoch_c6 (seq_epoch_c6),
      .em_xhit_c5   (em_xhit_c5),
      .em_xdbe_c5   (em_xdbe_c5),
      .em_xinstr_c5 (em_xinstr_c5),
      .em_xext_c5   (em_xext_c5),
      .em_ad_c9     (em_ad_c9),
      .em_ad_dbe_c9 (em_ad_dbe_c9),
      .em_sweep_done(em_sweep_done),
      .em_roles_diff(em_roles_diff),
      .em_mem_en    (em_mem_en),
      .em_err_sbe   (em_err_sbe),
      .em_err_dbe   (em_err_dbe),
      .em_err_loc   (em_err_loc)
  );

  kmap_seq u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .stg_id          (stg_id),
      .slot_phase      (seq_slot_phase),
      .slot_hold       (seq_slot_hold),
      .prs_epoch       (prs_epoch),
      .csr_cfg_wr      (csr_cfg_wr),
      .csr_cfg_rd      (csr_cfg_rd),
      .csr_cfg_addr    (csr_cfg_addr),
      .csr_cfg_wdata   (csr_cfg_wdata),
      .csr_cfg_copy    (csr_cfg_copy),
      .seq_cfg_rdata   (seq_cfg_rdata),
      .seq_cfg_hit     (seq_cfg_hit),
      .stg_vld_i       (stg_vld_i),
      .stg_phv_i       (stg_phv_i),
      .stg_hv_i        (stg_hv_i),
      .stg_md_i        (stg_md_i),
      .seq_xapply_c2   (seq_xapply_c2),
      .seq_epoch_c2    (seq_epoch_c2),
      .em_xhit_c5      (em_xhit_c5),
      .em_xdbe_c5      (em_xdbe_c5),
      .em_xinstr_c5    (em_xinstr_c5),
      .em_xext_c5      (em_xext_c5),
      .seq_instr_c5    (seq_instr_c5),
      .seq_epoch_c5    (seq_epoch_c5),
      .act_ctl_c5      (act_ctl_c5),
      .seq_ad_rd_c6    (seq_ad_rd_c6),
      .seq_ad_ptr_c6   (seq_ad_ptr_c6),
      .seq_epoch_c6    (seq_epoch_c6),
      .seq_ins_rd_c6   (seq_ins_rd_c6),
      .seq_instr_c6    (seq_instr_c6),
      .seq_vld_c8      (seq_vld_c8),
      .seq_phv_c8      (seq_phv_c8),
      .seq_hv_c8       (seq_hv_c8),
      .seq_md_c8       (seq_md_c8),
      .seq_run_c8      (seq_run_c8),
      .seq_hit_c8      (seq_hit_c8),
      .seq_ntbl_c8     (seq_ntbl_c8),
      .seq_def_instr_c8(seq_def_instr_c8),
      .seq_def_ad_c8   (seq_def_ad_c8),
      .seq_def_ntbl_c8 (seq_def_ntbl_c8)
  );

  kmap_act u_act (
      .clk             (clk),
      .rst_n           (rst_n),
      .stg_id          (stg_id),
      .slot_phase      (act_slot_phase),
      .slot_hold       (act_slot_hold),
      .prs_epoch       (prs_epoch),
      .csr_cfg_wr      (csr_cfg_wr),
      .csr_cfg_rd      (csr_cfg_rd),
      .csr_cfg_addr    (csr_cfg_addr),
      .csr_cfg_wdata   (csr_cfg_wdata),
      .csr_cfg_copy    (csr_cfg_copy),
      .act_cfg_rdata   (act_cfg_rdata),
      .act_cfg_hit     (act_cfg_hit),
      .csr_tbl_req     (csr_tbl_req),
      .csr_tbl_tgt     (csr_tbl_tgt),
      .csr_tbl_op      (csr_tbl_op),
      .csr_tbl_view    (csr_tbl_view),
      .csr_tbl_stage   (csr_tbl_stage),
      .csr_tbl_unit    (csr_tbl_unit),
      .csr_tbl_index   (csr_tbl_index),
      .csr_tbl_wdata   (csr_tbl_wdata),
      .act_tbl_ack     (act_tbl_ack),
      .act_tbl_rdata   (act_tbl_rdata),
      .act_tbl_sbe     (act_tbl_sbe),
      .act_tbl_dbe     (act_tbl_dbe),
      .act_sweep_done  (act_sweep_done),
      .act_copy_busy   (act_copy_busy),
      .seq_instr_c5    (seq_instr_c5),
      .seq_epoch_c5    (seq_epoch_c5),
      .act_ctl_c5      (act_ctl_c5),
      .seq_ins_rd_c6   (seq_ins_rd_c6),
      .seq_instr_c6    (seq_instr_c6),
      .seq_epoch_c6    (seq_epoch_c6),
      .seq_vld_c8      (seq_vld_c8),
      .seq_phv_c8      (seq_phv_c8),
      .seq_hv_c8       (seq_hv_c8),
      .seq_md_c8       (seq_md_c8),
      .seq_run_c8      (seq_run_c8),
      .seq_hit_c8      (seq_hit_c8),
      .seq_ntbl_c8     (seq_ntbl_c8),
      .seq_def_instr_c8(seq_def_instr_c8),
      .seq_def_ad_c8   (seq_def_ad_c8),
      .seq_def_ntbl_c8 (seq_def_ntbl_c8),
      .em_ad_c9        (em_ad_c9),
      .em_ad_dbe_c9    (em_ad_dbe_c9),
      .act_vld_o       (stg_vld_o),
      .act_phv_o       (stg_phv_o),
      .act_hv_o        (stg_hv_o),
      .act_md_o        (stg_md_o),
      .act_mem_en      (act_mem_en),
      .act_err_sbe     (act_err_sbe),
      .act_err_dbe     (act_err_dbe),
      .act_err_loc     (act_err_loc)
  );

  // answers to the control plane
  assign stg_cfg_rdata = kx_cfg_rdata | em_cfg_rdata | seq_cfg_rdata | act_cfg_rdata;
  assign stg_cfg_hit = kx_cfg_hit | em_cfg_hit | seq_cfg_hit | act_cfg_hit;
  assign stg_tbl_ack = em_tbl_ack | act_tbl_ack;
  assign stg_tbl_rdata = em_tbl_rdata | act_tbl_rdata;
  assign stg_tbl_sbe = em_tbl_sbe | act_tbl_sbe;
  assign stg_tbl_dbe = em_tbl_dbe | act_tbl_dbe;

  // status and errors, the memory units log ahead of the instruction memory
  assign stg_sweep_done = em_sweep_done & act_sweep_done;
  assign stg_copy_busy = act_copy_busy;
  assign stg_roles_diff = em_roles_diff;
  assign stg_mem_en = {act_mem_en, em_mem_en};

  // the instruction memory reports one cycle ahead of the memory units
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_act_sbe_q <= 1'b0;
      stg_act_dbe_q <= 1'b0;
      stg_act_loc_q <= {ERR_LOC_W{1'b0}};
    end else begin
      stg_act_sbe_q <= act_err_sbe;
      stg_act_dbe_q <= act_err_dbe;
      stg_act_loc_q <= act_err_loc;
    end
  end

  // a header's action data and instruction words count as one lookup
  assign stg_err_sbe = em_err_sbe + {{(ERR_CNT_W - 1) {1'b0}}, stg_act_sbe_q};
  assign stg_err_dbe = {{(ERR_DBE_W - 1) {1'b0}}, em_err_dbe[0]} +
      {{(ERR_DBE_W - 1) {1'b0}}, em_err_dbe[1] | stg_act_dbe_q};
  assign stg_err_loc = (|em_err_dbe) ? em_err_loc : stg_act_loc_q;

endmodule
