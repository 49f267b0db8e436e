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

  output reg [START_W-1:0] prs_start_b0;
  output reg [START_W-1:0] prs_start_b1;
  output reg [PACE_W-1:0] prs_pace_b0;
  output reg [PACE_W-1:0] prs_pace_b1;
  output reg [N_HDR-1:0] prs_ipv4_b0;
  output reg [N_HDR-1:0] prs_ipv4_b1;
  output wire [N_HDR*HLEN_W-1:0] prs_hlen_b0;
  output wire [N_HDR*HLEN_W-1:0] prs_hlen_b1;
  output wire [N_CONT*FM_W-1:0] prs_fmap_b0;
  output wire [N_CONT*FM_W-1:0] prs_fmap_b1;

  wire [OFF_W-1:0] prs_cfg_off;
  wire prs_cfg_rgn;
  wire prs_cfg_active_view;
  wire prs_cfg_is_start;
  wire prs_cfg_is_pace;
  wire prs_cfg_is_ipv4;
  wire prs_cfg_is_hlen;
  wire prs_cfg_is_fmap;
  wire prs_cfg_is_reg;
  wire prs_cfg_wr;
  wire prs_cfg_copy_to_b0;
  wire prs_cfg_copy_to_b1;
  wire prs_cfg_wr_b0;
  wire prs_cfg_wr_b1;
  wire prs_cfg_rd_bank;
  wire [HLEN_IDX_W-1:0] prs_cfg_hlen_idx;
  wire [FM_IDX_W-1:0] prs_cfg_fmap_idx;
  wire [N_CONT*FM_PAD-1:0] prs_cfg_fmap_pad;
  wire [N_HDR*HLEN_W-1:0] prs_cfg_hlen_rd;
  wire [HLEN_WORDS*AXIL_DW-1:0] prs_cfg_hlen_words;
  reg [AXIL_DW-1:0] prs_cfg_read;

  // address decode
  assign prs_cfg_off = csr_cfg_addr[OFF_W-1:0];
  assign prs_cfg_rgn = (csr_cfg_addr[CFG_AW-1:CFG_AW-RGN_W] == RGN_NUM);
  assign prs_cfg_active_view = csr_cfg_addr[VIEW_ABIT];
  assign prs_cfg_is_start = (prs_cfg_off == W_START);
  assign prs_cfg_is_pace = (prs_cfg_off == W_PACE);
  assign prs_cfg_is_ipv4 = (prs_cfg_off == W_IPV4);
  assign prs_cfg_is_hlen = (prs_cfg_off >= W_HLEN) && (prs_cfg_off < W_HLEN_END);
  assign prs_cfg_is_fmap = (prs_cfg_off >= W_FMAP) && (prs_cfg_off < W_FMAP_END);
  assign prs_cfg_is_reg = prs_cfg_rgn & (prs_cfg_is_start | prs_cfg_is_pace | prs_cfg_is_ipv4 |
      prs_cfg_is_hlen | prs_cfg_is_fmap);
  assign prs_cfg_hlen_idx = prs_cfg_off[HLEN_IDX_W-1:0] - W_HLEN[HLEN_IDX_W-1:0];
  assign prs_cfg_fmap_idx = prs_cfg_off[FM_IDX_W-1:0] - W_FMAP[FM_IDX_W-1:0];

  // shadow writes and commit copy
  assign prs_cfg_wr = csr_cfg_wr & prs_cfg_rgn & ~prs_cfg_active_view & ~csr_cfg_copy;
  assign prs_cfg_wr_b0 = prs_cfg_wr & prs_epoch;
  assign prs_cfg_wr_b1 = prs_cfg_wr & ~prs_epoch;
  assign prs_cfg_copy_to_b0 = csr_cfg_copy & prs_epoch;
  assign prs_cfg_copy_to_b1 = csr_cfg_copy & ~prs_epoch;

  // program bank enable
  assign prs_cfg_en = csr_cfg_copy | ((csr_cfg_wr | csr_cfg_rd) & prs_cfg_rgn) | prs_cfg_hit;

  // single registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_start_b0 <= {START_W{1'b0}};
      prs_start_b1 <= {START_W{1'b0}};
      prs_pace_b0  <= {PACE_W{1'b0}};
      prs_pace_b1  <= {PACE_W{1'b0}};
      prs_ipv4_b0  <= {N_HDR{1'b0}};
      prs_ipv4_b1  <= {N_HDR{1'b0}};
    end else begin
      if (prs_cfg_copy_to_b0) begin
        prs_start_b0 <= prs_start_b1;
        prs_pace_b0  <= prs_pace_b1;
        prs_ipv4_b0  <= prs_ipv4_b1;
      end
      if (prs_cfg_copy_to_b1) begin
        prs_start_b1 <= prs_start_b0;
        prs_pace_b1  <= prs_pace_b0;
        prs_ipv4_b1  <= prs_ipv4_b0;
      end
      if (prs_cfg_wr_b0 && prs_cfg_is_start) begin
        prs_start_b0 <= csr_cfg_wdata[START_W-1:0];
      end
      if (prs_cfg_wr_b1 && prs_cfg_is_start) begin
        prs_start_b1 <= csr_cfg_wdata[START_W-1:0];
      end
      if (prs_cfg_wr_b0 && prs_cfg_is_pace) begin
        prs_pace_b0 <= csr_cfg_wdata[PACE_W-1:0];
      end
      if (prs_cfg_wr_b1 && prs_cfg_is_pace) begin
        prs_pace_b1 <= csr_cfg_wdata[PACE_W-1:0];
      end
      if (prs_cfg_wr_b0 && prs_cfg_is_ipv4) begin
        prs_ipv4_b0 <= csr_cfg_wdata;
      end
      if (prs_cfg_wr_b1 && prs_cfg_is_ipv4) begin
        prs_ipv4_b1 <= csr_cfg_wdata;
      end
    end
  end

  genvar w;
  genvar j;
  genvar c;

  // header lengths
  generate
    for (w = 0; w < HLEN_WORDS; w = w + 1) begin : g_hlen
      localparam [HLEN_IDX_W-1:0] IDX = w;
      wire hit = prs_cfg_is_hlen & (prs_cfg_hlen_idx == IDX);
      wire [HLEN_WORD_BITS-1:0] wr_word;
      reg [HLEN_WORD_BITS-1:0] b0_q;
      reg [HLEN_WORD_BITS-1:0] b1_q;

      for (j = 0; j < 4; j = j + 1) begin : g_byte
        assign wr_word[j*HLEN_W+:HLEN_W] = csr_cfg_wdata[8*j+:HLEN_W];
        assign prs_cfg_hlen_words[w*AXIL_DW+8*j+:8] = {
          1'b0, prs_cfg_hlen_rd[(4*w+j)*HLEN_W+:HLEN_W]
        };
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          b0_q <= {HLEN_WORD_BITS{1'b0}};
          b1_q <= {HLEN_WORD_BITS{1'b0}};
        end else begin
          if (prs_cfg_copy_to_b0) begin
            b0_q <= b1_q;
          end
          if (prs_cfg_copy_to_b1) begin
            b1_q <= b0_q;
          end
          if (prs_cfg_wr_b0 && hit) begin
            b0_q <= wr_word;
          end
          if (prs_cfg_wr_b1 && hit) begin
            b1_q <= wr_word;
          end
        end
      end

      assign prs_hlen_b0[w*HLEN_WORD_BITS+:HLEN_WORD_BITS] = b0_q;
      assign prs_hlen_b1[w*HLEN_WORD_BITS+:HLEN_WORD_BITS] = b1_q;
    end
  endgenerate

  // field map
  generate
    for (c = 0; c < N_CONT; c = c + 1) begin : g_fmap
      localparam [FM_IDX_W-1:0] IDX = c;
      wire hit = prs_cfg_is_fmap & (prs_cfg_fmap_idx == IDX);
      reg [FM_W-1:0] b0_q;
      reg [FM_W-1:0] b1_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          b0_q <= {FM_W{1'b0}};
          b1_q <= {FM_W{1'b0}};
        end else begin
          if (prs_cfg_copy_to_b0) begin
            b0_q <= b1_q;
          end
          if (prs_cfg_copy_to_b1) begin
            b1_q <= b0_q;
          end
          if (prs_cfg_wr_b0 && hit) begin
            b0_q <= csr_cfg_wdata[FM_W-1:0] & FM_MASK;
          end
          if (prs_cfg_wr_b1 && hit) begin
            b1_q <= csr_cfg_wdata[FM_W-1:0] & FM_MASK;
          end
        end
      end

      assign prs_fmap_b0[c*FM_W+:FM_W] = b0_q;
      assign prs_fmap_b1[c*FM_W+:FM_W] = b1_q;
      assign prs_cfg_fmap_pad[c*FM_PAD+:FM_PAD] = {1'b0, prs_cfg_rd_bank ? b1_q : b0_q};
    end
  endgenerate

  // read mux
  assign prs_cfg_rd_bank = prs_cfg_active_view ? prs_epoch : ~prs_epoch;
  assign prs_cfg_hlen_rd = prs_cfg_rd_bank ? prs_hlen_b1 : prs_hlen_b0;

  always @(*) begin
    prs_cfg_read = {AXIL_DW{1'b0}};
    if (prs_cfg_is_start) begin
      prs_cfg_read[START_W-1:0] = prs_cfg_rd_bank ? prs_start_b1 : prs_start_b0;
    end else if (prs_cfg_is_pace) begin
      prs_cfg_read[PACE_W-1:0] = prs_cfg_rd_bank ? prs_pace_b1 : prs_pace_b0;
    end else if (prs_cfg_is_ipv4) begin
      prs_cfg_read = prs_cfg_rd_bank ? prs_ipv4_b1 : prs_ipv4_b0;
    end else if (prs_cfg_is_hlen) begin
      prs_cfg_read = prs_cfg_hlen_words[prs_cfg_hlen_idx*AXIL_DW+:AXIL_DW];
    end else if (prs_cfg_is_fmap) begin
      prs_cfg_read[FM_PAD-1:0] = prs_cfg_fmap_pad[prs_cfg_fmap_idx*FM_PAD+:FM_PAD];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_cfg_hit   <= 1'b0;
      prs_cfg_rdata <= {AXIL_DW{1'b0}};
    end else begin
      prs_cfg_hit   <= (csr_cfg_wr | csr_cfg_rd) & prs_cfg_is_reg;
      prs_cfg_rdata <= (csr_cfg_rd & prs_cfg_is_reg) ? prs_cfg_read : {AXIL_DW{1'b0}};
    end
  end

endmodule
