module kmap_prs_step (
    gclk_c1,
    gclk_look,
    gclk_c2,
    gclk_cfg,
    rst_n,
    slot_phase,
    slot_hold,
    prs_epoch,
    csr_cfg_copy,
    stp_wr,
    stp_wr_index,
    stp_wr_entry,
    stp_rd_index,
    stp_rd_bank,
    stp_rd_entry,
    prs_hlen_b0,
    prs_hlen_b1,
    prs_ipv4_b0,
    prs_ipv4_b1,
    stp_vld_i,
    stp_epoch_i,
    stp_win_i,
    stp_tuser_i,
    stp_state_i,
    stp_pos_i,
    stp_adv_i,
    stp_advance_len_i,
    stp_la_i,
    stp_done_i,
    stp_drop_i,
    stp_reason_i,
    stp_header_start_i,
    stp_hvld_i,
    stp_ip_found_i,
    stp_iphdr_i,
    stp_vld_o,
    stp_epoch_o,
    stp_win_o,
    stp_tuser_o,
    stp_state_o,
    stp_pos_o,
    stp_adv_o,
    stp_advance_len_o,
    stp_la_o,
    stp_done_o,
    stp_drop_o,
    stp_reason_o,
    stp_header_start_o,
    stp_hvld_o,
    stp_ip_found_o,
    stp_iphdr_o,
    stp_c1_en,
    stp_look_en,
    stp_c2_en
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  // stored entry layout
  localparam integer ENT_VAL_LO = 0;
  localparam integer ENT_MSK_LO = PKEY_W;
  localparam integer ENT_RES_LO = 2 * PKEY_W;
  localparam integer ENT_W = 2 * PKEY_W + PRES_W;
  localparam integer ENT_PAD = 128;
  localparam integer IDX_W = 5;
  localparam integer ADDR_W = 10;
  localparam integer LOOK_W = 32;
  localparam integer LOOK_BYTES = 4;
  localparam [POS_W:0] WIN_END = WIN_BYTES[POS_W:0];

  input wire gclk_c1;
  input wire gclk_look;
  input wire gclk_c2;
  input wire gclk_cfg;
  input wire rst_n;
  input wire slot_phase;
  input wire slot_hold;
  input wire prs_epoch;
  input wire csr_cfg_copy;

  input wire stp_wr;
  input wire [IDX_W-1:0] stp_wr_index;
  input wire [ENT_W-1:0] stp_wr_entry;
  input wire [IDX_W-1:0] stp_rd_index;
  input wire stp_rd_bank;
  output wire [ENT_W-1:0] stp_rd_entry;

  input wire [N_HDR*HLEN_W-1:0] prs_hlen_b0;
  input wire [N_HDR*HLEN_W-1:0] prs_hlen_b1;
  input wire [N_HDR-1:0] prs_ipv4_b0;
  input wire [N_HDR-1:0] prs_ipv4_b1;

  input wire stp_vld_i;
  input wire stp_epoch_i;
  input wire [WIN_W-1:0] stp_win_i;
  input wire [PTU_W-1:0] stp_tuser_i;
  input wire [PST_W-1:0] stp_state_i;
  input wire [POS_W-1:0] stp_pos_i;
  input wire stp_adv_i;
  input wire [HLEN_W-1:0] stp_advance_len_i;
  input wire [LA_W-1:0] stp_la_i;
  input wire stp_done_i;
  input wire stp_drop_i;
  input wire [MD_REASON_W-1:0] stp_reason_i;
  input wire [N_HDR*POS_W-1:0] stp_header_start_i;
  input wire [N_HDR-1:0] stp_hvld_i;
  input wire stp_ip_found_i;
  input wire [HDR_W-1:0] stp_iphdr_i;

  output reg stp_vld_o;
  output reg stp_epoch_o;
  output reg [WIN_W-1:0] stp_win_o;
  output reg [PTU_W-1:0] stp_tuser_o;
  output reg [PST_W-1:0] stp_state_o;
  output reg [POS_W-1:0] stp_pos_o;
  output reg stp_adv_o;
  output reg [HLEN_W-1:0] stp_advance_len_o;
  output reg [LA_W-1:0] stp_la_o;
  output reg stp_done_o;
  output reg stp_drop_o;
  output reg [MD_REASON_W-1:0] stp_reason_o;
  output reg [N_HDR*POS_W-1:0] stp_header_start_o;
  output reg [N_HDR-1:0] stp_hvld_o;
  output reg stp_ip_found_o;
  output reg [HDR_W-1:0] stp_iphdr_o;
  output wire stp_c1_en;
  output wire stp_look_en;
  output wire stp_c2_en;

  wire [N_PENT*ENT_W-1:0] stp_ent_b0;
  wire [N_PENT*ENT_W-1:0] stp_ent_b1;
  wire [N_PENT*ENT_PAD-1:0] stp_rd_pad;

  wire [POS_W:0] stp_next_c0;
  wire stp_runt_c0;
  wire stp_deep_c0;
  wire stp_fail_c0;
  wire [ADDR_W-1:0] stp_base_c0;
  wire [LOOK_W-1:0] stp_look_c0;

  reg stp_act_c1;
  reg stp_drop_c1;
  reg [MD_REASON_W-1:0] stp_reason_c1;
  reg [POS_W-1:0] stp_pos_c1;
  reg [LOOK_W-1:0] stp_look_c1;

  wire [PKEY_W-1:0] stp_key_c1;
  wire [N_PENT-1:0] stp_match_c1;
  wire [N_PENT-1:0] stp_first_c1;
  wire stp_any_c1;
  wire [PRES_W-1:0] stp_res_c1;
  wire [HDR_W-1:0] stp_hdr_c1;
  wire stp_hdr_en_c1;
  wire [N_HDR*HLEN_W-1:0] stp_hlen_bank_c1;
  wire [N_HDR*8-1:0] stp_hlen_pad_c1;
  wire [N_HDR-1:0] stp_ipv4_bank_c1;
  wire [HLEN_W-1:0] stp_hlen_c1;
  wire stp_found_c1;
  wire stp_record_c1;
  wire stp_first_ip_c1;
  wire [N_HDR*POS_W-1:0] stp_header_start_c1;
  wire [N_HDR-1:0] stp_hvld_c1;
  wire stp_nomatch_c1;

  genvar e;
  genvar j;
  genvar h;

  // entries in two banks
  generate
    for (e = 0; e < N_PENT; e = e + 1) begin : g_ent
      localparam [IDX_W-1:0] IDX = e;
      reg [ENT_W-1:0] b0_q;
      reg [ENT_W-1:0] b1_q;

      always @(posedge gclk_cfg or negedge rst_n) begin
        if (!rst_n) begin
          b0_q <= {ENT_W{1'b0}};
          b1_q <= {ENT_W{1'b0}};
        end else if (csr_cfg_copy) begin
          if (prs_epoch) begin
            b0_q <= b1_q;
          end else begin
            b1_q <= b0_q;
          end
        end else if (stp_wr && stp_wr_index == IDX) begin
          if (prs_epoch) begin
            b0_q <= stp_wr_entry;
          end else begin
            b1_q <= stp_wr_entry;
          end
        end
      end

      assign stp_ent_b0[e*ENT_W+:ENT_W] = b0_q;
      assign stp_ent_b1[e*ENT_W+:ENT_W] = b1_q;
      assign stp_rd_pad[e*ENT_PAD+:ENT_PAD] = {
        {(ENT_PAD - ENT_W) {1'b0}}, stp_rd_bank ? b1_q : b0_q
      };
    end
  endgenerate

  // table read
  assign stp_rd_entry = stp_rd_pad[stp_rd_index*ENT_PAD+:ENT_W];

  // step cycle 0
  assign stp_next_c0 = {1'b0, stp_pos_i} +
      {{(POS_W + 1 - HLEN_W) {1'b0}}, (stp_adv_i ? stp_advance_len_i : {HLEN_W{1'b0}})};
  assign stp_runt_c0 = {{(MD_FLEN_W - POS_W - 1) {1'b0}}, stp_next_c0} >
      stp_tuser_i[TU_FLEN_LO+:TU_FLEN_W];
  assign stp_deep_c0 = stp_next_c0 > WIN_END;
  assign stp_fail_c0 = stp_adv_i & ~stp_drop_i & (stp_runt_c0 | stp_deep_c0);
  assign stp_base_c0 = {{(ADDR_W - POS_W - 1) {1'b0}}, stp_next_c0} +
      {{(ADDR_W - LA_W) {stp_la_i[LA_W-1]}}, stp_la_i};

  generate
    for (j = 0; j < LOOK_BYTES; j = j + 1) begin : g_look
      localparam [ADDR_W-1:0] OFS = j;
      wire [ADDR_W-1:0] addr = stp_base_c0 + OFS;
      wire in_window = (addr[ADDR_W-1:7] == {(ADDR_W - 7) {1'b0}});
      assign stp_look_c0[LOOK_W-8-8*j+:8] = in_window ? stp_win_i[addr[6:0]*8+:8] : 8'h00;
    end
  endgenerate

  always @(posedge gclk_c1 or negedge rst_n) begin
    if (!rst_n) begin
      stp_act_c1 <= 1'b0;
    end else if (!slot_hold && !slot_phase) begin
      stp_act_c1 <= stp_vld_i & ~stp_drop_i & ~stp_fail_c0 & ~stp_done_i;
    end
  end

  always @(posedge gclk_c1) begin
    if (!slot_hold && !slot_phase && stp_vld_i) begin
      stp_drop_c1 <= stp_drop_i | stp_fail_c0;
      stp_reason_c1 <= ~stp_fail_c0 ? stp_reason_i : (stp_runt_c0 ? RSN_RUNT : RSN_DEPTH);
      stp_pos_c1 <= stp_fail_c0 ? stp_pos_i : stp_next_c0[POS_W-1:0];
    end
  end

  // the entry compare reads the lookahead only for a header still parsing
  always @(posedge gclk_look) begin
    if (!slot_hold && !slot_phase && stp_vld_i && !stp_drop_i && !stp_done_i) begin
      stp_look_c1 <= stp_look_c0;
    end
  end

  // step cycle 1 lookup
  assign stp_key_c1 = {stp_state_i, stp_look_c1};

  generate
    for (e = 0; e < N_PENT; e = e + 1) begin : g_match
      localparam [N_PENT-1:0] BELOW = (32'd1 << e) - 32'd1;
      wire [ ENT_W-1:0] ent = stp_epoch_i ? stp_ent_b1[e*ENT_W+:ENT_W] : stp_ent_b0[e*ENT_W+:ENT_W];
      wire [PKEY_W-1:0] diff = (stp_key_c1 ^ ent[ENT_VAL_LO+:PKEY_W]) & ent[ENT_MSK_LO+:PKEY_W];
      assign stp_match_c1[e] = ent[ENT_RES_LO+PRES_VALID] & ~|diff;
      assign stp_first_c1[e] = stp_match_c1[e] & ~|(stp_match_c1 & BELOW);
    end
  endgenerate

  assign stp_any_c1 = |stp_match_c1;

  // result select per bit
  generate
    for (j = 0; j < PRES_W; j = j + 1) begin : g_res
      wire [N_PENT-1:0] column;
      for (e = 0; e < N_PENT; e = e + 1) begin : g_col
        assign column[e] = stp_epoch_i ? stp_ent_b1[e*ENT_W+ENT_RES_LO+j] :
            stp_ent_b0[e*ENT_W+ENT_RES_LO+j];
      end
      assign stp_res_c1[j] = |(column & stp_first_c1);
    end
  endgenerate

  assign stp_hdr_c1 = stp_res_c1[PRES_HDR_LO+:HDR_W];
  assign stp_hdr_en_c1 = stp_res_c1[PRES_HDR_EN];
  assign stp_hlen_bank_c1 = stp_epoch_i ? prs_hlen_b1 : prs_hlen_b0;
  assign stp_ipv4_bank_c1 = stp_epoch_i ? prs_ipv4_b1 : prs_ipv4_b0;

  generate
    for (h = 0; h < N_HDR; h = h + 1) begin : g_hlen
      assign stp_hlen_pad_c1[8*h+:8] = {1'b0, stp_hlen_bank_c1[h*HLEN_W+:HLEN_W]};
    end
  endgenerate

  assign stp_hlen_c1 = stp_hlen_pad_c1[stp_hdr_c1*8+:HLEN_W];
  assign stp_found_c1 = stp_act_c1 & stp_any_c1;
  assign stp_record_c1 = stp_found_c1 & stp_hdr_en_c1;
  assign stp_first_ip_c1 = stp_record_c1 & ~stp_ip_found_i & stp_ipv4_bank_c1[stp_hdr_c1];

  generate
    for (h = 0; h < N_HDR; h = h + 1) begin : g_rec
      localparam [HDR_W-1:0] HDR = h;
      wire take = stp_record_c1 & (stp_hdr_c1 == HDR);
      assign stp_header_start_c1[h*POS_W+:POS_W] = take ? stp_pos_c1 :
          stp_header_start_i[h*POS_W+:POS_W];
      assign stp_hvld_c1[h] = take | stp_hvld_i[h];
    end
  endgenerate
  assign stp_nomatch_c1 = stp_act_c1 & ~stp_any_c1;

  // next step
  always @(posedge gclk_c2 or negedge rst_n) begin
    if (!rst_n) begin
      stp_vld_o <= 1'b0;
    end else if (!slot_hold && slot_phase) begin
      stp_vld_o <= stp_vld_i;
    end
  end

  always @(posedge gclk_c2) begin
    if (!slot_hold && slot_phase && stp_vld_i) begin
      stp_epoch_o <= stp_epoch_i;
      stp_win_o <= stp_win_i;
      stp_tuser_o <= stp_tuser_i;
      stp_pos_o <= stp_pos_c1;
      stp_drop_o <= stp_drop_c1 | stp_nomatch_c1;
      stp_reason_o <= stp_nomatch_c1 ? RSN_NOMATCH : stp_reason_c1;
      stp_header_start_o <= stp_header_start_c1;
      stp_hvld_o <= stp_hvld_c1;
      stp_ip_found_o <= stp_ip_found_i | stp_first_ip_c1;
      stp_iphdr_o <= stp_first_ip_c1 ? stp_hdr_c1 : stp_iphdr_i;
      if (stp_found_c1) begin
        stp_state_o <= stp_res_c1[PRES_NSTATE_LO+:PST_W];
        stp_adv_o <= stp_hdr_en_c1;
        stp_advance_len_o <= stp_hlen_c1;
        stp_la_o <= stp_res_c1[PRES_LAOFF_LO+:LA_W];
        stp_done_o <= stp_res_c1[PRES_ACCEPT];
      end else begin
        stp_state_o <= stp_state_i;
        stp_adv_o <= 1'b0;
        stp_advance_len_o <= stp_advance_len_i;
        stp_la_o <= stp_la_i;
        stp_done_o <= stp_done_i;
      end
    end
  end

  // Step gates. The lookahead has a gate of its own because it loads only for
  // a header still parsing, and most headers finish before the last step.
  assign stp_c1_en   = ~slot_hold & ~slot_phase & (stp_vld_i | stp_act_c1);
  assign stp_look_en = ~slot_hold & ~slot_phase & stp_vld_i & ~stp_drop_i & ~stp_done_i;
  assign stp_c2_en   = ~slot_hold & slot_phase & (stp_vld_i | stp_vld_o);

endmodule
