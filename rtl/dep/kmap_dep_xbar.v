module kmap_dep_xbar (
    gclk_idx,
    gclk_c7,
    gclk_c8,
    slot_phase,
    slot_hold,
    dep_vld_c5,
    dep_vld_c6,
    dep_epoch_c5,
    dep_byte_hdr_c5,
    dep_byte_off_c5,
    dep_byte_vld_c5,
    dep_live_c5,
    dep_fmap_b0,
    dep_fmap_b1,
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
  localparam integer HALF_BYTES = N_POS / 2;
  localparam integer HALF_W = HALF_BYTES * 8;
  localparam integer LOOKAHEAD = 3;
  localparam integer WINDOW = HALF_BYTES + LOOKAHEAD;
  localparam integer SRC_W = 8;
  localparam integer N_LEAF = 256;
  localparam integer TREE_LVLS = 8;
  localparam integer DECODE_W = 16;

  input wire gclk_idx;
  input wire gclk_c7;
  input wire gclk_c8;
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
  input wire [N_CONT*FM_W-1:0] dep_fmap_b0;
  input wire [N_CONT*FM_W-1:0] dep_fmap_b1;
  // verilator lint_on UNUSEDSIGNAL
  input wire [PHV_W-1:0] dep_phv_c6;
  output reg [HALF_W-1:0] dep_xbar_lo_c7;
  output reg [HALF_W-1:0] dep_xbar_hi_c8;

  wire dep_load_even = ~slot_hold & ~slot_phase;
  wire dep_load_odd = ~slot_hold & slot_phase;

  genvar u;
  genvar j;

  // c5 and c6: byte sources
  wire [N_CONT*FM_W-1:0] xbar_fmap_c5 = dep_epoch_c5 ? dep_fmap_b1 : dep_fmap_b0;

  // The window stays on the low half while no header is in c5, so the start
  // compares and the pick trees hold still between headers.
  wire xbar_half_c5 = slot_phase | ~dep_vld_c5;
  wire [WINDOW*N_CONT-1:0] xbar_starts_c5;
  wire [HALF_BYTES*SRC_W-1:0] xbar_idx_c5;
  wire [HALF_BYTES-1:0] xbar_idx_vld_c5;

  // half window with lead-in
  generate
    for (u = 0; u < WINDOW; u = u + 1) begin : g_win
      wire win_vld;
      wire [HDR_W-1:0] win_hdr;
      wire [HLEN_W-1:0] win_off;
      reg [N_CONT-1:0] starts;
      integer c;

      if (u < LOOKAHEAD) begin : g_lead
        assign win_vld = ~xbar_half_c5 & dep_byte_vld_c5[u+HALF_BYTES-LOOKAHEAD];
        assign win_hdr = dep_byte_hdr_c5[(u+HALF_BYTES-LOOKAHEAD)*HDR_W+:HDR_W];
        assign win_off = dep_byte_off_c5[(u+HALF_BYTES-LOOKAHEAD)*HLEN_W+:HLEN_W];
      end else begin : g_body
        assign win_vld = xbar_half_c5 ? dep_byte_vld_c5[u-LOOKAHEAD] :
            dep_byte_vld_c5[u+HALF_BYTES-LOOKAHEAD];
        assign win_hdr = xbar_half_c5 ? dep_byte_hdr_c5[(u-LOOKAHEAD)*HDR_W+:HDR_W] :
            dep_byte_hdr_c5[(u+HALF_BYTES-LOOKAHEAD)*HDR_W+:HDR_W];
        assign win_off = xbar_half_c5 ? dep_byte_off_c5[(u-LOOKAHEAD)*HLEN_W+:HLEN_W] :
            dep_byte_off_c5[(u+HALF_BYTES-LOOKAHEAD)*HLEN_W+:HLEN_W];
      end

      // container start match
      always @(*) begin
        for (c = 0; c < N_CONT; c = c + 1) begin
          starts[c] = win_vld & (win_hdr == xbar_fmap_c5[c*FM_W+FM_HDR_LO+:HDR_W]) &
              (win_off == xbar_fmap_c5[c*FM_W+FM_OFF_LO+:FM_OFF_W]);
        end
      end

      assign xbar_starts_c5[u*N_CONT+:N_CONT] = starts;
    end
  endgenerate

  // lowest container wins
  generate
    for (j = 0; j < HALF_BYTES; j = j + 1) begin : g_pick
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
            leaf_vld[s] = dep_live_c5[s] & xbar_starts_c5[(j+LOOKAHEAD-i)*N_CONT+c];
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

      assign xbar_idx_c5[j*SRC_W+:SRC_W] = leaf_idx[SRC_W-1:0];
      assign xbar_idx_vld_c5[j] = leaf_vld[0];
    end
  endgenerate

  // one register serves both halves in consecutive cycles
  reg [HALF_BYTES*SRC_W-1:0] xbar_idx_q;
  reg [HALF_BYTES-1:0] xbar_idx_vld_q;

  always @(posedge gclk_idx) begin
    if (!slot_hold && dep_vld_c5) begin
      xbar_idx_q <= xbar_idx_c5;
      xbar_idx_vld_q <= xbar_idx_vld_c5;
    end
  end

  // c6 and c7: byte crossbar
  wire [HALF_W-1:0] xbar_c6;

  generate
    for (j = 0; j < HALF_BYTES; j = j + 1) begin : g_xbar
      wire [DECODE_W-1:0] sel_hi = {{DECODE_W - 1{1'b0}}, 1'b1} << xbar_idx_q[j*SRC_W+4+:4];
      wire [DECODE_W-1:0] sel_lo = {{DECODE_W - 1{1'b0}}, xbar_idx_vld_q[j]} <<
          xbar_idx_q[j*SRC_W+:4];
      reg [7:0] acc;
      integer s;

      always @(*) begin
        acc = 8'h00;
        for (s = 0; s < PHV_BYTES; s = s + 1) begin
          acc = acc | ({8{sel_hi[s>>4] & sel_lo[s&(DECODE_W-1)]}} & dep_phv_c6[s*8+:8]);
        end
      end

      assign xbar_c6[j*8+:8] = acc;
    end
  endgenerate

  always @(posedge gclk_c7) begin
    if (dep_load_even && dep_vld_c6) begin
      dep_xbar_lo_c7 <= xbar_c6;
    end
  end

  always @(posedge gclk_c8) begin
    if (dep_load_odd && dep_vld_c6) begin
      dep_xbar_hi_c8 <= xbar_c6;
    end
  end

endmodule
