module kmap_dep_cfg (
    clk,
    rst_n,
    prs_epoch,
    csr_cfg_pass,
    csr_cfg_sel,
    csr_cfg_prs_sel,
    csr_cfg_wr,
    csr_cfg_rd,
    csr_cfg_addr,
    csr_cfg_wdata,
    csr_cfg_copy,
    dep_cfg_rdata,
    dep_cfg_hit,
    dep_cfg_en,
    dep_csum_b0,
    dep_csum_b1,
    dep_order_b0,
    dep_order_b1,
    dep_dsc_b0,
    dep_dsc_b1,
    dep_hlen_b0,
    dep_hlen_b1,
    dep_fmap_b0,
    dep_fmap_b1
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer OFF_W = 9;
  localparam integer ORDER_WORDS = N_DEP_ORDER / 4;
  localparam integer ORDER_IDX_W = 3;
  localparam integer DSC_IDX_W = 3;
  localparam integer HLENS_W = N_HDR * HLEN_W;
  localparam integer FMAP_W = N_CONT * FM_W;
  localparam integer MAP_W = HLENS_W + FMAP_W;
  localparam integer DSC_BANK_W = N_DEP_DSC * DEP_SEL_W;

  // bank word layout, the descriptor selects in a bank of their own per pass
  localparam integer REG_CSUM = 0;
  localparam integer REG_ORDER_LO = 1;
  localparam integer REG_W = REG_ORDER_LO + N_DEP_ORDER * DEP_SEL_W;

  // word addresses inside the region
  localparam integer VIEW_ABIT = VIEW_BIT - 2;
  localparam [OFF_W-1:0] W_CTRL = DEP_CTRL[10:2];
  localparam [OFF_W-1:0] W_ORDER = DEP_ORDER[10:2];
  localparam [OFF_W-1:0] W_ORDER_END = W_ORDER + ORDER_WORDS[OFF_W-1:0];
  localparam [OFF_W-1:0] W_DSC = DEP_DSC_PORT[10:2];
  localparam [OFF_W-1:0] W_DSC_END = W_DSC + N_DEP_DSC[OFF_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire prs_epoch;
  input wire csr_cfg_pass;
  input wire csr_cfg_sel;
  input wire csr_cfg_prs_sel;
  input wire csr_cfg_wr;
  input wire csr_cfg_rd;
  input wire [CFG_AW-1:0] csr_cfg_addr;
  // verilator lint_off UNUSEDSIGNAL
  // bits between the byte fields are not stored
  input wire [AXIL_DW-1:0] csr_cfg_wdata;
  // verilator lint_on UNUSEDSIGNAL
  input wire csr_cfg_copy;
  output wire [AXIL_DW-1:0] dep_cfg_rdata;
  output wire dep_cfg_hit;
  output wire dep_cfg_en;
  output wire dep_csum_b0;
  output wire dep_csum_b1;
  output wire [N_DEP_ORDER*DEP_SEL_W-1:0] dep_order_b0;
  output wire [N_DEP_ORDER*DEP_SEL_W-1:0] dep_order_b1;
  output wire [N_PASS*DSC_BANK_W-1:0] dep_dsc_b0;
  output wire [N_PASS*DSC_BANK_W-1:0] dep_dsc_b1;
  output wire [HLENS_W-1:0] dep_hlen_b0;
  output wire [HLENS_W-1:0] dep_hlen_b1;
  output wire [FMAP_W-1:0] dep_fmap_b0;
  output wire [FMAP_W-1:0] dep_fmap_b1;

  wire [OFF_W-1:0] dep_cfg_off;
  wire dep_cfg_is_ctrl;
  wire dep_cfg_is_order;
  wire dep_cfg_is_dsc;
  wire dep_cfg_is_reg;
  wire [ORDER_IDX_W-1:0] dep_cfg_order_idx;
  wire [DSC_IDX_W-1:0] dep_cfg_dsc_idx;
  wire [ORDER_WORDS*AXIL_DW-1:0] dep_cfg_order_words;
  wire [N_DEP_DSC*AXIL_DW-1:0] dep_cfg_dsc_words;
  wire [REG_W-1:0] dep_cfg_word;
  wire [REG_W-1:0] dep_cfg_shadow_word;
  wire [REG_W-1:0] dep_cfg_word_next;
  wire [REG_W-1:0] dep_cfg_b0_q;
  wire [REG_W-1:0] dep_cfg_b1_q;
  wire [DSC_BANK_W-1:0] dep_dsc_word;
  wire [DSC_BANK_W-1:0] dep_dsc_shadow_word;
  wire [DSC_BANK_W-1:0] dep_dsc_word_next;
  wire dep_cfg_own_en;
  wire dep_dsc_en;
  wire [AXIL_DW-1:0] dep_reg_rdata;
  wire [AXIL_DW-1:0] dep_dsc_rdata;
  wire dep_reg_hit;
  wire dep_dsc_hit;
  reg [AXIL_DW-1:0] dep_cfg_read;

  // address decode
  assign dep_cfg_off = csr_cfg_addr[OFF_W-1:0];
  assign dep_cfg_is_ctrl = (dep_cfg_off == W_CTRL);
  assign dep_cfg_is_order = (dep_cfg_off >= W_ORDER) && (dep_cfg_off < W_ORDER_END);
  assign dep_cfg_is_dsc = (dep_cfg_off >= W_DSC) && (dep_cfg_off < W_DSC_END);
  assign dep_cfg_is_reg = dep_cfg_is_ctrl | dep_cfg_is_order;
  assign dep_cfg_order_idx = dep_cfg_off[ORDER_IDX_W-1:0] - W_ORDER[ORDER_IDX_W-1:0];
  assign dep_cfg_dsc_idx = dep_cfg_off[DSC_IDX_W-1:0] - W_DSC[DSC_IDX_W-1:0];

  // checksum enable
  assign dep_cfg_word_next[REG_CSUM] = dep_cfg_is_ctrl ? csr_cfg_wdata[0] :
      dep_cfg_shadow_word[REG_CSUM];

  genvar w;
  genvar j;
  genvar k;

  // deparse order
  generate
    for (w = 0; w < ORDER_WORDS; w = w + 1) begin : g_order
      localparam [ORDER_IDX_W-1:0] IDX = w;
      wire hit = dep_cfg_is_order & (dep_cfg_order_idx == IDX);

      for (j = 0; j < 4; j = j + 1) begin : g_slot
        localparam integer LO = REG_ORDER_LO + (4 * w + j) * DEP_SEL_W;
        wire [DEP_SEL_W-1:0] rd_sel = dep_cfg_word[LO+:DEP_SEL_W];

        assign dep_cfg_word_next[LO+:DEP_SEL_W] = hit ?
            {csr_cfg_wdata[8*j+DSEL_EN], csr_cfg_wdata[8*j+:DSEL_IDX_W]} :
            dep_cfg_shadow_word[LO+:DEP_SEL_W];
        assign dep_cfg_order_words[w*AXIL_DW+8*j+:8] = {
          rd_sel[DEP_SEL_EN], {(DSEL_EN - DSEL_IDX_W) {1'b0}}, rd_sel[DSEL_IDX_W-1:0]
        };
      end
    end
  endgenerate

  // descriptor field selects
  generate
    for (k = 0; k < N_DEP_DSC; k = k + 1) begin : g_dsc
      localparam [DSC_IDX_W-1:0] IDX = k;
      localparam integer LO = k * DEP_SEL_W;
      wire hit = dep_cfg_is_dsc & (dep_cfg_dsc_idx == IDX);
      wire [DEP_SEL_W-1:0] rd_sel = dep_dsc_word[LO+:DEP_SEL_W];

      assign dep_dsc_word_next[LO+:DEP_SEL_W] = hit ?
          {csr_cfg_wdata[DSEL_EN], csr_cfg_wdata[DSEL_IDX_W-1:0]} :
          dep_dsc_shadow_word[LO+:DEP_SEL_W];
      assign dep_cfg_dsc_words[k*AXIL_DW+:AXIL_DW] = {
        {AXIL_DW - DSEL_EN - 1{1'b0}},
        rd_sel[DEP_SEL_EN],
        {(DSEL_EN - DSEL_IDX_W) {1'b0}},
        rd_sel[DSEL_IDX_W-1:0]
      };
    end
  endgenerate

  // read mux
  always @(*) begin
    dep_cfg_read = {AXIL_DW{1'b0}};
    if (dep_cfg_is_ctrl) begin
      dep_cfg_read[0] = dep_cfg_word[REG_CSUM];
    end else if (dep_cfg_is_order) begin
      dep_cfg_read = dep_cfg_order_words[dep_cfg_order_idx*AXIL_DW+:AXIL_DW];
    end else if (dep_cfg_is_dsc) begin
      dep_cfg_read = dep_cfg_dsc_words[dep_cfg_dsc_idx*AXIL_DW+:AXIL_DW];
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  kmap_prog_bank #(
      .WORD_W(REG_W)
  ) u_bank (
      .gclk_cfg        (clk),
      .rst_n           (rst_n),
      .prs_epoch       (prs_epoch),
      .csr_cfg_sel     (csr_cfg_sel),
      .csr_cfg_wr      (csr_cfg_wr),
      .csr_cfg_rd      (csr_cfg_rd),
      .csr_cfg_copy    (csr_cfg_copy),
      .bank_view       (csr_cfg_addr[VIEW_ABIT]),
      .bank_pass       (1'b0),
      .bank_field      (dep_cfg_is_reg),
      .bank_known      (dep_cfg_is_reg),
      .bank_word_next  (dep_cfg_word_next),
      .bank_value      (dep_cfg_read),
      .bank_cfg_word   (dep_cfg_word),
      .bank_shadow_word(dep_cfg_shadow_word),
      .bank_active_word(),
      .bank_load_word  (),
      .bank0_q         (dep_cfg_b0_q),
      .bank1_q         (dep_cfg_b1_q),
      .bank_rdata      (dep_reg_rdata),
      .bank_hit        (dep_reg_hit),
      .bank_shadow_en  (),
      .bank_cfg_en     (dep_cfg_own_en)
  );

  kmap_prog_bank #(
      .WORD_W(DSC_BANK_W),
      .PASSES(N_PASS)
  ) u_dsc_bank (
      .gclk_cfg        (clk),
      .rst_n           (rst_n),
      .prs_epoch       (prs_epoch),
      .csr_cfg_sel     (csr_cfg_sel),
      .csr_cfg_wr      (csr_cfg_wr),
      .csr_cfg_rd      (csr_cfg_rd),
      .csr_cfg_copy    (csr_cfg_copy),
      .bank_view       (csr_cfg_addr[VIEW_ABIT]),
      .bank_pass       (csr_cfg_pass),
      .bank_field      (dep_cfg_is_dsc),
      .bank_known      (dep_cfg_is_dsc),
      .bank_word_next  (dep_dsc_word_next),
      .bank_value      (dep_cfg_read),
      .bank_cfg_word   (dep_dsc_word),
      .bank_shadow_word(dep_dsc_shadow_word),
      .bank_active_word(),
      .bank_load_word  (),
      .bank0_q         (dep_dsc_b0),
      .bank1_q         (dep_dsc_b1),
      .bank_rdata      (dep_dsc_rdata),
      .bank_hit        (dep_dsc_hit),
      .bank_shadow_en  (),
      .bank_cfg_en     (dep_dsc_en)
  );
  // verilator lint_on PINCONNECTEMPTY

  // each bank answers only for its own addresses
  assign dep_cfg_rdata = dep_reg_rdata | dep_dsc_rdata;
  assign dep_cfg_hit   = dep_reg_hit | dep_dsc_hit;
  assign dep_csum_b0   = dep_cfg_b0_q[REG_CSUM];
  assign dep_csum_b1   = dep_cfg_b1_q[REG_CSUM];
  assign dep_order_b0  = dep_cfg_b0_q[REG_ORDER_LO+:N_DEP_ORDER*DEP_SEL_W];
  assign dep_order_b1  = dep_cfg_b1_q[REG_ORDER_LO+:N_DEP_ORDER*DEP_SEL_W];

  // Copy of the parser's header lengths and field map, loaded by the parser
  // region's writes and the program copy in the same cycle as the parser's
  // own. It gives no answer, so reads are kept off its clock enable.
  wire [MAP_W-1:0] dep_map_word;
  wire [MAP_W-1:0] dep_map_shadow_word;
  wire [MAP_W-1:0] dep_map_word_next;
  wire [MAP_W-1:0] dep_map_b0_q;
  wire [MAP_W-1:0] dep_map_b1_q;
  wire dep_map_field;
  wire dep_map_en;

  // verilator lint_off PINCONNECTEMPTY
  kmap_prs_map u_map (
      .csr_cfg_addr   (csr_cfg_addr),
      .csr_cfg_wdata  (csr_cfg_wdata),
      .map_shadow_word(dep_map_shadow_word),
      .map_cfg_word   (dep_map_word),
      .map_word_next  (dep_map_word_next),
      .map_read       (),
      .map_field      (dep_map_field)
  );

  kmap_prog_bank #(
      .WORD_W(MAP_W)
  ) u_map_bank (
      .gclk_cfg        (clk),
      .rst_n           (rst_n),
      .prs_epoch       (prs_epoch),
      .csr_cfg_sel     (csr_cfg_prs_sel),
      .csr_cfg_wr      (csr_cfg_wr),
      .csr_cfg_rd      (1'b0),
      .csr_cfg_copy    (csr_cfg_copy),
      .bank_view       (csr_cfg_addr[VIEW_ABIT]),
      .bank_pass       (1'b0),
      .bank_field      (dep_map_field),
      .bank_known      (1'b0),
      .bank_word_next  (dep_map_word_next),
      .bank_value      ({AXIL_DW{1'b0}}),
      .bank_cfg_word   (dep_map_word),
      .bank_shadow_word(dep_map_shadow_word),
      .bank_active_word(),
      .bank_load_word  (),
      .bank0_q         (dep_map_b0_q),
      .bank1_q         (dep_map_b1_q),
      .bank_rdata      (),
      .bank_hit        (),
      .bank_shadow_en  (),
      .bank_cfg_en     (dep_map_en)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign dep_hlen_b0 = dep_map_b0_q[0+:HLENS_W];
  assign dep_hlen_b1 = dep_map_b1_q[0+:HLENS_W];
  assign dep_fmap_b0 = dep_map_b0_q[HLENS_W+:FMAP_W];
  assign dep_fmap_b1 = dep_map_b1_q[HLENS_W+:FMAP_W];

  // program bank enable
  assign dep_cfg_en  = dep_cfg_own_en | dep_dsc_en | dep_map_en;

endmodule
