module kmap_dep_csum (
    clk,
    slot_phase,
    slot_hold,
    dep_vld_c6,
    dep_vld_c7,
    dep_vld_c8,
    dep_vld_c9,
    dep_vld_c10,
    dep_csum_en_c5,
    dep_ip_first_c5,
    dep_ip_len_c5,
    dep_ip_sum_c5,
    dep_xbar_lo_c7,
    dep_xbar_hi_c8,
    dep_data_c11
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer N_POS = OUT_MAX_BYTES;
  localparam integer HALF = N_POS / 2;
  localparam integer HALF_W = HALF * 8;
  localparam integer DATA_W = N_POS * 8;
  localparam integer SUM_W = 16;
  localparam integer N_WORD = HALF / 2;
  localparam integer N_ROW = 64;
  localparam integer CSA_LVLS = 5;
  localparam [POS_W:0] CSUM_HI = 9'd10;
  localparam [POS_W:0] CSUM_LO = 9'd11;

  input wire clk;
  input wire slot_phase;
  input wire slot_hold;
  input wire dep_vld_c6;
  input wire dep_vld_c7;
  input wire dep_vld_c8;
  input wire dep_vld_c9;
  input wire dep_vld_c10;
  input wire dep_csum_en_c5;
  input wire [POS_W-1:0] dep_ip_first_c5;
  input wire [HLEN_W-1:0] dep_ip_len_c5;
  input wire [SUM_W-1:0] dep_ip_sum_c5;
  input wire [HALF_W-1:0] dep_xbar_lo_c7;
  input wire [HALF_W-1:0] dep_xbar_hi_c8;
  output reg [DATA_W-1:0] dep_data_c11;

  wire load_even = ~slot_hold & ~slot_phase;
  wire load_odd = ~slot_hold & slot_phase;

  // one's complement 3:2 compressor, the carry out of bit 15 wraps to bit 0
  function automatic [2*SUM_W-1:0] csa3;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input [SUM_W-1:0] c;
    reg [SUM_W-1:0] maj;
    begin
      maj  = (a & b) | (a & c) | (b & c);
      csa3 = {maj[SUM_W-2:0], maj[SUM_W-1], a ^ b ^ c};
    end
  endfunction

  // c6: bytes of the first IPv4 copy that enter the sum, checksum excluded
  reg [  POS_W:0] offset_c6;
  reg [N_POS-1:0] mask_c6;

  always @(*) begin : sum_mask
    integer pos;

    for (pos = 0; pos < N_POS; pos = pos + 1) begin
      offset_c6 = pos[POS_W:0] - {1'b0, dep_ip_first_c5};
      mask_c6[pos] = dep_csum_en_c5 & ~offset_c6[POS_W] & (offset_c6[POS_W-1:0] < {1'b0, dep_ip_len_c5}) &
          (offset_c6 != CSUM_HI) & (offset_c6 != CSUM_LO);
    end
  end

  reg [N_POS-1:0] mask_c7;
  reg [POS_W-1:0] ip_first_c7;
  reg csum_en_c7;
  reg [SUM_W-1:0] ip_sum_c7;

  always @(posedge clk) begin
    if (load_even && dep_vld_c6) begin
      mask_c7 <= mask_c6;
      ip_first_c7 <= dep_ip_first_c5;
      csum_en_c7 <= dep_csum_en_c5;
      ip_sum_c7 <= dep_ip_sum_c5;
    end
  end

  // c7 low half, c8 high half: aligned words reduced to two rows
  reg [HALF_W-1:0] half_bytes_c7;
  reg [HALF-1:0] half_mask_c7;
  reg [N_ROW*SUM_W-1:0] row_c7;
  reg [2*SUM_W-1:0] pair_c7;

  always @(*) begin : sum_rows
    integer word;
    integer group;
    integer level;

    half_bytes_c7 = slot_phase ? dep_xbar_lo_c7 : dep_xbar_hi_c8;
    // the valid bits stop the tree from following the halves after the header has left
    half_mask_c7 = slot_phase ? mask_c7[HALF-1:0] & {HALF{dep_vld_c7}} :
        mask_c7[N_POS-1:HALF] & {HALF{dep_vld_c8}};
    row_c7 = {N_ROW * SUM_W{1'b0}};
    for (word = 0; word < N_WORD; word = word + 1) begin
      row_c7[word*SUM_W+:SUM_W] = {
        half_bytes_c7[2*word*8+:8] & {8{half_mask_c7[2*word]}},
        half_bytes_c7[(2*word+1)*8+:8] & {8{half_mask_c7[2*word+1]}}
      };
    end

    // four rows into two per group, in place
    for (level = 0; level < CSA_LVLS; level = level + 1) begin
      for (group = 0; group < N_ROW / 4; group = group + 1) begin
        if (group < ((N_ROW / 4) >> level)) begin
          pair_c7 = csa3(
            row_c7[4*group*SUM_W+:SUM_W],
            row_c7[(4*group+1)*SUM_W+:SUM_W],
            row_c7[(4*group+2)*SUM_W+:SUM_W]
          );
          pair_c7 =
              csa3(pair_c7[SUM_W-1:0], pair_c7[2*SUM_W-1:SUM_W], row_c7[(4*group+3)*SUM_W+:SUM_W]);
          row_c7[2*group*SUM_W+:2*SUM_W] = pair_c7;
        end
      end
    end
  end

  reg [2*SUM_W-1:0] rows_lo_c8;
  reg [2*SUM_W-1:0] rows_hi_c9;

  always @(posedge clk) begin
    if (load_odd && dep_vld_c7) rows_lo_c8 <= row_c7[2*SUM_W-1:0];
    if (load_even && dep_vld_c8) rows_hi_c9 <= row_c7[2*SUM_W-1:0];
  end

  // c8: checksum as emitted, both halves at hand
  wire [DATA_W-1:0] data_c8 = {dep_xbar_hi_c8, dep_xbar_lo_c7};
  wire [POS_W:0] csum_pos_c8 = {1'b0, ip_first_c7} + CSUM_HI;
  reg [SUM_W-1:0] csum_old_c8;

  always @(*) begin : old_csum
    integer pos;

    csum_old_c8 = {SUM_W{1'b0}};
    for (pos = 0; pos < N_POS; pos = pos + 1) begin
      if (csum_pos_c8 == pos[POS_W:0]) csum_old_c8[15:8] = data_c8[pos*8+:8];
      if (csum_pos_c8 + 1'b1 == pos[POS_W:0]) csum_old_c8[7:0] = data_c8[pos*8+:8];
    end
  end

  reg [DATA_W-1:0] data_c9;
  reg [SUM_W-1:0] csum_old_c9;
  reg [POS_W-1:0] ip_first_c9;
  reg csum_en_c9;
  reg [SUM_W-1:0] ip_sum_c9;

  always @(posedge clk) begin
    if (load_even && dep_vld_c8) begin
      data_c9 <= data_c8;
      csum_old_c9 <= csum_old_c8;
      ip_first_c9 <= ip_first_c7;
      csum_en_c9 <= csum_en_c7;
      ip_sum_c9 <= ip_sum_c7;
    end
  end

  // c9: ~(~HC + ~m + m'), an odd start swaps the bytes of the aligned sum
  reg [SUM_W-1:0] row0_c9;
  reg [SUM_W-1:0] row1_c9;
  reg [SUM_W-1:0] row2_c9;
  reg [SUM_W-1:0] row3_c9;
  reg [2*SUM_W-1:0] part0_c9;
  reg [2*SUM_W-1:0] part1_c9;
  reg [2*SUM_W-1:0] part2_c9;
  reg [2*SUM_W-1:0] part3_c9;
  reg [SUM_W:0] sum_c9;
  reg [SUM_W-1:0] sum_inc_c9;
  reg [SUM_W-1:0] fold_c9;

  always @(*) begin
    row0_c9 = rows_lo_c8[SUM_W-1:0];
    row1_c9 = rows_lo_c8[2*SUM_W-1:SUM_W];
    row2_c9 = rows_hi_c9[SUM_W-1:0];
    row3_c9 = rows_hi_c9[2*SUM_W-1:SUM_W];
    if (ip_first_c9[0]) begin
      row0_c9 = {row0_c9[7:0], row0_c9[15:8]};
      row1_c9 = {row1_c9[7:0], row1_c9[15:8]};
      row2_c9 = {row2_c9[7:0], row2_c9[15:8]};
      row3_c9 = {row3_c9[7:0], row3_c9[15:8]};
    end
    part0_c9 = csa3(~csum_old_c9, ~ip_sum_c9, row0_c9);
    part1_c9 = csa3(row1_c9, row2_c9, row3_c9);
    part2_c9 = csa3(part0_c9[SUM_W-1:0], part0_c9[2*SUM_W-1:SUM_W], part1_c9[SUM_W-1:0]);
    part3_c9 = csa3(part2_c9[SUM_W-1:0], part2_c9[2*SUM_W-1:SUM_W], part1_c9[2*SUM_W-1:SUM_W]);

    // end-around carry by carry select, the incremented sum cannot carry out twice
    sum_c9 = {1'b0, part3_c9[SUM_W-1:0]} + {1'b0, part3_c9[2*SUM_W-1:SUM_W]};
    sum_inc_c9 = part3_c9[SUM_W-1:0] + part3_c9[2*SUM_W-1:SUM_W] + 1'b1;
    fold_c9 = sum_c9[SUM_W] ? sum_inc_c9 : sum_c9[SUM_W-1:0];
  end

  reg [SUM_W-1:0] csum_new_c10;

  always @(posedge clk) begin
    if (load_odd && dep_vld_c9) csum_new_c10 <= ~fold_c9;
  end

  // c10: write the new checksum into the first copy
  wire [POS_W:0] csum_pos_c10 = {1'b0, ip_first_c9} + CSUM_HI;
  reg [DATA_W-1:0] data_c10;

  always @(*) begin : new_csum
    integer pos;

    data_c10 = data_c9;
    for (pos = 0; pos < N_POS; pos = pos + 1) begin
      if (csum_en_c9 && csum_pos_c10 == pos[POS_W:0]) data_c10[pos*8+:8] = csum_new_c10[15:8];
      if (csum_en_c9 && csum_pos_c10 + 1'b1 == pos[POS_W:0]) data_c10[pos*8+:8] = csum_new_c10[7:0];
    end
  end

  always @(posedge clk) begin
    if (load_even && dep_vld_c10) dep_data_c11 <= data_c10;
  end

endmodule
