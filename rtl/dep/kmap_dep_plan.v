module kmap_dep_plan (
    clk,
    slot_phase,
    slot_hold,
    dep_vld_i,
    dep_hv_i,
    dep_md_i,
    dep_vld_c1,
    dep_vld_c2,
    dep_vld_c3,
    dep_vld_c4,
    prs_fmap_b0,
    prs_fmap_b1,
    prs_hlen_b0,
    prs_hlen_b1,
    dep_order_b0,
    dep_order_b1,
    dep_csum_b0,
    dep_csum_b1,
    dep_total_c4,
    dep_epoch_c5,
    dep_byte_hdr_c5,
    dep_byte_off_c5,
    dep_byte_vld_c5,
    dep_live_c5,
    dep_csum_en_c5,
    dep_ip_first_c5,
    dep_ip_len_c5,
    dep_ip_sum_c5
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer ORDER_LVLS = 5;
  localparam integer SUM1_W = 8;
  localparam integer SUM3_W = 10;
  localparam integer N_POS = OUT_MAX_BYTES;
  localparam integer NIB = 16;
  localparam integer SUM_W = 16;
  localparam integer KEY_W = HDR_W + POS_W;
  localparam [HLEN_W-1:0] IPV4_MIN = 7'd20;

  input wire clk;
  input wire slot_phase;
  input wire slot_hold;
  input wire dep_vld_i;
  input wire [N_HDR-1:0] dep_hv_i;
  // verilator lint_off UNUSEDSIGNAL
  // only the epoch and the IPv4 fields are read here
  input wire [MD_W-1:0] dep_md_i;
  // verilator lint_on UNUSEDSIGNAL
  input wire dep_vld_c1;
  input wire dep_vld_c2;
  input wire dep_vld_c3;
  input wire dep_vld_c4;
  input wire [N_CONT*FM_W-1:0] prs_fmap_b0;
  input wire [N_CONT*FM_W-1:0] prs_fmap_b1;
  input wire [N_HDR*HLEN_W-1:0] prs_hlen_b0;
  input wire [N_HDR*HLEN_W-1:0] prs_hlen_b1;
  input wire [N_DEP_ORDER*DEP_SEL_W-1:0] dep_order_b0;
  input wire [N_DEP_ORDER*DEP_SEL_W-1:0] dep_order_b1;
  input wire dep_csum_b0;
  input wire dep_csum_b1;
  output reg [OUT_LEN_W-1:0] dep_total_c4;
  output reg dep_epoch_c5;
  output reg [N_POS*HDR_W-1:0] dep_byte_hdr_c5;
  output reg [N_POS*HLEN_W-1:0] dep_byte_off_c5;
  output reg [N_POS-1:0] dep_byte_vld_c5;
  output reg [PHV_BYTES-1:0] dep_live_c5;
  output reg dep_csum_en_c5;
  output reg [POS_W-1:0] dep_ip_first_c5;
  output reg [HLEN_W-1:0] dep_ip_len_c5;
  output reg [SUM_W-1:0] dep_ip_sum_c5;

  wire load_even = ~slot_hold & ~slot_phase;
  wire load_odd = ~slot_hold & slot_phase;

  // c0: emitted slot lengths, first prefix level
  reg [N_DEP_ORDER*DEP_SEL_W-1:0] order_c0;
  reg [N_HDR*HLEN_W-1:0] hlen_c0;
  reg [HDR_W-1:0] hdr_c0;
  reg [N_DEP_ORDER*HLEN_W-1:0] len_c0;
  reg [N_DEP_ORDER*SUM1_W-1:0] sum1_c0;
  reg [N_DEP_ORDER-1:0] nonzero_c0;
  reg [HLEN_W-1:0] ip_len_c0;
  reg ip_ok_c0;

  wire epoch_c0 = dep_md_i[MD_EPOCH];
  wire [HDR_W-1:0] ip_hdr_c0 = dep_md_i[MD_IPHDR_LO+:MD_IPHDR_W];

  always @(*) begin : slot_lengths
    integer slot;

    order_c0 = epoch_c0 ? dep_order_b1 : dep_order_b0;
    hlen_c0  = epoch_c0 ? prs_hlen_b1 : prs_hlen_b0;
    for (slot = 0; slot < N_DEP_ORDER; slot = slot + 1) begin
      hdr_c0 = order_c0[slot*DEP_SEL_W+:HDR_W];
      if (order_c0[slot*DEP_SEL_W+DEP_SEL_EN] && dep_hv_i[hdr_c0]) begin
        len_c0[slot*HLEN_W+:HLEN_W] = hlen_c0[hdr_c0*HLEN_W+:HLEN_W];
      end else begin
        len_c0[slot*HLEN_W+:HLEN_W] = {HLEN_W{1'b0}};
      end
      nonzero_c0[slot] = |len_c0[slot*HLEN_W+:HLEN_W];
    end
    for (slot = 0; slot < N_DEP_ORDER; slot = slot + 1) begin
      if (slot == 0) begin
        sum1_c0[slot*SUM1_W+:SUM1_W] = {1'b0, len_c0[slot*HLEN_W+:HLEN_W]};
      end else begin
        sum1_c0[slot*SUM1_W+:SUM1_W] = {1'b0, len_c0[slot*HLEN_W+:HLEN_W]} +
            {1'b0, len_c0[(slot-1)*HLEN_W+:HLEN_W]};
      end
    end
    ip_len_c0 = hlen_c0[ip_hdr_c0*HLEN_W+:HLEN_W];
    ip_ok_c0  = dep_md_i[MD_IPVLD] & (epoch_c0 ? dep_csum_b1 : dep_csum_b0) & (ip_len_c0 >= IPV4_MIN);
  end

  reg [N_DEP_ORDER*SUM1_W-1:0] sum1_c1;
  reg [N_DEP_ORDER-1:0] nonzero_c1;
  reg epoch_c1;
  reg ip_ok_c1;
  reg [HDR_W-1:0] ip_hdr_c1;
  reg [HLEN_W-1:0] ip_len_c1;
  reg [SUM_W-1:0] ip_sum_c1;

  always @(posedge clk) begin
    if (load_even && dep_vld_i) begin
      sum1_c1 <= sum1_c0;
      nonzero_c1 <= nonzero_c0;
      epoch_c1 <= epoch_c0;
      ip_ok_c1 <= ip_ok_c0;
      ip_hdr_c1 <= ip_hdr_c0;
      ip_len_c1 <= ip_len_c0;
      ip_sum_c1 <= dep_md_i[MD_IPSUM_LO+:MD_IPSUM_W];
    end
  end

  // c1: prefix levels 2 and 4
  reg [N_DEP_ORDER*(SUM1_W+1)-1:0] sum2_c1;
  reg [N_DEP_ORDER*SUM3_W-1:0] sum3_c1;

  always @(*) begin : prefix_2_4
    integer slot;

    for (slot = 0; slot < N_DEP_ORDER; slot = slot + 1) begin
      if (slot < 2) begin
        sum2_c1[slot*(SUM1_W+1)+:SUM1_W+1] = {1'b0, sum1_c1[slot*SUM1_W+:SUM1_W]};
      end else begin
        sum2_c1[slot*(SUM1_W+1)+:SUM1_W+1] = {1'b0, sum1_c1[slot*SUM1_W+:SUM1_W]} +
            {1'b0, sum1_c1[(slot-2)*SUM1_W+:SUM1_W]};
      end
    end
    for (slot = 0; slot < N_DEP_ORDER; slot = slot + 1) begin
      if (slot < 4) begin
        sum3_c1[slot*SUM3_W+:SUM3_W] = {1'b0, sum2_c1[slot*(SUM1_W+1)+:SUM1_W+1]};
      end else begin
        sum3_c1[slot*SUM3_W+:SUM3_W] = {1'b0, sum2_c1[slot*(SUM1_W+1)+:SUM1_W+1]} +
            {1'b0, sum2_c1[(slot-4)*(SUM1_W+1)+:SUM1_W+1]};
      end
    end
  end

  reg [N_DEP_ORDER*SUM3_W-1:0] sum3_c2;
  reg [N_DEP_ORDER-1:0] nonzero_c2;
  reg epoch_c2;

  always @(posedge clk) begin
    if (load_odd && dep_vld_c1) begin
      sum3_c2 <= sum3_c1;
      nonzero_c2 <= nonzero_c1;
      epoch_c2 <= epoch_c1;
    end
  end

  // c2: prefix levels 8 and 16, inclusive sums
  reg [N_DEP_ORDER*(SUM3_W+1)-1:0] sum4_c2;
  reg [ N_DEP_ORDER*OUT_LEN_W-1:0] sum5_c2;

  always @(*) begin : prefix_8_16
    integer slot;

    for (slot = 0; slot < N_DEP_ORDER; slot = slot + 1) begin
      if (slot < 8) begin
        sum4_c2[slot*(SUM3_W+1)+:SUM3_W+1] = {1'b0, sum3_c2[slot*SUM3_W+:SUM3_W]};
      end else begin
        sum4_c2[slot*(SUM3_W+1)+:SUM3_W+1] = {1'b0, sum3_c2[slot*SUM3_W+:SUM3_W]} +
            {1'b0, sum3_c2[(slot-8)*SUM3_W+:SUM3_W]};
      end
    end
    for (slot = 0; slot < N_DEP_ORDER; slot = slot + 1) begin
      if (slot < 16) begin
        sum5_c2[slot*OUT_LEN_W+:OUT_LEN_W] = {1'b0, sum4_c2[slot*(SUM3_W+1)+:SUM3_W+1]};
      end else begin
        sum5_c2[slot*OUT_LEN_W+:OUT_LEN_W] = {1'b0, sum4_c2[slot*(SUM3_W+1)+:SUM3_W+1]} +
            {1'b0, sum4_c2[(slot-16)*(SUM3_W+1)+:SUM3_W+1]};
      end
    end
  end

  reg [N_DEP_ORDER*OUT_LEN_W-1:0] sum5_c3;
  reg [N_DEP_ORDER-1:0] nonzero_c3;
  reg epoch_c3;
  reg ip_ok_c3;
  reg [HDR_W-1:0] ip_hdr_c3;
  reg [HLEN_W-1:0] ip_len_c3;
  reg [SUM_W-1:0] ip_sum_c3;

  always @(posedge clk) begin
    if (load_even && dep_vld_c2) begin
      sum5_c3 <= sum5_c2;
      nonzero_c3 <= nonzero_c2;
      epoch_c3 <= epoch_c2;
      ip_ok_c3 <= ip_ok_c1;
      ip_hdr_c3 <= ip_hdr_c1;
      ip_len_c3 <= ip_len_c1;
      ip_sum_c3 <= ip_sum_c1;
    end
  end

  // c3: segment starts per output byte, first copy of the IPv4 header
  reg [N_DEP_ORDER*DEP_SEL_W-1:0] order_c3;
  reg [N_DEP_ORDER*OUT_LEN_W-1:0] base_c3;
  reg [N_DEP_ORDER-1:0] start_c3;
  reg [N_DEP_ORDER*NIB-1:0] base_hi_c3;
  reg [N_DEP_ORDER*NIB-1:0] base_lo_c3;
  wire [N_POS-1:0] mark_c3;
  wire [N_POS*HDR_W-1:0] mark_hdr_c3;
  reg [N_DEP_ORDER-1:0] ip_hit_c3;
  reg [N_DEP_ORDER*POS_W-1:0] ip_base_c3;
  reg ip_found_c3;
  reg [POS_W-1:0] ip_first_c3;

  always @(*) begin : slot_starts
    integer slot;
    integer level;

    order_c3 = epoch_c3 ? dep_order_b1 : dep_order_b0;
    for (slot = 0; slot < N_DEP_ORDER; slot = slot + 1) begin
      if (slot == 0) begin
        base_c3[slot*OUT_LEN_W+:OUT_LEN_W] = {OUT_LEN_W{1'b0}};
      end else begin
        base_c3[slot*OUT_LEN_W+:OUT_LEN_W] = sum5_c3[(slot-1)*OUT_LEN_W+:OUT_LEN_W];
      end
      start_c3[slot] = nonzero_c3[slot] & ~|base_c3[slot*OUT_LEN_W+POS_W+:OUT_LEN_W-POS_W];
      base_hi_c3[slot*NIB+:NIB] = {{NIB - 1{1'b0}}, 1'b1} << base_c3[slot*OUT_LEN_W+4+:4];
      base_lo_c3[slot*NIB+:NIB] = {{NIB - 1{1'b0}}, 1'b1} << base_c3[slot*OUT_LEN_W+:4];
      ip_hit_c3[slot] = nonzero_c3[slot] & (order_c3[slot*DEP_SEL_W+:HDR_W] == ip_hdr_c3);
      ip_base_c3[slot*POS_W+:POS_W] = base_c3[slot*OUT_LEN_W+:POS_W];
    end

    // lowest hitting slot, as a tree
    for (level = 0; level < ORDER_LVLS; level = level + 1) begin
      for (slot = 0; slot < N_DEP_ORDER / 2; slot = slot + 1) begin
        if (slot < (N_DEP_ORDER >> (level + 1))) begin
          if (!ip_hit_c3[2*slot]) begin
            ip_base_c3[slot*POS_W+:POS_W] = ip_base_c3[(2*slot+1)*POS_W+:POS_W];
          end else begin
            ip_base_c3[slot*POS_W+:POS_W] = ip_base_c3[2*slot*POS_W+:POS_W];
          end
          ip_hit_c3[slot] = ip_hit_c3[2*slot] | ip_hit_c3[2*slot+1];
        end
      end
    end
    ip_found_c3 = ip_hit_c3[0];
    ip_first_c3 = ip_base_c3[POS_W-1:0];
  end

  // at most one slot of nonzero length starts at any byte
  genvar g;

  generate
    for (g = 0; g < N_POS; g = g + 1) begin : g_mark
      reg mark;
      reg [HDR_W-1:0] mark_hdr;
      reg hit;
      integer k;

      always @(*) begin
        mark = 1'b0;
        mark_hdr = {HDR_W{1'b0}};
        for (k = 0; k < N_DEP_ORDER; k = k + 1) begin
          hit = start_c3[k] & base_hi_c3[k*NIB+(g>>4)] & base_lo_c3[k*NIB+(g&(NIB-1))];
          mark = mark | hit;
          mark_hdr = mark_hdr | ({HDR_W{hit}} & order_c3[k*DEP_SEL_W+:HDR_W]);
        end
      end

      assign mark_c3[g] = mark;
      assign mark_hdr_c3[g*HDR_W+:HDR_W] = mark_hdr;
    end
  endgenerate

  reg [N_POS-1:0] mark_c4;
  reg [N_POS*HDR_W-1:0] mark_hdr_c4;
  reg epoch_c4;
  reg csum_en_c4;
  reg [POS_W-1:0] ip_first_c4;
  reg [HLEN_W-1:0] ip_len_c4;
  reg [SUM_W-1:0] ip_sum_c4;

  always @(posedge clk) begin
    if (load_odd && dep_vld_c3) begin
      mark_c4 <= mark_c3;
      mark_hdr_c4 <= mark_hdr_c3;
      dep_total_c4 <= sum5_c3[(N_DEP_ORDER-1)*OUT_LEN_W+:OUT_LEN_W];
      epoch_c4 <= epoch_c3;
      csum_en_c4 <= ip_ok_c3 & ip_found_c3;
      ip_first_c4 <= ip_first_c3;
      ip_len_c4 <= ip_len_c3;
      ip_sum_c4 <= ip_sum_c3;
    end
  end

  // c4: segmented scan gives every byte its header and offset
  reg [N_POS-1:0] scan_found_c4;
  reg [N_POS*KEY_W-1:0] scan_key_c4;
  reg [POS_W-1:0] pos_c4;
  reg [HLEN_W-1:0] offset_c4;
  reg [N_POS*HDR_W-1:0] byte_hdr_c4;
  reg [N_POS*HLEN_W-1:0] byte_off_c4;
  reg [N_POS-1:0] byte_vld_c4;

  always @(*) begin : byte_scan
    integer pos;
    integer step;

    for (pos = 0; pos < N_POS; pos = pos + 1) begin
      pos_c4 = pos[POS_W-1:0];
      scan_found_c4[pos] = mark_c4[pos];
      scan_key_c4[pos*KEY_W+:KEY_W] = {mark_hdr_c4[pos*HDR_W+:HDR_W], pos_c4};
    end

    // descending order keeps every level reading the previous one
    for (step = 1; step < N_POS; step = step << 1) begin
      for (pos = N_POS - 1; pos >= step; pos = pos - 1) begin
        if (!scan_found_c4[pos]) begin
          scan_found_c4[pos] = scan_found_c4[pos-step];
          scan_key_c4[pos*KEY_W+:KEY_W] = scan_key_c4[(pos-step)*KEY_W+:KEY_W];
        end
      end
    end

    for (pos = 0; pos < N_POS; pos = pos + 1) begin
      pos_c4 = pos[POS_W-1:0];
      offset_c4 = pos_c4[HLEN_W-1:0] - scan_key_c4[pos*KEY_W+:HLEN_W];
      byte_hdr_c4[pos*HDR_W+:HDR_W] = scan_key_c4[pos*KEY_W+POS_W+:HDR_W];
      byte_off_c4[pos*HLEN_W+:HLEN_W] = offset_c4;
      byte_vld_c4[pos] = {{OUT_LEN_W - POS_W{1'b0}}, pos_c4} < dep_total_c4;
    end
  end

  // c4: container bytes that fall inside their header
  reg [N_CONT*FM_W-1:0] fmap_c4;
  reg [N_HDR*HLEN_W-1:0] hlen_c4;
  reg [FM_W-1:0] entry_c4;
  reg [N_CONT*HLEN_W-1:0] cont_hlen_c4;
  reg [HLEN_W:0] byte_end_c4;
  reg [PHV_BYTES-1:0] live_c4;

  always @(*) begin : live_bytes
    integer cont;
    integer src;
    // verilator lint_off UNUSEDSIGNAL
    // the lane is below four, its low bits reach the sum
    integer lane;
    // verilator lint_on UNUSEDSIGNAL

    fmap_c4 = epoch_c4 ? prs_fmap_b1 : prs_fmap_b0;
    hlen_c4 = epoch_c4 ? prs_hlen_b1 : prs_hlen_b0;
    for (cont = 0; cont < N_CONT; cont = cont + 1) begin
      entry_c4 = fmap_c4[cont*FM_W+:FM_W];
      cont_hlen_c4[cont*HLEN_W+:HLEN_W] = hlen_c4[entry_c4[FM_HDR_LO+:HDR_W]*HLEN_W+:HLEN_W];
    end
    for (src = 0; src < PHV_BYTES; src = src + 1) begin
      if (src < PHV_H_BYTE) begin
        cont = src;
        lane = 0;
      end else if (src < PHV_W_BYTE) begin
        cont = CONT_H_BASE + ((src - PHV_H_BYTE) >> 1);
        lane = 1 - ((src - PHV_H_BYTE) & 1);
      end else begin
        cont = CONT_W_BASE + ((src - PHV_W_BYTE) >> 2);
        lane = 3 - ((src - PHV_W_BYTE) & 3);
      end
      entry_c4 = fmap_c4[cont*FM_W+:FM_W];
      byte_end_c4 = {1'b0, entry_c4[FM_OFF_LO+:FM_OFF_W]} + lane[HLEN_W:0];
      live_c4[src] = entry_c4[FM_EN] & ~entry_c4[FM_META] & (byte_end_c4 < {1'b0, cont_hlen_c4[cont*HLEN_W+:HLEN_W]});
    end
  end

  always @(posedge clk) begin
    if (load_even && dep_vld_c4) begin
      dep_epoch_c5 <= epoch_c4;
      dep_byte_hdr_c5 <= byte_hdr_c4;
      dep_byte_off_c5 <= byte_off_c4;
      dep_byte_vld_c5 <= byte_vld_c4;
      dep_live_c5 <= live_c4;
      dep_csum_en_c5 <= csum_en_c4;
      dep_ip_first_c5 <= ip_first_c4;
      dep_ip_len_c5 <= ip_len_c4;
      dep_ip_sum_c5 <= ip_sum_c4;
    end
  end

endmodule
