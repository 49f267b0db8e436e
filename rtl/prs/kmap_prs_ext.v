module kmap_prs_ext (
    gclk_c19,
    gclk_c20,
    gclk_out,
    rst_n,
    slot_phase,
    slot_hold,
    prs_start_b0,
    prs_start_b1,
    prs_fmap_b0,
    prs_fmap_b1,
    ext_vld_c18,
    ext_epoch_c18,
    ext_win_c18,
    ext_tuser_c18,
    ext_pos_c18,
    ext_adv_c18,
    ext_advance_len_c18,
    ext_done_c18,
    ext_drop_c18,
    ext_reason_c18,
    ext_header_start_c18,
    ext_hvld_c18,
    ext_ip_found_c18,
    ext_iphdr_c18,
    csum_sum_c21,
    ext_vld_c19,
    ext_vld_c20,
    prs_vld_o,
    prs_phv_o,
    prs_hv_o,
    prs_md_o,
    prs_epochs_o,
    prs_passes_o,
    prs_reaches_o,
    ext_c19_en,
    ext_c20_en,
    ext_out_en
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer ADDR_W = 8;
  localparam integer META_BASE = 128;
  localparam integer META_END = META_BASE + MDB_BYTES;
  localparam integer BLOCK_BYTES = 64;
  localparam integer N_CAND = 3;
  localparam integer SRC_BYTES = BLOCK_BYTES * N_CAND + 3;
  localparam integer SEL_W = 2;
  localparam [POS_W:0] WIN_END = WIN_BYTES[POS_W:0];

  input wire gclk_c19;
  input wire gclk_c20;
  input wire gclk_out;
  input wire rst_n;
  input wire slot_phase;
  input wire slot_hold;
  input wire [N_PASS*START_W-1:0] prs_start_b0;
  input wire [N_PASS*START_W-1:0] prs_start_b1;
  input wire [N_CONT*FM_W-1:0] prs_fmap_b0;
  input wire [N_CONT*FM_W-1:0] prs_fmap_b1;

  input wire ext_vld_c18;
  input wire ext_epoch_c18;
  input wire [WIN_W-1:0] ext_win_c18;
  input wire [PTU_W-1:0] ext_tuser_c18;
  input wire [POS_W-1:0] ext_pos_c18;
  input wire ext_adv_c18;
  input wire [HLEN_W-1:0] ext_advance_len_c18;
  input wire ext_done_c18;
  input wire ext_drop_c18;
  input wire [MD_REASON_W-1:0] ext_reason_c18;
  input wire [N_HDR*POS_W-1:0] ext_header_start_c18;
  input wire [N_HDR-1:0] ext_hvld_c18;
  input wire ext_ip_found_c18;
  input wire [HDR_W-1:0] ext_iphdr_c18;
  input wire [MD_IPSUM_W-1:0] csum_sum_c21;
  output reg ext_vld_c19;
  output reg ext_vld_c20;

  output reg prs_vld_o;
  output reg [PHV_W-1:0] prs_phv_o;
  output reg [N_HDR-1:0] prs_hv_o;
  output reg [MD_W-1:0] prs_md_o;
  output reg [N_ISO_GROUP-1:0] prs_epochs_o;
  output reg [N_ISO_GROUP-1:0] prs_passes_o;
  output reg [N_ISO_GROUP-1:0] prs_reaches_o;
  output wire ext_c19_en;
  output wire ext_c20_en;
  output wire ext_out_en;

  // final header check
  wire [POS_W:0] ext_next_c18;
  wire ext_runt_c18;
  wire ext_deep_c18;
  wire ext_fail_c18;
  wire ext_open_c18;
  wire ext_drop_f_c18;
  wire [MD_REASON_W-1:0] ext_reason_f_c18;
  wire [POS_W-1:0] ext_pend_c18;
  wire [N_CONT*FM_W-1:0] ext_fmap_c18;
  wire [N_CONT*ADDR_W-1:0] ext_addr_c18;
  wire [PHV_BYTES-1:0] ext_ok_c18;

  reg ext_epoch_c19;
  reg [PTU_W-1:0] ext_tuser_c19;
  reg ext_drop_c19;
  reg [MD_REASON_W-1:0] ext_reason_c19;
  reg [POS_W-1:0] ext_pend_c19;
  reg [N_HDR-1:0] ext_hvld_c19;
  reg ext_ip_found_c19;
  reg [HDR_W-1:0] ext_iphdr_c19;
  reg [N_CONT*ADDR_W-1:0] ext_addr_c19;
  reg [PHV_BYTES-1:0] ext_ok_c19;

  wire [8*SRC_BYTES-1:0] ext_src_c19;
  wire [PHV_BYTES*N_CAND*8-1:0] ext_cand_c19;
  wire [N_CONT*SEL_W-1:0] ext_sel_c19;

  reg ext_epoch_c20;
  reg [PTU_W-1:0] ext_tuser_c20;
  reg ext_drop_c20;
  reg [MD_REASON_W-1:0] ext_reason_c20;
  reg [POS_W-1:0] ext_pend_c20;
  reg [N_HDR-1:0] ext_hvld_c20;
  reg ext_ip_found_c20;
  reg [HDR_W-1:0] ext_iphdr_c20;
  reg [PHV_BYTES*N_CAND*8-1:0] ext_cand_c20;
  reg [N_CONT*SEL_W-1:0] ext_sel_c20;
  reg [PHV_BYTES-1:0] ext_ok_c20;

  wire [PHV_W-1:0] ext_phv_c21;
  wire ext_pass_c20;
  // verilator lint_off UNUSEDSIGNAL
  // only the first-table field is used after the steps
  wire [N_PASS*START_W-1:0] ext_start_ep_c20;
  // verilator lint_on UNUSEDSIGNAL
  wire [MD_NTBL_W-1:0] ext_first_c21;
  wire ext_ipvld_c21;
  wire [MD_W-1:0] ext_md_c21;

  genvar c;
  genvar i;
  genvar q;

  assign ext_next_c18 = {1'b0, ext_pos_c18} +
      {{(POS_W + 1 - HLEN_W) {1'b0}}, (ext_adv_c18 ? ext_advance_len_c18 : {HLEN_W{1'b0}})};
  assign ext_runt_c18 = {{(MD_FLEN_W - POS_W - 1) {1'b0}}, ext_next_c18} >
      ext_tuser_c18[TU_FLEN_LO+:TU_FLEN_W];
  assign ext_deep_c18 = ext_next_c18 > WIN_END;
  assign ext_fail_c18 = ext_adv_c18 & ~ext_drop_c18 & (ext_runt_c18 | ext_deep_c18);
  assign ext_open_c18 = ~ext_drop_c18 & ~ext_fail_c18 & ~ext_done_c18;
  assign ext_drop_f_c18 = ext_drop_c18 | ext_fail_c18 | ext_open_c18;
  assign ext_reason_f_c18 = ext_drop_c18 ? ext_reason_c18 :
      ext_fail_c18 ? (ext_runt_c18 ? RSN_RUNT : RSN_DEPTH) :
      ext_open_c18 ? RSN_DEPTH : RSN_NONE;
  assign ext_pend_c18 = ext_fail_c18 ? ext_pos_c18 : ext_next_c18[POS_W-1:0];
  assign ext_fmap_c18 = ext_epoch_c18 ? prs_fmap_b1 : prs_fmap_b0;

  // container start offsets and byte lanes
  // lane p is PHV byte p, and a container's first byte is its most
  // significant one
  generate
    for (c = 0; c < N_CONT; c = c + 1) begin : g_cont
      localparam integer CW = (c < CONT_H_BASE) ? 1 : (c < CONT_W_BASE) ? 2 : 4;
      localparam integer CK = (c < CONT_H_BASE) ? c :
          (c < CONT_W_BASE) ? c - CONT_H_BASE : c - CONT_W_BASE;
      localparam integer CTOP = (c < CONT_H_BASE) ? PHV_B_BYTE + CK :
          (c < CONT_W_BASE) ? PHV_H_BYTE + 2 * CK + 1 : PHV_W_BYTE + 4 * CK + 3;
      wire [FM_W-1:0] fm = ext_fmap_c18[c*FM_W+:FM_W];
      wire meta = fm[FM_META];
      wire [HDR_W-1:0] hdr = fm[FM_HDR_LO+:HDR_W];
      wire [FM_OFF_W-1:0] off = fm[FM_OFF_LO+:FM_OFF_W];
      wire [POS_W-1:0] header_start = ext_header_start_c18[hdr*POS_W+:POS_W];
      wire [ADDR_W:0] addr = meta ? (META_BASE[ADDR_W:0] + {2'b00, off}) :
          ({1'b0, header_start} + {2'b00, off});
      wire [ADDR_W:0] limit = meta ? META_END[ADDR_W:0] : META_BASE[ADDR_W:0];
      wire ok = fm[FM_EN] & (meta | ext_hvld_c18[hdr]);

      assign ext_addr_c18[c*ADDR_W+:ADDR_W] = addr[ADDR_W-1:0];
      assign ext_sel_c19[c*SEL_W+:SEL_W] = ext_addr_c19[c*ADDR_W+6+:SEL_W];

      for (i = 0; i < CW; i = i + 1) begin : g_lane
        localparam integer P = CTOP - i;
        localparam [ADDR_W:0] LANE = i;
        assign ext_ok_c18[P] = ok & ((addr + LANE) < limit);

        // one candidate per 64-byte block
        for (q = 0; q < N_CAND; q = q + 1) begin : g_cand
          localparam integer BASE_BIT = 8 * (BLOCK_BYTES * q + i);
          wire [8*BLOCK_BYTES-1:0] block = ext_src_c19[BASE_BIT+:8*BLOCK_BYTES];
          assign ext_cand_c19[(P*N_CAND+q)*8+:8] = block[ext_addr_c19[c*ADDR_W+:6]*8+:8];
        end
      end
    end
  endgenerate

  always @(posedge gclk_c19 or negedge rst_n) begin
    if (!rst_n) begin
      ext_vld_c19 <= 1'b0;
    end else if (!slot_hold && !slot_phase) begin
      ext_vld_c19 <= ext_vld_c18;
    end
  end

  always @(posedge gclk_c19) begin
    if (!slot_hold && !slot_phase && ext_vld_c18) begin
      ext_epoch_c19 <= ext_epoch_c18;
      ext_tuser_c19 <= ext_tuser_c18;
      ext_drop_c19 <= ext_drop_f_c18;
      ext_reason_c19 <= ext_reason_f_c18;
      ext_pend_c19 <= ext_pend_c18;
      ext_hvld_c19 <= ext_hvld_c18;
      ext_ip_found_c19 <= ext_ip_found_c18;
      ext_iphdr_c19 <= ext_iphdr_c18;
      ext_addr_c19 <= ext_addr_c18;
      ext_ok_c19 <= ext_ok_c18;
    end
  end

  // byte source select
  assign ext_src_c19[0+:WIN_W] = ext_win_c18;
  assign ext_src_c19[8*META_BASE+:8*MDB_BYTES] = {
    {8 * (MDB_BYTES - MDB_PASS - 1) {1'b0}},
    7'd0,
    ext_tuser_c19[PTU_PASS],
    7'd0,
    ext_tuser_c19[PTU_IEPOCH],
    ext_tuser_c19[PTU_BRIDGE_LO+0+:8],
    ext_tuser_c19[PTU_BRIDGE_LO+8+:8],
    ext_tuser_c19[PTU_BRIDGE_LO+16+:8],
    ext_tuser_c19[PTU_BRIDGE_LO+24+:8],
    ext_tuser_c19[PTU_QDELAY_LO+0+:8],
    ext_tuser_c19[PTU_QDELAY_LO+8+:8],
    ext_tuser_c19[PTU_QDELAY_LO+16+:8],
    ext_tuser_c19[PTU_QDELAY_LO+24+:8],
    ext_tuser_c19[PTU_QDEPTH_LO+0+:8],
    ext_tuser_c19[PTU_QDEPTH_LO+8+:8],
    ext_tuser_c19[PTU_QUEUE_LO+:QUEUE_W],
    ext_tuser_c19[PTU_EPORT_LO+:PORT_W],
    ext_tuser_c19[TU_TS_LO+0+:8],
    ext_tuser_c19[TU_TS_LO+8+:8],
    ext_tuser_c19[TU_TS_LO+16+:8],
    ext_tuser_c19[TU_TS_LO+24+:8],
    ext_tuser_c19[TU_TS_LO+32+:8],
    ext_tuser_c19[TU_TS_LO+40+:8],
    ext_tuser_c19[TU_TS_LO+48+:8],
    ext_tuser_c19[TU_TS_LO+56+:8],
    ext_tuser_c19[TU_FLEN_LO+0+:8],
    ext_tuser_c19[TU_FLEN_LO+8+:8],
    ext_tuser_c19[TU_PORT_LO+:TU_PORT_W]
  };
  assign ext_src_c19[8*META_END+:8*(SRC_BYTES-META_END)] = {(8 * (SRC_BYTES - META_END)) {1'b0}};

  always @(posedge gclk_c20 or negedge rst_n) begin
    if (!rst_n) begin
      ext_vld_c20 <= 1'b0;
    end else if (!slot_hold && slot_phase) begin
      ext_vld_c20 <= ext_vld_c19;
    end
  end

  always @(posedge gclk_c20) begin
    if (!slot_hold && slot_phase && ext_vld_c19) begin
      ext_epoch_c20 <= ext_epoch_c19;
      ext_tuser_c20 <= ext_tuser_c19;
      ext_drop_c20 <= ext_drop_c19;
      ext_reason_c20 <= ext_reason_c19;
      ext_pend_c20 <= ext_pend_c19;
      ext_hvld_c20 <= ext_hvld_c19;
      ext_ip_found_c20 <= ext_ip_found_c19;
      ext_iphdr_c20 <= ext_iphdr_c19;
      ext_cand_c20 <= ext_cand_c19;
      ext_sel_c20 <= ext_sel_c19;
      ext_ok_c20 <= ext_ok_c19;
    end
  end

  // byte mux second half
  generate
    for (c = 0; c < N_CONT; c = c + 1) begin : g_fin
      localparam integer CW = (c < CONT_H_BASE) ? 1 : (c < CONT_W_BASE) ? 2 : 4;
      localparam integer CK = (c < CONT_H_BASE) ? c :
          (c < CONT_W_BASE) ? c - CONT_H_BASE : c - CONT_W_BASE;
      localparam integer CTOP = (c < CONT_H_BASE) ? PHV_B_BYTE + CK :
          (c < CONT_W_BASE) ? PHV_H_BYTE + 2 * CK + 1 : PHV_W_BYTE + 4 * CK + 3;
      wire [SEL_W-1:0] sel = ext_sel_c20[c*SEL_W+:SEL_W];
      for (i = 0; i < CW; i = i + 1) begin : g_lane
        localparam integer P = CTOP - i;
        wire [8*N_CAND-1:0] cand = ext_cand_c20[P*N_CAND*8+:N_CAND*8];
        wire [7:0] pick = (sel == 2'd0) ? cand[0+:8] : (sel == 2'd1) ? cand[8+:8] :
            (sel == 2'd2) ? cand[16+:8] : 8'h00;
        assign ext_phv_c21[8*P+:8] = (ext_ok_c20[P] & ~ext_drop_c20) ? pick : 8'h00;
      end
    end
  endgenerate

  // metadata bytes
  assign ext_pass_c20 = ext_tuser_c20[PTU_PASS];
  assign ext_start_ep_c20 = ext_epoch_c20 ? prs_start_b1 : prs_start_b0;
  assign ext_first_c21 = ext_pass_c20 ? ext_start_ep_c20[START_W+START_FIRST_LO+:MD_NTBL_W] :
      ext_start_ep_c20[START_FIRST_LO+:MD_NTBL_W];
  assign ext_ipvld_c21 = ext_ip_found_c20 & ~ext_drop_c20;
  assign ext_md_c21[MD_PORT_LO+:MD_PORT_W] = ext_tuser_c20[TU_PORT_LO+:TU_PORT_W];
  assign ext_md_c21[MD_FLEN_LO+:MD_FLEN_W] = ext_tuser_c20[TU_FLEN_LO+:TU_FLEN_W];
  assign ext_md_c21[MD_TS_LO+:MD_TS_W] = ext_tuser_c20[TU_TS_LO+:TU_TS_W];
  assign ext_md_c21[MD_EPOCH] = ext_epoch_c20;
  assign ext_md_c21[MD_NTBL_LO+:MD_NTBL_W] = ext_first_c21;
  assign ext_md_c21[MD_DROP] = ext_drop_c20;
  assign ext_md_c21[MD_REASON_LO+:MD_REASON_W] = ext_reason_c20;
  assign ext_md_c21[MD_PEND_LO+:MD_PEND_W] = ext_drop_c20 ? {MD_PEND_W{1'b0}} : ext_pend_c20;
  assign ext_md_c21[MD_IPSUM_LO+:MD_IPSUM_W] = ext_ipvld_c21 ? csum_sum_c21 : {MD_IPSUM_W{1'b0}};
  assign ext_md_c21[MD_IPVLD] = ext_ipvld_c21;
  assign ext_md_c21[MD_IPHDR_LO+:MD_IPHDR_W] = ext_ipvld_c21 ? ext_iphdr_c20 : {MD_IPHDR_W{1'b0}};
  assign ext_md_c21[MD_ERR] = 1'b0;
  assign ext_md_c21[MD_PASS] = ext_pass_c20;

  // unit boundary
  always @(posedge gclk_out or negedge rst_n) begin
    if (!rst_n) begin
      prs_vld_o <= 1'b0;
    end else if (!slot_hold && slot_phase) begin
      prs_vld_o <= ext_vld_c20;
    end
  end

  always @(posedge gclk_out) begin
    if (!slot_hold && slot_phase && ext_vld_c20) begin
      prs_phv_o <= ext_phv_c21;
      prs_hv_o  <= ext_drop_c20 ? {N_HDR{1'b0}} : ext_hvld_c20;
      prs_md_o  <= ext_md_c21;
    end
  end

  // Epoch, pass and reach bits of stage 0, one set of flops per isolation group of
  // its key crossbar, loaded with the metadata. The keep attribute stops
  // synthesis from merging them back into one net.
  wire ext_reach_c21;

  assign ext_reach_c21 = ~ext_md_c21[MD_DROP] &
      (ext_md_c21[MD_NTBL_LO+:MD_NTBL_W] == {MD_NTBL_W{1'b0}});

  genvar group;
  generate
    for (group = 0; group < N_ISO_GROUP; group = group + 1) begin : g_iso_copy
      (* keep *)
      always @(posedge gclk_out) begin
        if (!slot_hold && slot_phase && ext_vld_c20) begin
          prs_epochs_o[group]  <= ext_md_c21[MD_EPOCH];
          prs_passes_o[group]  <= ext_md_c21[MD_PASS];
          prs_reaches_o[group] <= ext_reach_c21;
        end
      end
    end
  endgenerate

  // extraction gates
  assign ext_c19_en = ~slot_hold & ~slot_phase & (ext_vld_c18 | ext_vld_c19);
  assign ext_c20_en = ~slot_hold & slot_phase & (ext_vld_c19 | ext_vld_c20);
  assign ext_out_en = ~slot_hold & slot_phase & (ext_vld_c20 | prs_vld_o);

endmodule
