module kmap_dep_csum (
    gclk_c7,
    gclk_c8,
    gclk_c9,
    gclk_c10,
    gclk_c11,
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
  localparam integer HALF_BYTES = N_POS / 2;
  localparam integer HALF_W = HALF_BYTES * 8;
  localparam integer DATA_W = N_POS * 8;
  localparam integer SUM_W = 16;
  localparam integer N_WORD = HALF_BYTES / 2;
  localparam integer N_ROW = 64;
  localparam integer CSA_LVLS = 5;
  localparam [POS_W:0] CSUM_MSB_POS = IPV4_CSUM_MSB[POS_W:0];
  localparam [POS_W:0] CSUM_LSB_POS = IPV4_CSUM_LSB[POS_W:0];

  input wire gclk_c7;
  input wire gclk_c8;
  input wire gclk_c9;
  input wire gclk_c10;
  input wire gclk_c11;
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

  wire dep_load_even = ~slot_hold & ~slot_phase;
  wire dep_load_odd = ~slot_hold & slot_phase;

  // one's complement 3:2 compressor, the carry out of bit 15 wraps to bit 0
  function automatic [2*SUM_W-1:0] csa3;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input [SUM_W-1:0] c;
    reg [SUM_W-1:0] majority;
    begin
      majority = (a & b) | (a & c) | (b & c);
      csa3 = {majority[SUM_W-2:0], majority[SUM_W-1], a ^ b ^ c};
    end
  endfunction

  // c6: summed header bytes
  reg [  POS_W:0] csum_offset_c6;
  reg [N_POS-1:0] csum_mask_c6;

  always @(*) begin : sum_mask
    integer pos;

    for (pos = 0; pos < N_POS; pos = pos + 1) begin
      csum_offset_c6 = pos[POS_W:0] - {1'b0, dep_ip_first_c5};
      csum_mask_c6[pos] = dep_csum_en_c5 & ~csum_offset_c6[POS_W] &
          (csum_offset_c6[POS_W-1:0] < {1'b0, dep_ip_len_c5}) &
          (csum_offset_c6 != CSUM_MSB_POS) & (csum_offset_c6 != CSUM_LSB_POS);
    end
  end

  reg [N_POS-1:0] csum_mask_c7;
  reg [POS_W-1:0] csum_ip_first_c7;
  reg csum_en_c7;
  reg [SUM_W-1:0] csum_ip_sum_c7;

  always @(posedge gclk_c7) begin
    if (dep_load_even && dep_vld_c6) begin
      csum_mask_c7 <= csum_mask_c6;
      csum_ip_first_c7 <= dep_ip_first_c5;
      csum_en_c7 <= dep_csum_en_c5;
      csum_ip_sum_c7 <= dep_ip_sum_c5;
    end
  end

  // c7 and c8: row reduction
  wire csum_use_lo_c7 = slot_phase & dep_vld_c7;
  wire csum_use_hi_c8 = ~slot_phase & dep_vld_c8;
  reg [HALF_W-1:0] csum_half_bytes_c7;
  reg [HALF_BYTES-1:0] csum_half_mask_c7;
  reg [N_ROW*SUM_W-1:0] csum_row_c7;
  reg [2*SUM_W-1:0] csum_pair_c7;

  always @(*) begin : sum_rows
    integer word;
    integer group;
    integer level;

    // The half select stays on the low half and the mask at zero in a cycle
    // that loads no row register, so the tree holds still between headers.
    csum_half_bytes_c7 = csum_use_hi_c8 ? dep_xbar_hi_c8 : dep_xbar_lo_c7;
    csum_half_mask_c7  = (csum_mask_c7[HALF_BYTES-1:0] & {HALF_BYTES{csum_use_lo_c7}}) |
        (csum_mask_c7[N_POS-1:HALF_BYTES] & {HALF_BYTES{csum_use_hi_c8}});
    csum_row_c7 = {N_ROW * SUM_W{1'b0}};
    for (word = 0; word < N_WORD; word = word + 1) begin
      csum_row_c7[word*SUM_W+:SUM_W] = {
        csum_half_bytes_c7[2*word*8+:8] & {8{csum_half_mask_c7[2*word]}},
        csum_half_bytes_c7[(2*word+1)*8+:8] & {8{csum_half_mask_c7[2*word+1]}}
      };
    end

    // in-place row reduction
    for (level = 0; level < CSA_LVLS; level = level + 1) begin
      for (group = 0; group < N_ROW / 4; group = group + 1) begin
        if (group < ((N_ROW / 4) >> level)) begin
          csum_pair_c7 = csa3(
            csum_row_c7[4*group*SUM_W+:SUM_W],
            csum_row_c7[(4*group+1)*SUM_W+:SUM_W],
            csum_row_c7[(4*group+2)*SUM_W+:SUM_W]
          );
          csum_pair_c7 = csa3(
            csum_pair_c7[SUM_W-1:0],
            csum_pair_c7[2*SUM_W-1:SUM_W],
            csum_row_c7[(4*group+3)*SUM_W+:SUM_W]
          );
          csum_row_c7[2*group*SUM_W+:2*SUM_W] = csum_pair_c7;
        end
      end
    end
  end

  reg [2*SUM_W-1:0] csum_rows_lo_c8;
  reg [2*SUM_W-1:0] csum_rows_hi_c9;

  always @(posedge gclk_c8) begin
    if (dep_load_odd && dep_vld_c7) begin
      csum_rows_lo_c8 <= csum_row_c7[2*SUM_W-1:0];
    end
  end

  always @(posedge gclk_c9) begin
    if (dep_load_even && dep_vld_c8) begin
      csum_rows_hi_c9 <= csum_row_c7[2*SUM_W-1:0];
    end
  end

  // c8: old checksum
  wire [DATA_W-1:0] csum_data_c8 = {dep_xbar_hi_c8, dep_xbar_lo_c7};
  wire [POS_W:0] csum_pos_c8 = {1'b0, csum_ip_first_c7} + CSUM_MSB_POS;
  reg [SUM_W-1:0] csum_old_c8;

  always @(*) begin : old_csum
    integer pos;

    csum_old_c8 = {SUM_W{1'b0}};
    for (pos = 0; pos < N_POS; pos = pos + 1) begin
      if (csum_pos_c8 == pos[POS_W:0]) begin
        csum_old_c8[15:8] = csum_data_c8[pos*8+:8];
      end
      if (csum_pos_c8 + 1'b1 == pos[POS_W:0]) begin
        csum_old_c8[7:0] = csum_data_c8[pos*8+:8];
      end
    end
  end

  reg [DATA_W-1:0] csum_data_c9;
  reg [SUM_W-1:0] csum_old_c9;
  reg [POS_W-1:0] csum_ip_first_c9;
  reg csum_en_c9;
  reg [SUM_W-1:0] csum_ip_sum_c9;

  always @(posedge gclk_c9) begin
    if (dep_load_even && dep_vld_c8) begin
      csum_data_c9 <= csum_data_c8;
      csum_old_c9 <= csum_old_c8;
      csum_ip_first_c9 <= csum_ip_first_c7;
      csum_en_c9 <= csum_en_c7;
      csum_ip_sum_c9 <= csum_ip_sum_c7;
    end
  end

  // c9: ~(~HC + ~m + m'), an odd start swaps the bytes of the aligned sum
  reg [SUM_W-1:0] csum_row0_c9;
  reg [SUM_W-1:0] csum_row1_c9;
  reg [SUM_W-1:0] csum_row2_c9;
  reg [SUM_W-1:0] csum_row3_c9;
  reg [2*SUM_W-1:0] csum_part0_c9;
  reg [2*SUM_W-1:0] csum_part1_c9;
  reg [2*SUM_W-1:0] csum_part2_c9;
  reg [2*SUM_W-1:0] csum_part3_c9;
  reg [SUM_W:0] csum_total_c9;
  reg [SUM_W-1:0] csum_total_inc_c9;
  reg [SUM_W-1:0] csum_fold_c9;

  always @(*) begin
    csum_row0_c9 = csum_rows_lo_c8[SUM_W-1:0];
    csum_row1_c9 = csum_rows_lo_c8[2*SUM_W-1:SUM_W];
    csum_row2_c9 = csum_rows_hi_c9[SUM_W-1:0];
    csum_row3_c9 = csum_rows_hi_c9[2*SUM_W-1:SUM_W];
    if (csum_ip_first_c9[0]) begin
      csum_row0_c9 = {csum_row0_c9[7:0], csum_row0_c9[15:8]};
      csum_row1_c9 = {csum_row1_c9[7:0], csum_row1_c9[15:8]};
      csum_row2_c9 = {csum_row2_c9[7:0], csum_row2_c9[15:8]};
      csum_row3_c9 = {csum_row3_c9[7:0], csum_row3_c9[15:8]};
    end
    csum_part0_c9 = csa3(~csum_old_c9, ~csum_ip_sum_c9, csum_row0_c9);
    csum_part1_c9 = csa3(csum_row1_c9, csum_row2_c9, csum_row3_c9);
    csum_part2_c9 =
        csa3(csum_part0_c9[SUM_W-1:0], csum_part0_c9[2*SUM_W-1:SUM_W], csum_part1_c9[SUM_W-1:0]);
    csum_part3_c9 = csa3(csum_part2_c9[SUM_W-1:0], csum_part2_c9[2*SUM_W-1:SUM_W],
                         csum_part1_c9[2*SUM_W-1:SUM_W]);

    // end-around carry by carry select, the incremented sum cannot carry out twice
    csum_total_c9 = {1'b0, csum_part3_c9[SUM_W-1:0]} + {1'b0, csum_part3_c9[2*SUM_W-1:SUM_W]};
    csum_total_inc_c9 = csum_part3_c9[SUM_W-1:0] + csum_part3_c9[2*SUM_W-1:SUM_W] + 1'b1;
    csum_fold_c9 = csum_total_c9[SUM_W] ? csum_total_inc_c9 : csum_total_c9[SUM_W-1:0];
  end

  reg [SUM_W-1:0] csum_new_c10;

  always @(posedge gclk_c10) begin
    if (dep_load_odd && dep_vld_c9) begin
      csum_new_c10 <= ~csum_fold_c9;
    end
  end

  // c10: new checksum
  wire [POS_W:0] csum_pos_c10 = {1'b0, csum_ip_first_c9} + CSUM_MSB_POS;
  reg [DATA_W-1:0] csum_data_c10;

  always @(*) begin : new_csum
    integer pos;

    csum_data_c10 = csum_data_c9;
    for (pos = 0; pos < N_POS; pos = pos + 1) begin
      if (csum_en_c9 && csum_pos_c10 == pos[POS_W:0]) begin
        csum_data_c10[pos*8+:8] = csum_new_c10[15:8];
      end
      if (csum_en_c9 && csum_pos_c10 + 1'b1 == pos[POS_W:0]) begin
        csum_data_c10[pos*8+:8] = csum_new_c10[7:0];
      end
    end
  end

  always @(posedge gclk_c11) begin
    if (dep_load_even && dep_vld_c10) begin
      dep_data_c11 <= csum_data_c10;
    end
  end

endmodule
