module kmap_prs_cfg (
    clk,
    rst_n,
    prs_epoch,
    csr_cfg_wr,
    csr_cfg_rd,
    csr_cfg_addr,
    csr_cfg_wdata,
    csr_cfg_copy,
    prs_cfg_rdata,
    prs_cfg_hit,
    prs_cfg_en,
    cfg_start_b0,
    cfg_start_b1,
    cfg_pace_b0,
    cfg_pace_b1,
    cfg_ipv4_b0,
    cfg_ipv4_b1,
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

  localparam integer RGN_W = 4;
  localparam integer OFF_W = 9;
  localparam integer HLEN_WORDS = N_HDR / 4;
  localparam integer HLEN_WORD_BITS = 4 * HLEN_W;
  localparam integer FM_PAD = 16;
  localparam integer FM_IDX_W = 7;
  localparam integer HLEN_IDX_W = 3;

  // word addresses inside the region
  localparam [RGN_W-1:0] RGN_NUM = RGN_PRS[15:12];
  localparam integer VIEW_ABIT = VIEW_BIT - 2;
  localparam [OFF_W-1:0] W_START = PRS_START[10:2];
  localparam [OFF_W-1:0] W_PACE = PRS_PACE[10:2];
  localparam [OFF_W-1:0] W_IPV4 = PRS_IPV4[10:2];
  localparam [OFF_W-1:0] W_HLEN = PRS_HLEN[10:2];
  localparam [OFF_W-1:0] W_HLEN_END = W_HLEN + HLEN_WORDS[OFF_W-1:0];
  localparam [OFF_W-1:0] W_FMAP = PRS_FMAP[10:2];
  localparam [OFF_W-1:0] W_FMAP_END = W_FMAP + N_CONT[OFF_W-1:0];

  // stored field map bits, bit 7 is not a field
  localparam [FM_W-1:0] FM_MASK = 15'h7F7F;

  input wire clk;
  input wire rst_n;
  input wire prs_epoch;

  input wire csr_cfg_wr;
  input wire csr_cfg_rd;
  input wire [CFG_AW-1:0] csr_cfg_addr;
  input wire [AXIL_DW-1:0] csr_cfg_wdata;
  input wire csr_cfg_copy;
  output reg [AXIL_DW-1:0] prs_cfg_rdata;
  output reg prs_cfg_hit;
  output wire prs_cfg_en;

  output reg [START_W-1:0] cfg_start_b0;
  output reg [START_W-1:0] cfg_start_b1;
  output reg [PACE_W-1:0] cfg_pace_b0;
  output reg [PACE_W-1:0] cfg_pace_b1;
  output reg [N_HDR-1:0] cfg_ipv4_b0;
  output reg [N_HDR-1:0] cfg_ipv4_b1;
  output wire [N_HDR*HLEN_W-1:0] prs_hlen_b0;
  output wire [N_HDR*HLEN_W-1:0] prs_hlen_b1;
  output wire [N_CONT*FM_W-1:0] prs_fmap_b0;
  output wire [N_CONT*FM_W-1:0] prs_fmap_b1;

  wire [OFF_W-1:0] cfg_off;
  wire cfg_rgn;
  wire cfg_active_view;
  wire cfg_is_start;
  wire cfg_is_pace;
  wire cfg_is_ipv4;
  wire cfg_is_hlen;
  wire cfg_is_fmap;
  wire cfg_is_reg;
  wire cfg_wr;
  wire cfg_copy_to_b0;
  wire cfg_copy_to_b1;
  wire cfg_wr_b0;
  wire cfg_wr_b1;
  wire cfg_rd_bank;
  wire [HLEN_IDX_W-1:0] cfg_hlen_idx;
  wire [FM_IDX_W-1:0] cfg_fmap_idx;
  wire [N_CONT*FM_PAD-1:0] cfg_fmap_pad;
  wire [N_HDR*HLEN_W-1:0] cfg_hlen_rd;
  wire [HLEN_WORDS*AXIL_DW-1:0] cfg_hlen_words;
  reg [AXIL_DW-1:0] cfg_rdata;

  // decode
  assign cfg_off = csr_cfg_addr[OFF_W-1:0];
  assign cfg_rgn = (csr_cfg_addr[CFG_AW-1:CFG_AW-RGN_W] == RGN_NUM);
  assign cfg_active_view = csr_cfg_addr[VIEW_ABIT];
  assign cfg_is_start = (cfg_off == W_START);
  assign cfg_is_pace = (cfg_off == W_PACE);
  assign cfg_is_ipv4 = (cfg_off == W_IPV4);
  assign cfg_is_hlen = (cfg_off >= W_HLEN) && (cfg_off < W_HLEN_END);
  assign cfg_is_fmap = (cfg_off >= W_FMAP) && (cfg_off < W_FMAP_END);
  assign cfg_is_reg = cfg_rgn & (cfg_is_start | cfg_is_pace | cfg_is_ipv4 | cfg_is_hlen | cfg_is_fmap);
  assign cfg_hlen_idx = cfg_off[HLEN_IDX_W-1:0] - W_HLEN[HLEN_IDX_W-1:0];
  assign cfg_fmap_idx = cfg_off[FM_IDX_W-1:0] - W_FMAP[FM_IDX_W-1:0];

  // writes reach the shadow bank only, the copy fills it from the active one
  assign cfg_wr = csr_cfg_wr & cfg_rgn & ~cfg_active_view & ~csr_cfg_copy;
  assign cfg_wr_b0 = cfg_wr & prs_epoch;
  assign cfg_wr_b1 = cfg_wr & ~prs_epoch;
  assign cfg_copy_to_b0 = csr_cfg_copy & prs_epoch;
  assign cfg_copy_to_b1 = csr_cfg_copy & ~prs_epoch;

  // the answer registers return to zero in the cycle after a hit
  assign prs_cfg_en = csr_cfg_copy | ((csr_cfg_wr | csr_cfg_rd) & cfg_rgn) | prs_cfg_hit;

  // single registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_start_b0 <= {START_W{1'b0}};
      cfg_start_b1 <= {START_W{1'b0}};
      cfg_pace_b0  <= {PACE_W{1'b0}};
      cfg_pace_b1  <= {PACE_W{1'b0}};
      cfg_ipv4_b0  <= {N_HDR{1'b0}};
      cfg_ipv4_b1  <= {N_HDR{1'b0}};
    end else begin
      if (cfg_copy_to_b0) begin
        cfg_start_b0 <= cfg_start_b1;
        cfg_pace_b0  <= cfg_pace_b1;
        cfg_ipv4_b0  <= cfg_ipv4_b1;
      end
      if (cfg_copy_to_b1) begin
        cfg_start_b1 <= cfg_start_b0;
        cfg_pace_b1  <= cfg_pace_b0;
        cfg_ipv4_b1  <= cfg_ipv4_b0;
      end
      if (cfg_wr_b0 && cfg_is_start) cfg_start_b0 <= csr_cfg_wdata[START_W-1:0];
      if (cfg_wr_b1 && cfg_is_start) cfg_start_b1 <= csr_cfg_wdata[START_W-1:0];
      if (cfg_wr_b0 && cfg_is_pace) cfg_pace_b0 <= csr_cfg_wdata[PACE_W-1:0];
      if (cfg_wr_b1 && cfg_is_pace) cfg_pace_b1 <= csr_cfg_wdata[PACE_W-1:0];
      if (cfg_wr_b0 && cfg_is_ipv4) cfg_ipv4_b0 <= csr_cfg_wdata;
      if (cfg_wr_b1 && cfg_is_ipv4) cfg_ipv4_b1 <= csr_cfg_wdata;
    end
  end

  genvar w;
  genvar j;
  genvar c;

  // header lengths, four per word
  generate
    for (w = 0; w < HLEN_WORDS; w = w + 1) begin : g_hlen
      localparam [HLEN_IDX_W-1:0] IDX = w;
      wire hit = cfg_is_hlen & (cfg_hlen_idx == IDX);
      wire [HLEN_WORD_BITS-1:0] wr_word;
      reg [HLEN_WORD_BITS-1:0] b0_q;
      reg [HLEN_WORD_BITS-1:0] b1_q;

      for (j = 0; j < 4; j = j + 1) begin : g_byte
        assign wr_word[j*HLEN_W+:HLEN_W] = csr_cfg_wdata[8*j+:HLEN_W];
        assign cfg_hlen_words[w*AXIL_DW+8*j+:8] = {1'b0, cfg_hlen_rd[(4*w+j)*HLEN_W+:HLEN_W]};
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          b0_q <= {HLEN_WORD_BITS{1'b0}};
          b1_q <= {HLEN_WORD_BITS{1'b0}};
        end else begin
          if (cfg_copy_to_b0) b0_q <= b1_q;
          if (cfg_copy_to_b1) b1_q <= b0_q;
          if (cfg_wr_b0 && hit) b0_q <= wr_word;
          if (cfg_wr_b1 && hit) b1_q <= wr_word;
        end
      end

      assign prs_hlen_b0[w*HLEN_WORD_BITS+:HLEN_WORD_BITS] = b0_q;
      assign prs_hlen_b1[w*HLEN_WORD_BITS+:HLEN_WORD_BITS] = b1_q;
    end
  endgenerate

  // field map, one word per container
  generate
    for (c = 0; c < N_CONT; c = c + 1) begin : g_fmap
      localparam [FM_IDX_W-1:0] IDX = c;
      wire hit = cfg_is_fmap & (cfg_fmap_idx == IDX);
      reg [FM_W-1:0] b0_q;
      reg [FM_W-1:0] b1_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          b0_q <= {FM_W{1'b0}};
          b1_q <= {FM_W{1'b0}};
        end else begin
          if (cfg_copy_to_b0) b0_q <= b1_q;
          if (cfg_copy_to_b1) b1_q <= b0_q;
          if (cfg_wr_b0 && hit) b0_q <= csr_cfg_wdata[FM_W-1:0] & FM_MASK;
          if (cfg_wr_b1 && hit) b1_q <= csr_cfg_wdata[FM_W-1:0] & FM_MASK;
        end
      end

      assign prs_fmap_b0[c*FM_W+:FM_W] = b0_q;
      assign prs_fmap_b1[c*FM_W+:FM_W] = b1_q;
      assign cfg_fmap_pad[c*FM_PAD+:FM_PAD] = {1'b0, cfg_rd_bank ? b1_q : b0_q};
    end
  endgenerate

  // the active view reads bank prs_epoch, the shadow view the other one
  assign cfg_rd_bank = cfg_active_view ? prs_epoch : ~prs_epoch;
  assign cfg_hlen_rd = cfg_rd_bank ? prs_hlen_b1 : prs_hlen_b0;

  always @(*) begin
    cfg_rdata = {AXIL_DW{1'b0}};
    if (cfg_is_start) begin
      cfg_rdata[START_W-1:0] = cfg_rd_bank ? cfg_start_b1 : cfg_start_b0;
    end else if (cfg_is_pace) begin
      cfg_rdata[PACE_W-1:0] = cfg_rd_bank ? cfg_pace_b1 : cfg_pace_b0;
    end else if (cfg_is_ipv4) begin
      cfg_rdata = cfg_rd_bank ? cfg_ipv4_b1 : cfg_ipv4_b0;
    end else if (cfg_is_hlen) begin
      cfg_rdata = cfg_hlen_words[cfg_hlen_idx*AXIL_DW+:AXIL_DW];
    end else if (cfg_is_fmap) begin
      cfg_rdata[FM_PAD-1:0] = cfg_fmap_pad[cfg_fmap_idx*FM_PAD+:FM_PAD];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_cfg_hit   <= 1'b0;
      prs_cfg_rdata <= {AXIL_DW{1'b0}};
    end else begin
      prs_cfg_hit   <= (csr_cfg_wr | csr_cfg_rd) & cfg_is_reg;
      prs_cfg_rdata <= (csr_cfg_rd & cfg_is_reg) ? cfg_rdata : {AXIL_DW{1'b0}};
    end
  end

endmodule
