module kmap_prs_map (
    csr_cfg_addr,
    csr_cfg_wdata,
    map_shadow_word,
    map_cfg_word,
    map_word_next,
    map_read,
    map_field
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer OFF_W = 9;
  localparam integer HLEN_WORDS = N_HDR / 4;
  localparam integer HLENS_W = N_HDR * HLEN_W;
  localparam integer FMAP_W = N_CONT * FM_W;
  localparam integer MAP_W = HLENS_W + FMAP_W;
  localparam integer FM_PAD = 16;
  localparam integer FM_IDX_W = 7;
  localparam integer HLEN_IDX_W = 3;

  // word addresses inside the region
  localparam [OFF_W-1:0] W_HLEN = PRS_HLEN[10:2];
  localparam [OFF_W-1:0] W_HLEN_END = W_HLEN + HLEN_WORDS[OFF_W-1:0];
  localparam [OFF_W-1:0] W_FMAP = PRS_FMAP[10:2];
  localparam [OFF_W-1:0] W_FMAP_END = W_FMAP + N_CONT[OFF_W-1:0];

  // stored field map bits, bit 7 is not a field
  localparam [FM_W-1:0] FM_MASK = 15'h7F7F;

  // verilator lint_off UNUSEDSIGNAL
  // the region and view bits are decoded outside, and the data bits between
  // the stored fields are dropped
  input wire [CFG_AW-1:0] csr_cfg_addr;
  input wire [AXIL_DW-1:0] csr_cfg_wdata;
  // verilator lint_on UNUSEDSIGNAL
  input wire [MAP_W-1:0] map_shadow_word;
  input wire [MAP_W-1:0] map_cfg_word;
  output wire [MAP_W-1:0] map_word_next;
  output reg [AXIL_DW-1:0] map_read;
  output wire map_field;

  wire [OFF_W-1:0] map_off;
  wire map_is_hlen;
  wire map_is_fmap;
  wire [HLEN_IDX_W-1:0] map_hlen_idx;
  wire [FM_IDX_W-1:0] map_fmap_idx;
  wire [HLEN_WORDS*AXIL_DW-1:0] map_hlen_words;
  wire [N_CONT*FM_PAD-1:0] map_fmap_pad;

  // address decode
  assign map_off = csr_cfg_addr[OFF_W-1:0];
  assign map_is_hlen = (map_off >= W_HLEN) && (map_off < W_HLEN_END);
  assign map_is_fmap = (map_off >= W_FMAP) && (map_off < W_FMAP_END);
  assign map_field = map_is_hlen | map_is_fmap;
  assign map_hlen_idx = map_off[HLEN_IDX_W-1:0] - W_HLEN[HLEN_IDX_W-1:0];
  assign map_fmap_idx = map_off[FM_IDX_W-1:0] - W_FMAP[FM_IDX_W-1:0];

  genvar w;
  genvar j;
  genvar c;

  // header lengths, four to a word
  generate
    for (w = 0; w < HLEN_WORDS; w = w + 1) begin : g_hlen
      localparam [HLEN_IDX_W-1:0] IDX = w;
      wire hit = map_is_hlen & (map_hlen_idx == IDX);

      for (j = 0; j < 4; j = j + 1) begin : g_byte
        localparam integer LO = (4 * w + j) * HLEN_W;
        assign map_word_next[LO+:HLEN_W] = hit ? csr_cfg_wdata[8*j+:HLEN_W] :
            map_shadow_word[LO+:HLEN_W];
        assign map_hlen_words[w*AXIL_DW+8*j+:8] = {1'b0, map_cfg_word[LO+:HLEN_W]};
      end
    end
  endgenerate

  // field map
  generate
    for (c = 0; c < N_CONT; c = c + 1) begin : g_fmap
      localparam [FM_IDX_W-1:0] IDX = c;
      localparam integer LO = HLENS_W + c * FM_W;
      wire hit = map_is_fmap & (map_fmap_idx == IDX);

      assign map_word_next[LO+:FM_W] = hit ? (csr_cfg_wdata[FM_W-1:0] & FM_MASK) :
          map_shadow_word[LO+:FM_W];
      assign map_fmap_pad[c*FM_PAD+:FM_PAD] = {1'b0, map_cfg_word[LO+:FM_W]};
    end
  endgenerate

  // read mux
  always @(*) begin
    map_read = {AXIL_DW{1'b0}};
    if (map_is_hlen) begin
      map_read = map_hlen_words[map_hlen_idx*AXIL_DW+:AXIL_DW];
    end else if (map_is_fmap) begin
      map_read[FM_PAD-1:0] = map_fmap_pad[map_fmap_idx*FM_PAD+:FM_PAD];
    end
  end

endmodule
