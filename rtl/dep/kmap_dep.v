module kmap_dep (
    clk,
    rst_n,
    prs_epoch,
    csr_cfg_pass,
    dep_vld_i,
    dep_phv_i,
    dep_hv_i,
    dep_md_i,
    csr_cfg_sel,
    csr_cfg_prs_sel,
    csr_cfg_wr,
    csr_cfg_rd,
    csr_cfg_addr,
    csr_cfg_wdata,
    csr_cfg_copy,
    dep_cfg_rdata,
    dep_cfg_hit,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tuser,
    dep_hold_next,
    dep_pkt_out,
    dep_pkt_drop
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SUM_W = 16;
  localparam integer N_POS = OUT_MAX_BYTES;
  localparam integer HALF_W = N_POS * 4;
  localparam integer DATA_W = N_POS * 8;
  localparam integer N_VLD = LAT_DEP + 2;

  input wire clk;
  input wire rst_n;
  input wire prs_epoch;
  input wire csr_cfg_pass;
  input wire dep_vld_i;
  input wire [PHV_W-1:0] dep_phv_i;
  input wire [N_HDR-1:0] dep_hv_i;
  input wire [MD_W-1:0] dep_md_i;
  input wire csr_cfg_sel;
  input wire csr_cfg_prs_sel;
  input wire csr_cfg_wr;
  input wire csr_cfg_rd;
  input wire [CFG_AW-1:0] csr_cfg_addr;
  input wire [AXIL_DW-1:0] csr_cfg_wdata;
  input wire csr_cfg_copy;
  output wire [AXIL_DW-1:0] dep_cfg_rdata;
  output wire dep_cfg_hit;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [AXIS_W-1:0] m_axis_tdata;
  output wire [AXIS_KEEP_W-1:0] m_axis_tkeep;
  output wire m_axis_tlast;
  output wire [DSC_W-1:0] m_axis_tuser;
  output wire dep_hold_next;
  output wire dep_pkt_out;
  output wire dep_pkt_drop;

  // slot copies
  wire slot_phase;
  wire slot_hold;
  wire plan_slot_phase;
  wire plan_slot_hold;
  wire dsc_slot_phase;
  wire dsc_slot_hold;
  wire xbar_slot_phase;
  wire xbar_slot_hold;
  wire csum_slot_phase;
  wire csum_slot_hold;
  wire obuf_slot_phase;
  wire obuf_slot_hold;

  kmap_slot u_slot (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_hold_next(dep_hold_next),
      .slot_hold     (slot_hold),
      .slot_phase    (slot_phase)
  );

  kmap_slot u_slot_plan (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_hold_next(dep_hold_next),
      .slot_hold     (plan_slot_hold),
      .slot_phase    (plan_slot_phase)
  );

  kmap_slot u_slot_dsc (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_hold_next(dep_hold_next),
      .slot_hold     (dsc_slot_hold),
      .slot_phase    (dsc_slot_phase)
  );

  kmap_slot u_slot_xbar (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_hold_next(dep_hold_next),
      .slot_hold     (xbar_slot_hold),
      .slot_phase    (xbar_slot_phase)
  );

  kmap_slot u_slot_csum (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_hold_next(dep_hold_next),
      .slot_hold     (csum_slot_hold),
      .slot_phase    (csum_slot_phase)
  );

  kmap_slot u_slot_obuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_hold_next(dep_hold_next),
      .slot_hold     (obuf_slot_hold),
      .slot_phase    (obuf_slot_phase)
  );

  wire dep_load_even = ~slot_hold & ~slot_phase;
  wire dep_load_odd = ~slot_hold & slot_phase;

  // clock banks
  wire dep_cfg_en;
  wire [N_DEP_BANK-1:0] dep_bank_en;
  wire [N_DEP_BANK-1:0] dep_gclk;
  wire gclk_cfg;

  assign gclk_cfg = dep_gclk[DEP_BANK_CFG];

  // program registers
  wire dep_csum_b0;
  wire dep_csum_b1;
  wire [N_DEP_ORDER*DEP_SEL_W-1:0] dep_order_b0;
  wire [N_DEP_ORDER*DEP_SEL_W-1:0] dep_order_b1;
  wire [N_PASS*N_DEP_DSC*DEP_SEL_W-1:0] dep_dsc_b0;
  wire [N_PASS*N_DEP_DSC*DEP_SEL_W-1:0] dep_dsc_b1;
  wire [N_HDR*HLEN_W-1:0] dep_hlen_b0;
  wire [N_HDR*HLEN_W-1:0] dep_hlen_b1;
  wire [N_CONT*FM_W-1:0] dep_fmap_b0;
  wire [N_CONT*FM_W-1:0] dep_fmap_b1;

  kmap_dep_cfg u_cfg (
      .clk            (gclk_cfg),
      .rst_n          (rst_n),
      .prs_epoch      (prs_epoch),
      .csr_cfg_pass   (csr_cfg_pass),
      .csr_cfg_sel    (csr_cfg_sel),
      .csr_cfg_prs_sel(csr_cfg_prs_sel),
      .csr_cfg_wr     (csr_cfg_wr),
      .csr_cfg_rd     (csr_cfg_rd),
      .csr_cfg_addr   (csr_cfg_addr),
      .csr_cfg_wdata  (csr_cfg_wdata),
      .csr_cfg_copy   (csr_cfg_copy),
      .dep_cfg_rdata  (dep_cfg_rdata),
      .dep_cfg_hit    (dep_cfg_hit),
      .dep_cfg_en     (dep_cfg_en),
      .dep_csum_b0    (dep_csum_b0),
      .dep_csum_b1    (dep_csum_b1),
      .dep_order_b0   (dep_order_b0),
      .dep_order_b1   (dep_order_b1),
      .dep_dsc_b0     (dep_dsc_b0),
      .dep_dsc_b1     (dep_dsc_b1),
      .dep_hlen_b0    (dep_hlen_b0),
      .dep_hlen_b1    (dep_hlen_b1),
      .dep_fmap_b0    (dep_fmap_b0),
      .dep_fmap_b1    (dep_fmap_b1)
  );

  // valid chain
  reg  [N_VLD-1:1] dep_vld_q;
  wire [N_VLD-1:1] dep_vld_next = {dep_vld_q[N_VLD-2:1], dep_vld_i};
  wire             dep_vld_busy = dep_vld_i | (|dep_vld_q);

  // odd cycles load in the first half of the slot
  genvar v;
  generate
    for (v = 1; v < N_VLD; v = v + 1) begin : g_vld
      always @(posedge dep_gclk[DEP_BANK_VLD] or negedge rst_n) begin
        if (!rst_n) begin
          dep_vld_q[v] <= 1'b0;
        end else if (dep_vld_busy && ((v % 2 == 1) ? dep_load_even : dep_load_odd)) begin
          dep_vld_q[v] <= dep_vld_next[v];
        end
      end
    end
  endgenerate

  // vector carriage to the crossbar
  reg [PHV_W-1:0] dep_phv_c2;
  reg [PHV_W-1:0] dep_phv_c4;
  reg [PHV_W-1:0] dep_phv_c6;

  always @(posedge dep_gclk[DEP_BANK_C2]) begin
    if (dep_load_odd && dep_vld_q[1]) begin
      dep_phv_c2 <= dep_phv_i;
    end
  end

  always @(posedge dep_gclk[DEP_BANK_C4]) begin
    if (dep_load_odd && dep_vld_q[3]) begin
      dep_phv_c4 <= dep_phv_c2;
    end
  end

  always @(posedge dep_gclk[DEP_BANK_C6]) begin
    if (dep_load_odd && dep_vld_q[5]) begin
      dep_phv_c6 <= dep_phv_c4;
    end
  end

  // c0 to c4: emission plan
  wire [OUT_LEN_W-1:0] dep_total_c4;
  wire dep_epoch_c5;
  wire [N_POS*HDR_W-1:0] dep_byte_hdr_c5;
  wire [N_POS*HLEN_W-1:0] dep_byte_off_c5;
  wire [N_POS-1:0] dep_byte_vld_c5;
  wire [PHV_BYTES-1:0] dep_live_c5;
  wire dep_csum_en_c5;
  wire [POS_W-1:0] dep_ip_first_c5;
  wire [HLEN_W-1:0] dep_ip_len_c5;
  wire [SUM_W-1:0] dep_ip_sum_c5;

  kmap_dep_plan u_plan (
      .gclk_c1        (dep_gclk[DEP_BANK_C1]),
      .gclk_c2        (dep_gclk[DEP_BANK_C2]),
      .gclk_c3        (dep_gclk[DEP_BANK_C3]),
      .gclk_c4        (dep_gclk[DEP_BANK_C4]),
      .gclk_c5        (dep_gclk[DEP_BANK_C5]),
      .slot_phase     (plan_slot_phase),
      .slot_hold      (plan_slot_hold),
      .dep_vld_i      (dep_vld_i),
      .dep_hv_i       (dep_hv_i),
      .dep_md_i       (dep_md_i),
      .dep_vld_c1     (dep_vld_q[1]),
      .dep_vld_c2     (dep_vld_q[2]),
      .dep_vld_c3     (dep_vld_q[3]),
      .dep_vld_c4     (dep_vld_q[4]),
      .dep_fmap_b0    (dep_fmap_b0),
      .dep_fmap_b1    (dep_fmap_b1),
      .dep_hlen_b0    (dep_hlen_b0),
      .dep_hlen_b1    (dep_hlen_b1),
      .dep_order_b0   (dep_order_b0),
      .dep_order_b1   (dep_order_b1),
      .dep_csum_b0    (dep_csum_b0),
      .dep_csum_b1    (dep_csum_b1),
      .dep_total_c4   (dep_total_c4),
      .dep_epoch_c5   (dep_epoch_c5),
      .dep_byte_hdr_c5(dep_byte_hdr_c5),
      .dep_byte_off_c5(dep_byte_off_c5),
      .dep_byte_vld_c5(dep_byte_vld_c5),
      .dep_live_c5    (dep_live_c5),
      .dep_csum_en_c5 (dep_csum_en_c5),
      .dep_ip_first_c5(dep_ip_first_c5),
      .dep_ip_len_c5  (dep_ip_len_c5),
      .dep_ip_sum_c5  (dep_ip_sum_c5)
  );

  // c0 to c10: descriptor
  wire [ DSC_W-1:0] dep_dsc_c11;
  wire [BEAT_W-1:0] dep_last_c11;

  kmap_dep_dsc u_dsc (
      .gclk_c1     (dep_gclk[DEP_BANK_C1]),
      .gclk_c3     (dep_gclk[DEP_BANK_C3]),
      .gclk_c5     (dep_gclk[DEP_BANK_C5]),
      .gclk_c7     (dep_gclk[DEP_BANK_C7]),
      .gclk_c9     (dep_gclk[DEP_BANK_C9]),
      .gclk_c11    (dep_gclk[DEP_BANK_C11]),
      .slot_phase  (dsc_slot_phase),
      .slot_hold   (dsc_slot_hold),
      .dep_vld_i   (dep_vld_i),
      .dep_phv_i   (dep_phv_i),
      .dep_md_i    (dep_md_i),
      .dep_vld_c2  (dep_vld_q[2]),
      .dep_vld_c4  (dep_vld_q[4]),
      .dep_vld_c6  (dep_vld_q[6]),
      .dep_vld_c8  (dep_vld_q[8]),
      .dep_vld_c10 (dep_vld_q[10]),
      .dep_total_c4(dep_total_c4),
      .dep_dsc_b0  (dep_dsc_b0),
      .dep_dsc_b1  (dep_dsc_b1),
      .dep_dsc_c11 (dep_dsc_c11),
      .dep_last_c11(dep_last_c11)
  );

  // c5 to c7: byte crossbar
  wire [HALF_W-1:0] dep_xbar_lo_c7;
  wire [HALF_W-1:0] dep_xbar_hi_c8;

  kmap_dep_xbar u_xbar (
      .gclk_idx       (dep_gclk[DEP_BANK_IDX]),
      .gclk_c7        (dep_gclk[DEP_BANK_C7]),
      .gclk_c8        (dep_gclk[DEP_BANK_C8]),
      .slot_phase     (xbar_slot_phase),
      .slot_hold      (xbar_slot_hold),
      .dep_vld_c5     (dep_vld_q[5]),
      .dep_vld_c6     (dep_vld_q[6]),
      .dep_epoch_c5   (dep_epoch_c5),
      .dep_byte_hdr_c5(dep_byte_hdr_c5),
      .dep_byte_off_c5(dep_byte_off_c5),
      .dep_byte_vld_c5(dep_byte_vld_c5),
      .dep_live_c5    (dep_live_c5),
      .dep_fmap_b0    (dep_fmap_b0),
      .dep_fmap_b1    (dep_fmap_b1),
      .dep_phv_c6     (dep_phv_c6),
      .dep_xbar_lo_c7 (dep_xbar_lo_c7),
      .dep_xbar_hi_c8 (dep_xbar_hi_c8)
  );

  // c6 to c10: IPv4 checksum
  wire [DATA_W-1:0] dep_data_c11;

  kmap_dep_csum u_csum (
      .gclk_c7        (dep_gclk[DEP_BANK_C7]),
      .gclk_c8        (dep_gclk[DEP_BANK_C8]),
      .gclk_c9        (dep_gclk[DEP_BANK_C9]),
      .gclk_c10       (dep_gclk[DEP_BANK_C10]),
      .gclk_c11       (dep_gclk[DEP_BANK_C11]),
      .slot_phase     (csum_slot_phase),
      .slot_hold      (csum_slot_hold),
      .dep_vld_c6     (dep_vld_q[6]),
      .dep_vld_c7     (dep_vld_q[7]),
      .dep_vld_c8     (dep_vld_q[8]),
      .dep_vld_c9     (dep_vld_q[9]),
      .dep_vld_c10    (dep_vld_q[10]),
      .dep_csum_en_c5 (dep_csum_en_c5),
      .dep_ip_first_c5(dep_ip_first_c5),
      .dep_ip_len_c5  (dep_ip_len_c5),
      .dep_ip_sum_c5  (dep_ip_sum_c5),
      .dep_xbar_lo_c7 (dep_xbar_lo_c7),
      .dep_xbar_hi_c8 (dep_xbar_hi_c8),
      .dep_data_c11   (dep_data_c11)
  );

  // c11: output buffer
  wire [1:0] dep_buf_en;

  kmap_dep_obuf u_obuf (
      .clk          (clk),
      .gclk_buf0    (dep_gclk[DEP_BANK_BUF0]),
      .gclk_buf1    (dep_gclk[DEP_BANK_BUF1]),
      .rst_n        (rst_n),
      .slot_phase   (obuf_slot_phase),
      .slot_hold    (obuf_slot_hold),
      .dep_vld_c10  (dep_vld_q[10]),
      .dep_vld_c11  (dep_vld_q[11]),
      .dep_data_c11 (dep_data_c11),
      .dep_dsc_c11  (dep_dsc_c11),
      .dep_last_c11 (dep_last_c11),
      .dep_buf_en   (dep_buf_en),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .dep_hold_next(dep_hold_next),
      .dep_pkt_out  (dep_pkt_out),
      .dep_pkt_drop (dep_pkt_drop)
  );

  // Each gate opens only in the cycle of a header in which its registers load.
  // The buffer pointers and the hold stay on the free clock to follow
  // m_axis_tready.
  assign dep_bank_en[DEP_BANK_VLD]  = ~slot_hold & dep_vld_busy;
  assign dep_bank_en[DEP_BANK_C1]   = dep_load_even & dep_vld_i;
  assign dep_bank_en[DEP_BANK_C2]   = dep_load_odd & dep_vld_q[1];
  assign dep_bank_en[DEP_BANK_C3]   = dep_load_even & dep_vld_q[2];
  assign dep_bank_en[DEP_BANK_C4]   = dep_load_odd & dep_vld_q[3];
  assign dep_bank_en[DEP_BANK_C5]   = dep_load_even & dep_vld_q[4];
  assign dep_bank_en[DEP_BANK_C6]   = dep_load_odd & dep_vld_q[5];
  assign dep_bank_en[DEP_BANK_C7]   = dep_load_even & dep_vld_q[6];
  assign dep_bank_en[DEP_BANK_C8]   = dep_load_odd & (dep_vld_q[6] | dep_vld_q[7]);
  assign dep_bank_en[DEP_BANK_C9]   = dep_load_even & dep_vld_q[8];
  assign dep_bank_en[DEP_BANK_C10]  = dep_load_odd & dep_vld_q[9];
  assign dep_bank_en[DEP_BANK_C11]  = dep_load_even & dep_vld_q[10];
  assign dep_bank_en[DEP_BANK_IDX]  = ~slot_hold & dep_vld_q[5];
  assign dep_bank_en[DEP_BANK_BUF0] = dep_buf_en[0];
  assign dep_bank_en[DEP_BANK_BUF1] = dep_buf_en[1];
  assign dep_bank_en[DEP_BANK_CFG]  = dep_cfg_en;

  // without counters the gate unit gives no register answer
  // verilator lint_off PINCONNECTEMPTY
  kmap_pwr #(
      .BANKS   (N_DEP_BANK),
      .COUNTERS(0)
  ) u_pwr (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_cfg_sel      (1'b0),
      .csr_cfg_wr       (1'b0),
      .csr_cfg_rd       (1'b0),
      .csr_cfg_addr     ({CFG_AW{1'b0}}),
      .csr_cfg_wdata    ({AXIL_DW{1'b0}}),
      .pwr_cfg_rdata    (),
      .pwr_cfg_hit      (),
      .pwr_bank_en      (dep_bank_en),
      // the top has no scan test enable
      .pwr_test_en      (1'b0),
      .pwr_carriage_en  (1'b0),
      .pwr_carriage_gclk(),
      .pwr_gclk         (dep_gclk),
      .pwr_ev_slot      (1'b0),
      .pwr_ev_xlook     (1'b0),
      .pwr_ev_tlook     (1'b0),
      .pwr_ev_rmw       ({PWR_RMW_W{1'b0}}),
      .pwr_ev_memen     ({PWR_MEMEN_W{1'b0}})
  );
  // verilator lint_on PINCONNECTEMPTY

endmodule
