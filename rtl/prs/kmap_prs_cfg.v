module kmap_prs_cfg (
    clk,
    rst_n,
    prs_epoch,
    csr_cfg_pass,
    csr_cfg_sel,
    csr_cfg_wr,
    csr_cfg_rd,
    csr_cfg_addr,
    csr_cfg_wdata,
    csr_cfg_copy,
    prs_cfg_rdata,
    prs_cfg_hit,
    prs_cfg_en,
    prs_start_b0,
    prs_start_b1,
    prs_pace_b0,
    prs_pace_b1,
    prs_ipv4_b0,
    prs_ipv4_b1,
    prs_hlen_b0,
    prs_hlen_b1,
    prs_fmap_b0,
    prs_fmap_b1
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer OFF_W = 9;
  localparam integer HLENS_W = N_HDR * HLEN_W;
  localparam integer FMAP_W = N_CONT * FM_W;

  // per-pass bank word
  localparam integer REG_START_LO = 0;
  localparam integer REG_PACE_LO = REG_START_LO + START_W;
  localparam integer PASS_W = REG_PACE_LO + PACE_W;

  // shared bank word, the field map decode takes the top part
  localparam integer REG_IPV4_LO = 0;
  localparam integer REG_HLEN_LO = REG_IPV4_LO + N_HDR;
  localparam integer REG_FMAP_LO = REG_HLEN_LO + HLENS_W;
  localparam integer REG_W = REG_FMAP_LO + FMAP_W;
  localparam integer MAP_W = HLENS_W + FMAP_W;

  // word addresses inside the region
  localparam integer VIEW_ABIT = VIEW_BIT - 2;
  localparam [OFF_W-1:0] W_START = PRS_START[10:2];
  localparam [OFF_W-1:0] W_PACE = PRS_PACE[10:2];
  localparam [OFF_W-1:0] W_IPV4 = PRS_IPV4[10:2];

  input wire clk;
  input wire rst_n;
  input wire prs_epoch;
  input wire csr_cfg_pass;

  input wire csr_cfg_sel;
  input wire csr_cfg_wr;
  input wire csr_cfg_rd;
  input wire [CFG_AW-1:0] csr_cfg_addr;
  input wire [AXIL_DW-1:0] csr_cfg_wdata;
  input wire csr_cfg_copy;
  output wire [AXIL_DW-1:0] prs_cfg_rdata;
  output wire prs_cfg_hit;
  output wire prs_cfg_en;

  output wire [N_PASS*START_W-1:0] prs_start_b0;
  output wire [N_PASS*START_W-1:0] prs_start_b1;
  output wire [N_PASS*PACE_W-1:0] prs_pace_b0;
  output wire [N_PASS*PACE_W-1:0] prs_pace_b1;
  output wire [N_HDR-1:0] prs_ipv4_b0;
  output wire [N_HDR-1:0] prs_ipv4_b1;
  output wire [HLENS_W-1:0] prs_hlen_b0;
  output wire [HLENS_W-1:0] prs_hlen_b1;
  output wire [FMAP_W-1:0] prs_fmap_b0;
  output wire [FMAP_W-1:0] prs_fmap_b1;

  wire [OFF_W-1:0] prs_cfg_off;
  wire prs_cfg_is_start;
  wire prs_cfg_is_pace;
  wire prs_cfg_is_ipv4;
  wire prs_cfg_is_map;
  wire prs_cfg_is_pass;
  wire prs_cfg_is_reg;
  wire [PASS_W-1:0] prs_pass_word;
  wire [PASS_W-1:0] prs_pass_shadow_word;
  wire [PASS_W-1:0] prs_pass_word_next;
  wire [N_PASS*PASS_W-1:0] prs_pass_b0_q;
  wire [N_PASS*PASS_W-1:0] prs_pass_b1_q;
  wire [AXIL_DW-1:0] prs_pass_read;
  wire [AXIL_DW-1:0] prs_pass_rdata;
  wire prs_pass_hit;
  wire prs_pass_en;
  wire [REG_W-1:0] prs_cfg_word;
  wire [REG_W-1:0] prs_cfg_shadow_word;
  wire [REG_W-1:0] prs_cfg_word_next;
  wire [REG_W-1:0] prs_cfg_b0_q;
  wire [REG_W-1:0] prs_cfg_b1_q;
  wire [AXIL_DW-1:0] prs_cfg_map_read;
  reg [AXIL_DW-1:0] prs_cfg_read;
  wire [AXIL_DW-1:0] prs_shared_rdata;
  wire prs_shared_hit;
  wire prs_shared_en;

  genvar pass;

  // address decode
  assign prs_cfg_off = csr_cfg_addr[OFF_W-1:0];
  assign prs_cfg_is_start = (prs_cfg_off == W_START);
  assign prs_cfg_is_pace = (prs_cfg_off == W_PACE);
  assign prs_cfg_is_ipv4 = (prs_cfg_off == W_IPV4);
  assign prs_cfg_is_pass = prs_cfg_is_start | prs_cfg_is_pace;
  assign prs_cfg_is_reg = prs_cfg_is_ipv4 | prs_cfg_is_map;

  // start and pace, one copy per pass
  assign prs_pass_word_next[REG_START_LO+:START_W] = prs_cfg_is_start ?
      csr_cfg_wdata[START_W-1:0] : prs_pass_shadow_word[REG_START_LO+:START_W];
  assign prs_pass_word_next[REG_PACE_LO+:PACE_W] = prs_cfg_is_pace ?
      csr_cfg_wdata[PACE_W-1:0] : prs_pass_shadow_word[REG_PACE_LO+:PACE_W];
  assign prs_pass_read = prs_cfg_is_start ?
      {{(AXIL_DW - START_W) {1'b0}}, prs_pass_word[REG_START_LO+:START_W]} :
      {{(AXIL_DW - PACE_W) {1'b0}}, prs_pass_word[REG_PACE_LO+:PACE_W]};

  // verilator lint_off PINCONNECTEMPTY
  kmap_prog_bank #(
      .WORD_W(PASS_W),
      .PASSES(N_PASS)
  ) u_pass_bank (
      .gclk_cfg        (clk),
      .rst_n           (rst_n),
      .prs_epoch       (prs_epoch),
      .csr_cfg_sel     (csr_cfg_sel),
      .csr_cfg_wr      (csr_cfg_wr),
      .csr_cfg_rd      (csr_cfg_rd),
      .csr_cfg_copy    (csr_cfg_copy),
      .bank_view       (csr_cfg_addr[VIEW_ABIT]),
      .bank_pass       (csr_cfg_pass),
      .bank_field      (prs_cfg_is_pass),
      .bank_known      (prs_cfg_is_pass),
      .bank_word_next  (prs_pass_word_next),
      .bank_value      (prs_pass_read),
      .bank_cfg_word   (prs_pass_word),
      .bank_shadow_word(prs_pass_shadow_word),
      .bank_active_word(),
      .bank_load_word  (),
      .bank0_q         (prs_pass_b0_q),
      .bank1_q         (prs_pass_b1_q),
      .bank_rdata      (prs_pass_rdata),
      .bank_hit        (prs_pass_hit),
      .bank_shadow_en  (),
      .bank_cfg_en     (prs_pass_en)
  );
  // verilator lint_on PINCONNECTEMPTY

  // single shared register
  assign prs_cfg_word_next[REG_IPV4_LO+:N_HDR] = prs_cfg_is_ipv4 ?
      csr_cfg_wdata[N_HDR-1:0] : prs_cfg_shadow_word[REG_IPV4_LO+:N_HDR];

  // header lengths and field map
  kmap_prs_map u_map (
      .csr_cfg_addr   (csr_cfg_addr),
      .csr_cfg_wdata  (csr_cfg_wdata),
      .map_shadow_word(prs_cfg_shadow_word[REG_HLEN_LO+:MAP_W]),
      .map_cfg_word   (prs_cfg_word[REG_HLEN_LO+:MAP_W]),
      .map_word_next  (prs_cfg_word_next[REG_HLEN_LO+:MAP_W]),
      .map_read       (prs_cfg_map_read),
      .map_field      (prs_cfg_is_map)
  );

  // read mux
  always @(*) begin
    prs_cfg_read = prs_cfg_map_read;
    if (prs_cfg_is_ipv4) begin
      prs_cfg_read[N_HDR-1:0] = prs_cfg_word[REG_IPV4_LO+:N_HDR];
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  kmap_prog_bank #(
      .WORD_W(REG_W)
  ) u_shared_bank (
      .gclk_cfg        (clk),
      .rst_n           (rst_n),
      .prs_epoch       (prs_epoch),
      .csr_cfg_sel     (csr_cfg_sel),
      .csr_cfg_wr      (csr_cfg_wr),
      .csr_cfg_rd      (csr_cfg_rd),
      .csr_cfg_copy    (csr_cfg_copy),
      .bank_view       (csr_cfg_addr[VIEW_ABIT]),
      .bank_pass       (1'b0),
      .bank_field      (prs_cfg_is_reg),
      .bank_known      (prs_cfg_is_reg),
      .bank_word_next  (prs_cfg_word_next),
      .bank_value      (prs_cfg_read),
      .bank_cfg_word   (prs_cfg_word),
      .bank_shadow_word(prs_cfg_shadow_word),
      .bank_active_word(),
      .bank_load_word  (),
      .bank0_q         (prs_cfg_b0_q),
      .bank1_q         (prs_cfg_b1_q),
      .bank_rdata      (prs_shared_rdata),
      .bank_hit        (prs_shared_hit),
      .bank_shadow_en  (),
      .bank_cfg_en     (prs_shared_en)
  );
  // verilator lint_on PINCONNECTEMPTY

  // the two banks answer different addresses
  assign prs_cfg_rdata = prs_pass_rdata | prs_shared_rdata;
  assign prs_cfg_hit = prs_pass_hit | prs_shared_hit;
  assign prs_cfg_en = prs_pass_en | prs_shared_en;

  // bank outputs, pass 0 in the low half
  generate
    for (pass = 0; pass < N_PASS; pass = pass + 1) begin : g_pass
      assign prs_start_b0[pass*START_W+:START_W] = prs_pass_b0_q[pass*PASS_W+REG_START_LO+:START_W];
      assign prs_start_b1[pass*START_W+:START_W] = prs_pass_b1_q[pass*PASS_W+REG_START_LO+:START_W];
      assign prs_pace_b0[pass*PACE_W+:PACE_W] = prs_pass_b0_q[pass*PASS_W+REG_PACE_LO+:PACE_W];
      assign prs_pace_b1[pass*PACE_W+:PACE_W] = prs_pass_b1_q[pass*PASS_W+REG_PACE_LO+:PACE_W];
    end
  endgenerate
  assign prs_ipv4_b0 = prs_cfg_b0_q[REG_IPV4_LO+:N_HDR];
  assign prs_ipv4_b1 = prs_cfg_b1_q[REG_IPV4_LO+:N_HDR];
  assign prs_hlen_b0 = prs_cfg_b0_q[REG_HLEN_LO+:HLENS_W];
  assign prs_hlen_b1 = prs_cfg_b1_q[REG_HLEN_LO+:HLENS_W];
  assign prs_fmap_b0 = prs_cfg_b0_q[REG_FMAP_LO+:FMAP_W];
  assign prs_fmap_b1 = prs_cfg_b1_q[REG_FMAP_LO+:FMAP_W];

endmodule
