module kmap_dep_plan (
    gclk_c1,
    gclk_c2,
    gclk_c3,
    gclk_c4,
    gclk_c5,
    slot_phase,
    slot_hold,
    dep_vld_i,
    dep_hv_i,
    dep_md_i,
    dep_vld_c1,
    dep_vld_c2,
    dep_vld_c3,
    dep_vld_c4,
    dep_fmap_b0,
    dep_fmap_b1,
    dep_hlen_b0,
    dep_hlen_b1,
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
  localparam integer DECODE_W = 16;
  localparam integer SUM_W = 16;
  localparam integer KEY_W = HDR_W + POS_W;
  localparam [HLEN_W-1:0] IPV4_MIN = 7'd20;

  input wire gclk_c1;
  input wire gclk_c2;
  input wire gclk_c3;
  input wire gclk_c4;
  input wire gclk_c5;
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
  input wire [N_CONT*FM_W-1:0] dep_fmap_b0;
  input wire [N_CONT*FM_W-1:0] dep_fmap_b1;
  input wire [N_HDR*HLEN_W-1:0] dep_hlen_b0;
  input wire [N_HDR*HLEN_W-1:0] dep_hlen_b1;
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

  wire dep_load_even = ~slot_hold & ~slot_phase;
  wire dep_load_odd = ~slot_hold & slot_phase;

  // c0: slot lengths
  reg [N_DEP_ORDER*DEP_SEL_W-1:0] plan_order_c0;
  reg [N_HDR*HLEN_W-1:0] plan_hlen_c0;
  reg [HDR_W-1:0] plan_hdr_c0;
  reg [N_DEP_ORDER*HLEN_W-1:0] plan_len_c0;
  reg [N_DEP_ORDER*SUM1_W-1:0] plan_sum1_c0;
  reg [N_DEP_ORDER-1:0] plan_nonzero_c0;
  reg [HLEN_W-1:0] plan_ip_len_c0;
  reg plan_ip_ok_c0;

  wire plan_epoch_c0 = dep_md_i[MD_EPOCH];
  wire [HDR_W-1:0] plan_ip_hdr_c0 = dep_md_i[MD_IPHDR_LO+:MD_IPHDR_W];

  always @(*) begin : slot_lengths
    integer slot;

    plan_order_c0 = plan_epoch_c0 ? dep_order_b1 : dep_order_b0;
    plan_hlen_c0  = plan_epoch_c0 ? dep_hlen_b1 : dep_hlen_b0;
    for (slot = 0; slot < N_DEP_ORDER; slot = slot + 1) begin
      plan_hdr_c0 = plan_order_c0[slot*DEP_SEL_W+:HDR_W];
      if (plan_order_c0[slot*DEP_SEL_W+DEP_SEL_EN] && dep_hv_i[plan_hdr_c0]) begin
        plan_len_c0[slot*HLEN_W+:HLEN_W] = plan_hlen_c0[plan_hdr_c0*HLEN_W+:HLEN_W];
      end else begin
        plan_len_c0[slot*HLEN_W+:HLEN_W] = {HLEN_W{1'b0}};
      end
      plan_nonzero_c0[slot] = |plan_len_c0[slot*HLEN_W+:HLEN_W];
    end
    for (slot = 0; slot < N_DEP_ORDER; slot = slot + 1) begin
      if (slot == 0) begin
        plan_sum1_c0[slot*SUM1_W+:SUM1_W] = {1'b0, plan_len_c0[slot*HLEN_W+:HLEN_W]};
      end else begin
        plan_sum1_c0[slot*SUM1_W+:SUM1_W] = {1'b0, plan_len_c0[slot*HLEN_W+:HLEN_W]} +
            {1'b0, plan_len_c0[(slot-1)*HLEN_W+:HLEN_W]};
      end
    end
    plan_ip_len_c0 = plan_hlen_c0[plan_ip_hdr_c0*HLEN_W+:HLEN_W];
    plan_ip_ok_c0  = dep_md_i[MD_IPVLD] & (plan_epoch_c0 ? dep_csum_b1 : dep_csum_b0) &
        (plan_ip_len_c0 >= IPV4_MIN);
  end

  reg [N_DEP_ORDER*SUM1_W-1:0] plan_sum1_c1;
  reg [N_DEP_ORDER-1:0] plan_nonzero_c1;
  reg plan_epoch_c1;
  reg plan_ip_ok_c1;
  reg [HDR_W-1:0] plan_ip_hdr_c1;
  reg [HLEN_W-1:0] plan_ip_len_c1;
  reg [SUM_W-1:0] plan_ip_sum_c1;

  always @(posedge gclk_c1) begin
    if (dep_load_even && dep_vld_i) begin
      plan_sum1_c1 <= plan_sum1_c0;
      plan_nonzero_c1 <= plan_nonzero_c0;
      plan_epoch_c1 <= plan_epoch_c0;
      plan_ip_ok_c1 <= plan_ip_ok_c0;
      plan_ip_hdr_c1 <= plan_ip_hdr_c0;
      plan_ip_len_c1 <= plan_ip_len_c0;
      plan_ip_sum_c1 <= dep_md_i[MD_IPSUM_LO+:MD_IPSUM_W];
    end
  end

  // c1: prefix levels 2 and 4
  reg [N_DEP_ORDER*(SUM1_W+1)-1:0] plan_sum2_c1;
  reg [N_DEP_ORDER*SUM3_W-1:0] plan_sum3_c1;

  always @(*) begin : prefix_2_4
    integer slot;

    for (slot = 0; slot < N_DEP_ORDER; slot = slot + 1) begin
      if (slot < 2) begin
        plan_sum2_c1[slot*(SUM1_W+1)+:SUM1_W+1] = {1'b0, plan_sum1_c1[slot*SUM1_W+:SUM1_W]};
      end else begin
        plan_sum2_c1[slot*(SUM1_W+1)+:SUM1_W+1] = {1'b0, plan_sum1_c1[slot*SUM1_W+:SUM1_W]} +
            {1'b0, plan_sum1_c1[(slot-2)*SUM1_W+:SUM1_W]};
      end
    end
    for (slot = 0; slot < N_DEP_ORDER; slot = slot + 1) begin
      if (slot < 4) begin
        plan_sum3_c1[slot*SUM3_W+:SUM3_W] = {1'b0, plan_sum2_c1[slot*(SUM1_W+1)+:SUM1_W+1]};
      end else begin
        plan_sum3_c1[slot*SUM3_W+:SUM3_W] = {1'b0, plan_sum2_c1[slot*(SUM1_W+1)+:SUM1_W+1]} +
            {1'b0, plan_sum2_c1[(slot-4)*(SUM1_W+1)+:SUM1_W+1]};
      end
    end
  end

  reg [N_DEP_ORDER*SUM3_W-1:0] plan_sum3_c2;
  reg [N_DEP_ORDER-1:0] plan_nonzero_c2;
  reg plan_epoch_c2;

  always @(posedge gclk_c2) begin
    if (dep_load_odd && dep_vld_c1) begin
      plan_sum3_c2 <= plan_sum3_c1;
      plan_nonzero_c2 <= plan_nonzero_c1;
      plan_epoch_c2 <= plan_epoch_c1;
    end
  end

  // c2: prefix levels 8 and 16
  reg [N_DEP_ORDER*(SUM3_W+1)-1:0] plan_sum4_c2;
  reg [ N_DEP_ORDER*OUT_LEN_W-1:0] plan_sum5_c2;

  always @(*) begin : prefix_8_16
    integer slot;

    for (slot = 0; slot < N_DEP_ORDER; slot = slot + 1) begin
      if (slot < 8) begin
        plan_sum4_c2[slot*(SUM3_W+1)+:SUM3_W+1] = {1'b0, plan_sum3_c2[slot*SUM3_W+:SUM3_W]};
      end else begin
        plan_sum4_c2[slot*(SUM3_W+1)+:SUM3_W+1] = {1'b0, plan_sum3_c2[slot*SUM3_W+:SUM3_W]} +
            {1'b0, plan_sum3_c2[(slot-8)*SUM3_W+:SUM3_W]};
      end
    end
    for (slot = 0; slot < N_DEP_ORDER; slot = slot + 1) begin
      if (slot < 16) begin
        plan_sum5_c2[slot*OUT_LEN_W+:OUT_LEN_W] = {1'b0, plan_sum4_c2[slot*(SUM3_W+1)+:SUM3_W+1]};
      end else begin
        plan_sum5_c2[slot*OUT_LEN_W+:OUT_LEN_W] = {1'b0, plan_sum4_c2[slot*(SUM3_W+1)+:SUM3_W+1]} +
            {1'b0, plan_sum4_c2[(slot-16)*(SUM3_W+1)+:SUM3_W+1]};
      end
    end
  end

  reg [N_DEP_ORDER*OUT_LEN_W-1:0] plan_sum5_c3;
  reg [N_DEP_ORDER-1:0] plan_nonzero_c3;
  reg plan_epoch_c3;
  reg plan_ip_ok_c3;
  reg [HDR_W-1:0] plan_ip_hdr_c3;
  reg [HLEN_W-1:0] plan_ip_len_c3;
  reg [SUM_W-1:0] plan_ip_sum_c3;

  always @(posedge gclk_c3) begin
    if (dep_load_even && dep_vld_c2) begin
      plan_sum5_c3 <= plan_sum5_c2;
      plan_nonzero_c3 <= plan_nonzero_c2;
      plan_epoch_c3 <= plan_epoch_c2;
      plan_ip_ok_c3 <= plan_ip_ok_c1;
      plan_ip_hdr_c3 <= plan_ip_hdr_c1;
      plan_ip_len_c3 <= plan_ip_len_c1;
      plan_ip_sum_c3 <= plan_ip_sum_c1;
    end
  end

  // c3: segment starts
  reg [N_DEP_ORDER*DEP_SEL_W-1:0] plan_order_c3;
  reg [N_DEP_ORDER*OUT_LEN_W-1:0] plan_base_c3;
  reg [N_DEP_ORDER-1:0] plan_start_c3;
  reg [N_DEP_ORDER*DECODE_W-1:0] plan_base_hi_c3;
  reg [N_DEP_ORDER*DECODE_W-1:0] plan_base_lo_c3;
  wire [N_POS-1:0] plan_mark_c3;
  wire [N_POS*HDR_W-1:0] plan_mark_hdr_c3;
  reg [N_DEP_ORDER-1:0] plan_ip_hit_c3;
  reg [N_DEP_ORDER*POS_W-1:0] plan_ip_base_c3;
  reg plan_ip_found_c3;
  reg [POS_W-1:0] plan_ip_first_c3;

  always @(*) begin : slot_starts
    integer slot;
    integer level;

    plan_order_c3 = plan_epoch_c3 ? dep_order_b1 : dep_order_b0;
    for (slot = 0; slot < N_DEP_ORDER; slot = slot + 1) begin
      if (slot == 0) begin
        plan_base_c3[slot*OUT_LEN_W+:OUT_LEN_W] = {OUT_LEN_W{1'b0}};
      end else begin
        plan_base_c3[slot*OUT_LEN_W+:OUT_LEN_W] = plan_sum5_c3[(slot-1)*OUT_LEN_W+:OUT_LEN_W];
      end
      plan_start_c3[slot] = plan_nonzero_c3[slot] &
          ~|plan_base_c3[slot*OUT_LEN_W+POS_W+:OUT_LEN_W-POS_W];
      plan_base_hi_c3[slot*DECODE_W+:DECODE_W] = {{DECODE_W - 1{1'b0}}, 1'b1} <<
          plan_base_c3[slot*OUT_LEN_W+4+:4];
      plan_base_lo_c3[slot*DECODE_W+:DECODE_W] = {{DECODE_W - 1{1'b0}}, 1'b1} <<
          plan_base_c3[slot*OUT_LEN_W+:4];
      plan_ip_hit_c3[slot] = plan_nonzero_c3[slot] & (plan_order_c3[slot*DEP_SEL_W+:HDR_W] ==
          plan_ip_hdr_c3);
      plan_ip_base_c3[slot*POS_W+:POS_W] = plan_base_c3[slot*OUT_LEN_W+:POS_W];
    end

    // lowest hitting slot
    for (level = 0; level < ORDER_LVLS; level = level + 1) begin
      for (slot = 0; slot < N_DEP_ORDER / 2; slot = slot + 1) begin
        if (slot < (N_DEP_ORDER >> (level + 1))) begin
          if (!plan_ip_hit_c3[2*slot]) begin
            plan_ip_base_c3[slot*POS_W+:POS_W] = plan_ip_base_c3[(2*slot+1)*POS_W+:POS_W];
          end else begin
            plan_ip_base_c3[slot*POS_W+:POS_W] = plan_ip_base_c3[2*slot*POS_W+:POS_W];
          end
          plan_ip_hit_c3[slot] = plan_ip_hit_c3[2*slot] | plan_ip_hit_c3[2*slot+1];
        end
      end
    end
    plan_ip_found_c3 = plan_ip_hit_c3[0];
    plan_ip_first_c3 = plan_ip_base_c3[POS_W-1:0];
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
          hit = plan_start_c3[k] & plan_base_hi_c3[k*DECODE_W+(g>>4)] &
              plan_base_lo_c3[k*DECODE_W+(g&(DECODE_W-1))];
          mark = mark | hit;
          mark_hdr = mark_hdr | ({HDR_W{hit}} & plan_order_c3[k*DEP_SEL_W+:HDR_W]);
        end
      end

      assign plan_mark_c3[g] = mark;
      assign plan_mark_hdr_c3[g*HDR_W+:HDR_W] = mark_hdr;
    end
  endgenerate

  reg [N_POS-1:0] plan_mark_c4;
  reg [N_POS*HDR_W-1:0] plan_mark_hdr_c4;
  reg plan_epoch_c4;
  reg csum_en_c4;
  reg [POS_W-1:0] plan_ip_first_c4;
  reg [HLEN_W-1:0] plan_ip_len_c4;
  reg [SUM_W-1:0] plan_ip_sum_c4;

  always @(posedge gclk_c4) begin
    if (dep_load_odd && dep_vld_c3) begin
      plan_mark_c4 <= plan_mark_c3;
      plan_mark_hdr_c4 <= plan_mark_hdr_c3;
      dep_total_c4 <= plan_sum5_c3[(N_DEP_ORDER-1)*OUT_LEN_W+:OUT_LEN_W];
      plan_epoch_c4 <= plan_epoch_c3;
      csum_en_c4 <= plan_ip_ok_c3 & plan_ip_found_c3;
      plan_ip_first_c4 <= plan_ip_first_c3;
      plan_ip_len_c4 <= plan_ip_len_c3;
      plan_ip_sum_c4 <= plan_ip_sum_c3;
    end
  end

  // c4: segmented scan
  reg [N_POS-1:0] plan_scan_found_c4;
  reg [N_POS*KEY_W-1:0] plan_scan_key_c4;
  reg [POS_W-1:0] plan_pos_c4;
  reg [HLEN_W-1:0] plan_offset_c4;
  reg [N_POS*HDR_W-1:0] plan_byte_hdr_c4;
  reg [N_POS*HLEN_W-1:0] plan_byte_off_c4;
  reg [N_POS-1:0] plan_byte_vld_c4;

  always @(*) begin : byte_scan
    integer pos;
    integer step;

    for (pos = 0; pos < N_POS; pos = pos + 1) begin
      plan_pos_c4 = pos[POS_W-1:0];
      plan_scan_found_c4[pos] = plan_mark_c4[pos];
      plan_scan_key_c4[pos*KEY_W+:KEY_W] = {plan_mark_hdr_c4[pos*HDR_W+:HDR_W], plan_pos_c4};
    end

    // descending order keeps every level reading the previous one
    for (step = 1; step < N_POS; step = step << 1) begin
      for (pos = N_POS - 1; pos >= step; pos = pos - 1) begin
        if (!plan_scan_found_c4[pos]) begin
          plan_scan_found_c4[pos] = plan_scan_found_c4[pos-step];
          plan_scan_key_c4[pos*KEY_W+:KEY_W] = plan_scan_key_c4[(pos-step)*KEY_W+:KEY_W];
        end
      end
    end

    for (pos = 0; pos < N_POS; pos = pos + 1) begin
      plan_pos_c4 = pos[POS_W-1:0];
      plan_offset_c4 = plan_pos_c4[HLEN_W-1:0] - plan_scan_key_c4[pos*KEY_W+:HLEN_W];
      plan_byte_hdr_c4[pos*HDR_W+:HDR_W] = plan_scan_key_c4[pos*KEY_W+POS_W+:HDR_W];
      plan_byte_off_c4[pos*HLEN_W+:HLEN_W] = plan_offset_c4;
      plan_byte_vld_c4[pos] = {{OUT_LEN_W - POS_W{1'b0}}, plan_pos_c4} < dep_total_c4;
    end
  end

  // c4: live container bytes
  reg [N_CONT*FM_W-1:0] plan_fmap_c4;
  reg [N_HDR*HLEN_W-1:0] plan_hlen_c4;
  reg [FM_W-1:0] plan_entry_c4;
  reg [N_CONT*HLEN_W-1:0] plan_cont_hlen_c4;
  reg [HLEN_W:0] plan_byte_end_c4;
  reg [PHV_BYTES-1:0] plan_live_c4;

  always @(*) begin : live_bytes
    integer cont;
    integer src;
    // verilator lint_off UNUSEDSIGNAL
    // the lane is below four, its low bits reach the sum
    integer lane;
    // verilator lint_on UNUSEDSIGNAL

    plan_fmap_c4 = plan_epoch_c4 ? dep_fmap_b1 : dep_fmap_b0;
    plan_hlen_c4 = plan_epoch_c4 ? dep_hlen_b1 : dep_hlen_b0;
    for (cont = 0; cont < N_CONT; cont = cont + 1) begin
      plan_entry_c4 = plan_fmap_c4[cont*FM_W+:FM_W];
      plan_cont_hlen_c4[cont*HLEN_W+:HLEN_W] =
          plan_hlen_c4[plan_entry_c4[FM_HDR_LO+:HDR_W]*HLEN_W+:HLEN_W];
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
      plan_entry_c4 = plan_fmap_c4[cont*FM_W+:FM_W];
      plan_byte_end_c4 = {1'b0, plan_entry_c4[FM_OFF_LO+:FM_OFF_W]} + lane[HLEN_W:0];
      plan_live_c4[src] = plan_entry_c4[FM_EN] & ~plan_entry_c4[FM_META] &
          (plan_byte_end_c4 < {1'b0, plan_cont_hlen_c4[cont*HLEN_W+:HLEN_W]});
    end
  end

  always @(posedge gclk_c5) begin
    if (dep_load_even && dep_vld_c4) begin
      dep_epoch_c5 <= plan_epoch_c4;
      dep_byte_hdr_c5 <= plan_byte_hdr_c4;
      dep_byte_off_c5 <= plan_byte_off_c4;
      dep_byte_vld_c5 <= plan_byte_vld_c4;
      dep_live_c5 <= plan_live_c4;
      dep_csum_en_c5 <= csum_en_c4;
      dep_ip_first_c5 <= plan_ip_first_c4;
      dep_ip_len_c5 <= plan_ip_len_c4;
      dep_ip_sum_c5 <= plan_ip_sum_c4;
    end
  end

endmodule
