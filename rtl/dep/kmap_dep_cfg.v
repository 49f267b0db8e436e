module kmap_dep_cfg (
    clk,
    rst_n,
    prs_epoch,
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
    dep_dsc_b1
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer RGN_W = 4;
  localparam integer OFF_W = 9;
  localparam integer ORDER_WORDS = N_DEP_ORDER / 4;
  localparam integer ORDER_IDX_W = 3;
  localparam integer DSC_IDX_W = 3;

  // word addresses inside the region
  localparam [RGN_W-1:0] RGN_NUM = RGN_DEP[15:12];
  localparam integer VIEW_ABIT = VIEW_BIT - 2;
  localparam [OFF_W-1:0] W_CTRL = DEP_CTRL[10:2];
  localparam [OFF_W-1:0] W_ORDER = DEP_ORDER[10:2];
  localparam [OFF_W-1:0] W_ORDER_END = W_ORDER + ORDER_WORDS[OFF_W-1:0];
  localparam [OFF_W-1:0] W_DSC = DEP_DSC_PORT[10:2];
  localparam [OFF_W-1:0] W_DSC_END = W_DSC + N_DEP_DSC[OFF_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire prs_epoch;
  input wire csr_cfg_wr;
  input wire csr_cfg_rd;
  input wire [CFG_AW-1:0] csr_cfg_addr;
  // verilator lint_off UNUSEDSIGNAL
  // bits between the byte fields are not stored
  input wire [AXIL_DW-1:0] csr_cfg_wdata;
  // verilator lint_on UNUSEDSIGNAL
  input wire csr_cfg_copy;
  output reg [AXIL_DW-1:0] dep_cfg_rdata;
  output reg dep_cfg_hit;
  output wire dep_cfg_en;
  output reg dep_csum_b0;
  output reg dep_csum_b1;
  output wire [N_DEP_ORDER*DEP_SEL_W-1:0] dep_order_b0;
  output wire [N_DEP_ORDER*DEP_SEL_W-1:0] dep_order_b1;
  output wire [N_DEP_DSC*DEP_SEL_W-1:0] dep_dsc_b0;
  output wire [N_DEP_DSC*DEP_SEL_W-1:0] dep_dsc_b1;

  wire [OFF_W-1:0] dep_cfg_off;
  wire dep_cfg_rgn;
  wire dep_cfg_active_view;
  wire dep_cfg_is_ctrl;
  wire dep_cfg_is_order;
  wire dep_cfg_is_dsc;
  wire dep_cfg_is_reg;
  wire dep_cfg_wr;
  wire dep_cfg_wr_b0;
  wire dep_cfg_wr_b1;
  wire dep_cfg_copy_to_b0;
  wire dep_cfg_copy_to_b1;
  wire dep_cfg_rd_bank;
  wire [ORDER_IDX_W-1:0] dep_cfg_order_idx;
  wire [DSC_IDX_W-1:0] dep_cfg_dsc_idx;
  wire [ORDER_WORDS*AXIL_DW-1:0] dep_cfg_order_words;
  wire [N_DEP_DSC*AXIL_DW-1:0] dep_cfg_dsc_words;
  reg [AXIL_DW-1:0] dep_cfg_read;

  // address decode
  assign dep_cfg_off = csr_cfg_addr[OFF_W-1:0];
  assign dep_cfg_rgn = (csr_cfg_addr[CFG_AW-1:CFG_AW-RGN_W] == RGN_NUM);
  assign dep_cfg_active_view = csr_cfg_addr[VIEW_ABIT];
  assign dep_cfg_is_ctrl = (dep_cfg_off == W_CTRL);
  assign dep_cfg_is_order = (dep_cfg_off >= W_ORDER) && (dep_cfg_off < W_ORDER_END);
  assign dep_cfg_is_dsc = (dep_cfg_off >= W_DSC) && (dep_cfg_off < W_DSC_END);
  assign dep_cfg_is_reg = dep_cfg_rgn & (dep_cfg_is_ctrl | dep_cfg_is_order | dep_cfg_is_dsc);
  assign dep_cfg_order_idx = dep_cfg_off[ORDER_IDX_W-1:0] - W_ORDER[ORDER_IDX_W-1:0];
  assign dep_cfg_dsc_idx = dep_cfg_off[DSC_IDX_W-1:0] - W_DSC[DSC_IDX_W-1:0];

  // shadow writes and commit copy
  assign dep_cfg_wr = csr_cfg_wr & dep_cfg_rgn & ~dep_cfg_active_view & ~csr_cfg_copy;
  assign dep_cfg_wr_b0 = dep_cfg_wr & prs_epoch;
  assign dep_cfg_wr_b1 = dep_cfg_wr & ~prs_epoch;
  assign dep_cfg_copy_to_b0 = csr_cfg_copy & prs_epoch;
  assign dep_cfg_copy_to_b1 = csr_cfg_copy & ~prs_epoch;
  assign dep_cfg_rd_bank = dep_cfg_active_view ? prs_epoch : ~prs_epoch;

  // program bank enable
  assign dep_cfg_en = csr_cfg_copy | ((csr_cfg_wr | csr_cfg_rd) & dep_cfg_rgn) | dep_cfg_hit;

  // checksum enable
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dep_csum_b0 <= 1'b0;
      dep_csum_b1 <= 1'b0;
    end else begin
      if (dep_cfg_copy_to_b0) begin
        dep_csum_b0 <= dep_csum_b1;
      end
      if (dep_cfg_copy_to_b1) begin
        dep_csum_b1 <= dep_csum_b0;
      end
      if (dep_cfg_wr_b0 && dep_cfg_is_ctrl) begin
        dep_csum_b0 <= csr_cfg_wdata[0];
      end
      if (dep_cfg_wr_b1 && dep_cfg_is_ctrl) begin
        dep_csum_b1 <= csr_cfg_wdata[0];
      end
    end
  end

  genvar w;
  genvar j;
  genvar k;

  // deparse order
  generate
    for (w = 0; w < ORDER_WORDS; w = w + 1) begin : g_order
      localparam [ORDER_IDX_W-1:0] IDX = w;
      wire hit = dep_cfg_is_order & (dep_cfg_order_idx == IDX);
      wire [4*DEP_SEL_W-1:0] wr_word;
      wire [4*DEP_SEL_W-1:0] rd_word;
      reg [4*DEP_SEL_W-1:0] b0_q;
      reg [4*DEP_SEL_W-1:0] b1_q;

      for (j = 0; j < 4; j = j + 1) begin : g_slot
        assign wr_word[j*DEP_SEL_W+:DEP_SEL_W] = {
          csr_cfg_wdata[8*j+DSEL_EN], csr_cfg_wdata[8*j+:DSEL_IDX_W]
        };
        assign dep_cfg_order_words[w*AXIL_DW+8*j+:8] = {
          rd_word[j*DEP_SEL_W+DEP_SEL_EN],
          {(DSEL_EN - DSEL_IDX_W) {1'b0}},
          rd_word[j*DEP_SEL_W+:DSEL_IDX_W]
        };
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          b0_q <= {4 * DEP_SEL_W{1'b0}};
          b1_q <= {4 * DEP_SEL_W{1'b0}};
        end else begin
          if (dep_cfg_copy_to_b0) begin
            b0_q <= b1_q;
          end
          if (dep_cfg_copy_to_b1) begin
            b1_q <= b0_q;
          end
          if (dep_cfg_wr_b0 && hit) begin
            b0_q <= wr_word;
          end
          if (dep_cfg_wr_b1 && hit) begin
            b1_q <= wr_word;
          end
        end
      end

      assign rd_word = dep_cfg_rd_bank ? b1_q : b0_q;
      assign dep_order_b0[w*4*DEP_SEL_W+:4*DEP_SEL_W] = b0_q;
      assign dep_order_b1[w*4*DEP_SEL_W+:4*DEP_SEL_W] = b1_q;
    end
  endgenerate

  // descriptor field selects
  generate
    for (k = 0; k < N_DEP_DSC; k = k + 1) begin : g_dsc
      localparam [DSC_IDX_W-1:0] IDX = k;
      wire hit = dep_cfg_is_dsc & (dep_cfg_dsc_idx == IDX);
      wire [DEP_SEL_W-1:0] wr_sel = {csr_cfg_wdata[DSEL_EN], csr_cfg_wdata[DSEL_IDX_W-1:0]};
      wire [DEP_SEL_W-1:0] rd_sel;
      reg [DEP_SEL_W-1:0] b0_q;
      reg [DEP_SEL_W-1:0] b1_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          b0_q <= {DEP_SEL_W{1'b0}};
          b1_q <= {DEP_SEL_W{1'b0}};
        end else begin
          if (dep_cfg_copy_to_b0) begin
            b0_q <= b1_q;
          end
          if (dep_cfg_copy_to_b1) begin
            b1_q <= b0_q;
          end
          if (dep_cfg_wr_b0 && hit) begin
            b0_q <= wr_sel;
          end
          if (dep_cfg_wr_b1 && hit) begin
            b1_q <= wr_sel;
          end
        end
      end

      assign rd_sel = dep_cfg_rd_bank ? b1_q : b0_q;
      assign dep_cfg_dsc_words[k*AXIL_DW+:AXIL_DW] = {
        {AXIL_DW - DSEL_EN - 1{1'b0}},
        rd_sel[DEP_SEL_EN],
        {(DSEL_EN - DSEL_IDX_W) {1'b0}},
        rd_sel[DSEL_IDX_W-1:0]
      };
      assign dep_dsc_b0[k*DEP_SEL_W+:DEP_SEL_W] = b0_q;
      assign dep_dsc_b1[k*DEP_SEL_W+:DEP_SEL_W] = b1_q;
    end
  endgenerate

  // read mux
  always @(*) begin
    dep_cfg_read = {AXIL_DW{1'b0}};
    if (dep_cfg_is_ctrl) begin
      dep_cfg_read[0] = dep_cfg_rd_bank ? dep_csum_b1 : dep_csum_b0;
    end else if (dep_cfg_is_order) begin
      dep_cfg_read = dep_cfg_order_words[dep_cfg_order_idx*AXIL_DW+:AXIL_DW];
    end else if (dep_cfg_is_dsc) begin
      dep_cfg_read = dep_cfg_dsc_words[dep_cfg_dsc_idx*AXIL_DW+:AXIL_DW];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dep_cfg_hit   <= 1'b0;
      dep_cfg_rdata <= {AXIL_DW{1'b0}};
    end else begin
      dep_cfg_hit   <= (csr_cfg_wr | csr_cfg_rd) & dep_cfg_is_reg;
      dep_cfg_rdata <= (csr_cfg_rd & dep_cfg_is_reg) ? dep_cfg_read : {AXIL_DW{1'b0}};
    end
  end

endmodule
