module kmap_prs_csum (
    gclk_c19,
    gclk_c20,
    gclk_c21,
    slot_phase,
    slot_hold,
    prs_hlen_b0,
    prs_hlen_b1,
    csum_vld_c18,
    csum_vld_c19,
    csum_vld_c20,
    csum_epoch_c18,
    csum_win_c18,
    csum_header_start_c18,
    csum_iphdr_c18,
    csum_sum_c21,
    csum_c19_en,
    csum_c20_en,
    csum_c21_en
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SUM_W = 16;
  localparam integer N_WORD = WIN_BYTES / 2;
  localparam integer GROUP = 4;
  localparam integer N_GROUP = N_WORD / GROUP;
  localparam integer PART_W = SUM_W + 2;
  localparam integer TOTAL_W = SUM_W + 6;

  input wire gclk_c19;
  input wire gclk_c20;
  input wire gclk_c21;
  input wire slot_phase;
  input wire slot_hold;
  input wire [N_HDR*HLEN_W-1:0] prs_hlen_b0;
  input wire [N_HDR*HLEN_W-1:0] prs_hlen_b1;
  input wire csum_vld_c18;
  input wire csum_vld_c19;
  input wire csum_vld_c20;
  input wire csum_epoch_c18;
  input wire [WIN_W-1:0] csum_win_c18;
  input wire [N_HDR*POS_W-1:0] csum_header_start_c18;
  input wire [HDR_W-1:0] csum_iphdr_c18;
  output wire [SUM_W-1:0] csum_sum_c21;
  output wire csum_c19_en;
  output wire csum_c20_en;
  output wire csum_c21_en;

  wire [N_HDR*HLEN_W-1:0] csum_hlen_c18;
  wire [N_HDR*8-1:0] csum_hlen_pad_c18;
  wire [POS_W-1:0] csum_start_c18;
  wire [HLEN_W-1:0] csum_len_c18;
  wire [WIN_BYTES-1:0] csum_from_c18;

  reg [WIN_BYTES-1:0] csum_from_c19;
  reg [POS_W:0] csum_end_c19;
  reg csum_odd_c19;

  wire [WIN_BYTES-1:0] csum_keep_c19;
  wire [N_WORD*SUM_W-1:0] csum_word_c19;
  reg [N_GROUP*PART_W-1:0] csum_part_c19;

  reg [N_GROUP*PART_W-1:0] csum_part_c20;
  reg csum_odd_c20;
  reg [TOTAL_W-1:0] csum_tree_c20[1:2*N_GROUP-1];
  reg [TOTAL_W-1:0] csum_total_c20;

  reg [TOTAL_W-1:0] csum_total_c21;
  reg csum_odd_c21;
  wire [SUM_W:0] csum_fold_c21;
  wire [SUM_W-1:0] csum_ones_c21;

  genvar h;
  genvar b;
  integer g;
  integer node;
  integer k;

  // header position and length
  assign csum_hlen_c18 = csum_epoch_c18 ? prs_hlen_b1 : prs_hlen_b0;

  generate
    for (h = 0; h < N_HDR; h = h + 1) begin : g_hlen
      assign csum_hlen_pad_c18[8*h+:8] = {1'b0, csum_hlen_c18[h*HLEN_W+:HLEN_W]};
    end
  endgenerate

  assign csum_start_c18 = csum_header_start_c18[csum_iphdr_c18*POS_W+:POS_W];
  assign csum_len_c18   = csum_hlen_pad_c18[csum_iphdr_c18*8+:HLEN_W];

  // header bytes without the checksum
  generate
    for (b = 0; b < WIN_BYTES; b = b + 1) begin : g_from
      localparam [POS_W-1:0] BPOS = b;
      // a start position of 255 cannot occur
      localparam integer MSB_START_I = (b >= IPV4_CSUM_MSB) ? b - IPV4_CSUM_MSB : 255;
      localparam integer LSB_START_I = (b >= IPV4_CSUM_LSB) ? b - IPV4_CSUM_LSB : 255;
      localparam [POS_W-1:0] MSB_START = MSB_START_I[POS_W-1:0];
      localparam [POS_W-1:0] LSB_START = LSB_START_I[POS_W-1:0];
      assign csum_from_c18[b] = (BPOS >= csum_start_c18) && (csum_start_c18 != MSB_START) &&
          (csum_start_c18 != LSB_START);
    end
  endgenerate

  always @(posedge gclk_c19) begin
    if (!slot_hold && !slot_phase && csum_vld_c18) begin
      csum_from_c19 <= csum_from_c18;
      csum_end_c19  <= {1'b0, csum_start_c18} + {2'b00, csum_len_c18};
      csum_odd_c19  <= csum_start_c18[0];
    end
  end

  // the header bytes are summed as window-aligned words, which for a header
  // at an odd offset gives the byte-swapped sum, swapped back at the end
  generate
    for (b = 0; b < WIN_BYTES; b = b + 1) begin : g_byte
      localparam [POS_W:0] BPOS = b;
      assign csum_keep_c19[b] = csum_from_c19[b] && (BPOS < csum_end_c19);
    end
    for (b = 0; b < N_WORD; b = b + 1) begin : g_word
      assign csum_word_c19[b*SUM_W+:SUM_W] = {
        csum_keep_c19[2*b] ? csum_win_c18[16*b+:8] : 8'h00,
        csum_keep_c19[2*b+1] ? csum_win_c18[16*b+8+:8] : 8'h00
      };
    end
  endgenerate

  always @(*) begin
    csum_part_c19 = {(N_GROUP * PART_W) {1'b0}};
    for (g = 0; g < N_GROUP; g = g + 1) begin
      for (k = 0; k < GROUP; k = k + 1) begin
        csum_part_c19[g*PART_W+:PART_W] = csum_part_c19[g*PART_W+:PART_W] +
            {2'b00, csum_word_c19[(g*GROUP+k)*SUM_W+:SUM_W]};
      end
    end
  end

  always @(posedge gclk_c20) begin
    if (!slot_hold && slot_phase && csum_vld_c19) begin
      csum_part_c20 <= csum_part_c19;
      csum_odd_c20  <= csum_odd_c19;
    end
  end

  // group sum tree
  always @(*) begin
    for (node = 0; node < N_GROUP; node = node + 1) begin
      csum_tree_c20[N_GROUP+node] = {
        {(TOTAL_W - PART_W) {1'b0}}, csum_part_c20[node*PART_W+:PART_W]
      };
    end
    for (node = N_GROUP - 1; node > 0; node = node - 1) begin
      csum_tree_c20[node] = csum_tree_c20[2*node] + csum_tree_c20[2*node+1];
    end
    csum_total_c20 = csum_tree_c20[1];
  end

  always @(posedge gclk_c21) begin
    if (!slot_hold && !slot_phase && csum_vld_c20) begin
      csum_total_c21 <= csum_total_c20;
      csum_odd_c21   <= csum_odd_c20;
    end
  end

  // end-around carry folds
  assign csum_fold_c21 = {1'b0, csum_total_c21[SUM_W-1:0]} +
      {{(2 * SUM_W + 1 - TOTAL_W) {1'b0}}, csum_total_c21[TOTAL_W-1:SUM_W]};
  assign csum_ones_c21 = csum_fold_c21[SUM_W-1:0] + {{(SUM_W - 1) {1'b0}}, csum_fold_c21[SUM_W]};
  assign csum_sum_c21 = csum_odd_c21 ? {csum_ones_c21[7:0], csum_ones_c21[15:8]} : csum_ones_c21;

  // checksum gates
  assign csum_c19_en = ~slot_hold & ~slot_phase & csum_vld_c18;
  assign csum_c20_en = ~slot_hold & slot_phase & csum_vld_c19;
  assign csum_c21_en = ~slot_hold & ~slot_phase & csum_vld_c20;

endmodule
