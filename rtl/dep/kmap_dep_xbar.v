module kmap_dep_xbar (
    clk,
    slot_phase,
    slot_hold,
    dep_vld_c5,
    dep_vld_c6,
    dep_epoch_c5,
    dep_byte_hdr_c5,
    dep_byte_off_c5,
    dep_byte_vld_c5,
    dep_live_c5,
    prs_fmap_b0,
    prs_fmap_b1,
    dep_phv_c6,
    dep_xbar_lo_c7,
    dep_xbar_hi_c8
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer N_POS = OUT_MAX_BYTES;
  localparam integer HALF = N_POS / 2;
  localparam integer HALF_W = HALF * 8;
  localparam integer LOOK = 3;
  localparam integer WIN = HALF + LOOK;
  localparam integer SRC_W = 8;
  localparam integer N_LEAF = 256;
  localparam integer TREE_LVLS = 8;
  localparam integer NIB = 16;

  input wire clk;
  input wire slot_phase;
  input wire slot_hold;
  input wire dep_vld_c5;
  input wire dep_vld_c6;
  input wire dep_epoch_c5;
  input wire [N_POS*HDR_W-1:0] dep_byte_hdr_c5;
  input wire [N_POS*HLEN_W-1:0] dep_byte_off_c5;
  input wire [N_POS-1:0] dep_byte_vld_c5;
  input wire [PHV_BYTES-1:0] dep_live_c5;
  // verilator lint_off UNUSEDSIGNAL
  // the enable and meta bits are already folded into the live mask
  input wire [N_CONT*FM_W-1:0] prs_fmap_b0;
  input wire [N_CONT*FM_W-1:0] prs_fmap_b1;
  // verilator lint_on UNUSEDSIGNAL
  input wire [PHV_W-1:0] dep_phv_c6;
  output reg [HALF_W-1:0] dep_xbar_lo_c7;
  output reg [HALF_W-1:0] dep_xbar_hi_c8;

  wire load_even = ~slot_hold & ~slot_phase;
  wire load_odd = ~slot_hold & slot_phase;

  genvar u;
  genvar j;

  // c5 low half, c6 high half: which container byte lands on each output byte
  wire [N_CONT*FM_W-1:0] fmap_c5 = dep_epoch_c5 ? prs_fmap_b1 : prs_fmap_b0;
  wire [WIN*N_CONT-1:0] starts_c5;
  wire [HALF*SRC_W-1:0] idx_c5;
  wire [HALF-1:0] idx_vld_c5;

  // window of the half plus three bytes of lead-in for wide containers
  generate
    for (u = 0; u < WIN; u = u + 1) begin : g_win
      wire win_vld;
      wire [HDR_W-1:0] win_hdr;
      wire [HLEN_W-1:0] win_off;
      reg [N_CONT-1:0] starts;
      integer c;

      if (u < LOOK) begin : g_lead
        assign win_vld = ~slot_phase & dep_byte_vld_c5[u+HALF-LOOK];
        assign win_hdr = dep_byte_hdr_c5[(u+HALF-LOOK)*HDR_W+:HDR_W];
        assign win_off = dep_byte_off_c5[(u+HALF-LOOK)*HLEN_W+:HLEN_W];
      end else begin : g_body
        assign win_vld = slot_phase ? dep_byte_vld_c5[u-LOOK] : dep_byte_vld_c5[u+HALF-LOOK];
        assign win_hdr = slot_phase ? dep_byte_hdr_c5[(u-LOOK)*HDR_W+:HDR_W] :
            dep_byte_hdr_c5[(u+HALF-LOOK)*HDR_W+:HDR_W];
        assign win_off = slot_phase ? dep_byte_off_c5[(u-LOOK)*HLEN_W+:HLEN_W] :
            dep_byte_off_c5[(u+HALF-LOOK)*HLEN_W+:HLEN_W];
      end

      // container c starts at this byte
      always @(*) begin
        for (c = 0; c < N_CONT; c = c + 1) begin
          starts[c] = win_vld & (win_hdr == fmap_c5[c*FM_W+FM_HDR_LO+:HDR_W]) &
              (win_off == fmap_c5[c*FM_W+FM_OFF_LO+:FM_OFF_W]);
        end
      end

      assign starts_c5[u*N_CONT+:N_CONT] = starts;
    end
  endgenerate

  // lowest PHV byte wins, which is the lowest container
  generate
    for (j = 0; j < HALF; j = j + 1) begin : g_pick
      reg [N_LEAF-1:0] leaf_vld;
      reg [N_LEAF*SRC_W-1:0] leaf_idx;
      integer s;
      integer c;
      integer i;
      integer n;
      integer lvl;

      always @(*) begin
        for (s = 0; s < N_LEAF; s = s + 1) begin
          leaf_idx[s*SRC_W+:SRC_W] = s[SRC_W-1:0];
          if (s < PHV_H_BYTE) begin
            c = s;
            i = 0;
          end else if (s < PHV_W_BYTE) begin
            c = CONT_H_BASE + ((s - PHV_H_BYTE) >> 1);
            i = 1 - ((s - PHV_H_BYTE) & 1);
          end else begin
            c = CONT_W_BASE + ((s - PHV_W_BYTE) >> 2);
            i = 3 - ((s - PHV_W_BYTE) & 3);
          end
          if (s < PHV_BYTES) begin
            leaf_vld[s] = dep_live_c5[s] & starts_c5[(j+LOOK-i)*N_CONT+c];
          end else begin
            leaf_vld[s] = 1'b0;
          end
        end
        for (lvl = 0; lvl < TREE_LVLS; lvl = lvl + 1) begin
          for (n = 0; n < N_LEAF / 2; n = n + 1) begin
            if (n < (N_LEAF >> (lvl + 1))) begin
              if (!leaf_vld[2*n]) begin
                leaf_idx[n*SRC_W+:SRC_W] = leaf_idx[(2*n+1)*SRC_W+:SRC_W];
              end else begin
                leaf_idx[n*SRC_W+:SRC_W] = leaf_idx[2*n*SRC_W+:SRC_W];
              end
              leaf_vld[n] = leaf_vld[2*n] | leaf_vld[2*n+1];
            end
          end
        end
      end

      assign idx_c5[j*SRC_W+:SRC_W] = leaf_idx[SRC_W-1:0];
      assign idx_vld_c5[j] = leaf_vld[0];
    end
  endgenerate

  // one register serves both halves in consecutive cycles
  reg [HALF*SRC_W-1:0] idx_q;
  reg [HALF-1:0] idx_vld_q;

  always @(posedge clk) begin
    if (!slot_hold && dep_vld_c5) begin
      idx_q <= idx_c5;
      idx_vld_q <= idx_vld_c5;
    end
  end

  // c6 low half, c7 high half: byte crossbar
  wire [HALF_W-1:0] xbar_c6;

  generate
    for (j = 0; j < HALF; j = j + 1) begin : g_xbar
      wire [NIB-1:0] sel_hi = {{NIB - 1{1'b0}}, 1'b1} << idx_q[j*SRC_W+4+:4];
      wire [NIB-1:0] sel_lo = {{NIB - 1{1'b0}}, idx_vld_q[j]} << idx_q[j*SRC_W+:4];
      reg [7:0] acc;
      integer s;

      always @(*) begin
        acc = 8'h00;
        for (s = 0; s < PHV_BYTES; s = s + 1) begin
          acc = acc | ({8{sel_hi[s>>4] & sel_lo[s&(NIB-1)]}} & dep_phv_c6[s*8+:8]);
        end
      end

      assign xbar_c6[j*8+:8] = acc;
    end
  endgenerate

  always @(posedge clk) begin
    if (load_even && dep_vld_c6) dep_xbar_lo_c7 <= xbar_c6;
    if (load_odd && dep_vld_c6) dep_xbar_hi_c8 <= xbar_c6;
  end

endmodule
