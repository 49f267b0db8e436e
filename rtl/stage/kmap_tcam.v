module kmap_tcam #(
    parameter integer DEPTH = 64,
    parameter integer KEY_W = 80
) (
    clk,
    gclk_key,
    gclk_cfg,
    rst_n,
    slot_phase,
    slot_hold,
    prs_epoch,
    stg_id,
    csr_cfg_sel,
    csr_cfg_wr,
    csr_cfg_rd,
    csr_cfg_addr,
    csr_cfg_wdata,
    csr_cfg_copy,
    tc_cfg_rdata,
    tc_cfg_hit,
    tc_cfg_en,
    csr_tbl_req,
    csr_tbl_tgt,
    csr_tbl_op,
    csr_tbl_view,
    csr_tbl_stage,
    csr_tbl_unit,
    csr_tbl_index,
    csr_tbl_wdata,
    tc_tbl_ack,
    tc_tbl_rdata,
    tc_tbl_sbe,
    tc_tbl_dbe,
    kx_tkey_c0,
    kx_xkey_c1,
    seq_tapply_c1,
    seq_tepoch_c1,
    kx_hash0_c2,
    kx_hash1_c2,
    tc_hit_c5,
    tc_instr_c5,
    tc_ext_c5,
    tc_bkt_c5,
    tc_mem_en,
    tc_wr_go,
    tc_key_en,
    tc_ent_en
);

  // verilator lint_off UNUSEDPARAM
  // shared constants, partly used
  `include "kmap_defs.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer INSTR_W = 5;
  localparam integer CRC_W = 32;
  localparam integer RES_W = INSTR_W + MU_EXT_W;
  localparam integer AW = $clog2(DEPTH);
  localparam integer N_ENT = N_TBLK * DEPTH;
  localparam integer ENT_AW = AW + 1;

  // staging fields follow the key width. At 80 bits they are the TCS_*
  // positions, smaller keys only serve the formal proof.
  localparam integer ST_VAL_LO = 0;
  localparam integer ST_MASK_LO = KEY_W;
  localparam integer ST_HVAL_LO = 2 * KEY_W;
  localparam integer ST_HMASK_LO = 3 * KEY_W;
  localparam integer ST_VALID = 4 * KEY_W;
  localparam integer ST_RES_LO = ST_VALID + 1;
  localparam integer ST_W = ST_RES_LO + RES_W;

  localparam [8:0] WORD_CTRL = TC_CTRL[10:2];

  input wire clk;
  input wire gclk_key;
  input wire gclk_cfg;
  input wire rst_n;
  input wire slot_phase;
  input wire slot_hold;
  input wire prs_epoch;
  input wire [2:0] stg_id;
  input wire csr_cfg_sel;
  input wire csr_cfg_wr;
  input wire csr_cfg_rd;
  input wire [13:0] csr_cfg_addr;
  input wire [31:0] csr_cfg_wdata;
  input wire csr_cfg_copy;
  output wire [31:0] tc_cfg_rdata;
  output wire tc_cfg_hit;
  output wire tc_cfg_en;
  input wire csr_tbl_req;
  input wire [CMD_TGT_W-1:0] csr_tbl_tgt;
  input wire [CMD_OP_W-1:0] csr_tbl_op;
  // verilator lint_off UNUSEDSIGNAL
  // partly used command fields
  input wire csr_tbl_view;
  input wire [2:0] csr_tbl_stage;
  input wire [2:0] csr_tbl_unit;
  input wire [CMD_INDEX_W-1:0] csr_tbl_index;
  input wire [STAGING_W-1:0] csr_tbl_wdata;
  // verilator lint_on UNUSEDSIGNAL
  output reg tc_tbl_ack;
  output wire [STAGING_W-1:0] tc_tbl_rdata;
  output wire tc_tbl_sbe;
  output wire tc_tbl_dbe;
  input wire [KEY_W-1:0] kx_tkey_c0;
  // verilator lint_off UNUSEDSIGNAL
  // the chained high half compares the low bits of the exact key
  input wire [XKEY_W-1:0] kx_xkey_c1;
  // verilator lint_on UNUSEDSIGNAL
  input wire seq_tapply_c1;
  input wire seq_tepoch_c1;
  // verilator lint_off UNUSEDSIGNAL
  // a bucket number takes the low bits of a hash
  input wire [CRC_W-1:0] kx_hash0_c2;
  input wire [CRC_W-1:0] kx_hash1_c2;
  // verilator lint_on UNUSEDSIGNAL
  output reg tc_hit_c5;
  output reg [INSTR_W-1:0] tc_instr_c5;
  output reg [MU_EXT_W-1:0] tc_ext_c5;
  output reg [SEL_B_W-1:0] tc_bkt_c5;
  output wire [N_TBLK-1:0] tc_mem_en;
  output wire tc_wr_go;
  output wire tc_key_en;
  output wire tc_ent_en;

  // program banks, TC_CTRL.chain only
  wire tc_bank0_q;
  wire tc_bank1_q;
  wire tc_active;
  wire tc_cfg_chain;

  wire tc_cfg_view;
  wire tc_cfg_known;
  reg [31:0] tc_cfg_value;

  assign tc_cfg_view  = csr_cfg_addr[VIEW_BIT-2];
  assign tc_cfg_known = csr_cfg_addr[8:0] == WORD_CTRL;

  always @* begin
    tc_cfg_value = 32'd0;
    tc_cfg_value[TCC_CHAIN] = tc_cfg_chain;
  end

  // verilator lint_off PINCONNECTEMPTY
  kmap_prog_bank #(
      .WORD_W(1)
  ) u_bank (
      .gclk_cfg        (gclk_cfg),
      .rst_n           (rst_n),
      .prs_epoch       (prs_epoch),
      .csr_cfg_sel     (csr_cfg_sel),
      .csr_cfg_wr      (csr_cfg_wr),
      .csr_cfg_rd      (csr_cfg_rd),
      .csr_cfg_copy    (csr_cfg_copy),
      .bank_view       (tc_cfg_view),
      .bank_pass       (1'b0),
      .bank_field      (tc_cfg_known),
      .bank_known      (tc_cfg_known),
      .bank_word_next  (csr_cfg_wdata[TCC_CHAIN]),
      .bank_value      (tc_cfg_value),
      .bank_cfg_word   (tc_cfg_chain),
      .bank_shadow_word(),
      .bank_active_word(tc_active),
      .bank_load_word  (),
      .bank0_q         (tc_bank0_q),
      .bank1_q         (tc_bank1_q),
      .bank_rdata      (tc_cfg_rdata),
      .bank_hit        (tc_cfg_hit),
      .bank_shadow_en  (),
      .bank_cfg_en     (tc_cfg_en)
  );
  // verilator lint_on PINCONNECTEMPTY

  // command acceptance
  reg tc_cmd_pend;
  wire tc_cmd_mine;
  wire tc_cmd_go;
  wire tc_cmd_wr;
  wire [AW-1:0] tc_cmd_entry;
  wire [ENT_AW-1:0] tc_cmd_low;
  wire [ENT_AW-1:0] tc_cmd_high;

  assign tc_cmd_mine = csr_tbl_req && csr_tbl_tgt == TGT_TERN && csr_tbl_stage == stg_id;
  assign tc_cmd_go = tc_cmd_pend & slot_phase & ~slot_hold;
  assign tc_cmd_wr = csr_tbl_op == OP_WRITE || csr_tbl_op == OP_WRITE_RAW;
  assign tc_wr_go = tc_cmd_go & tc_cmd_wr;

  // index placement by mode
  assign tc_cmd_entry = csr_tbl_index[AW-1:0];
  assign tc_cmd_low = {csr_tbl_index[AW] & ~tc_active, tc_cmd_entry};
  assign tc_cmd_high = {1'b1, tc_cmd_entry};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_cmd_pend <= 1'b0;
    end else if (tc_cmd_mine) begin
      tc_cmd_pend <= 1'b1;
    end else if (tc_cmd_go) begin
      tc_cmd_pend <= 1'b0;
    end
  end

  // entries of both blocks
  reg [N_ENT*KEY_W-1:0] tc_value_q;
  reg [N_ENT*KEY_W-1:0] tc_mask_q;
  reg [N_ENT-1:0] tc_valid_q;
  reg [N_ENT*RES_W-1:0] tc_res_q;
  wire [N_ENT-1:0] tc_ent_wr;
  wire [N_TBLK*KEY_W-1:0] tc_wr_value;
  wire [N_TBLK*KEY_W-1:0] tc_wr_mask;

  // a chained write also stores valid and result in block 1, so one enable
  // covers each entry
  assign tc_wr_value = {
    tc_active ? csr_tbl_wdata[ST_HVAL_LO+:KEY_W] : csr_tbl_wdata[ST_VAL_LO+:KEY_W],
    csr_tbl_wdata[ST_VAL_LO+:KEY_W]
  };
  assign tc_wr_mask = {
    tc_active ? csr_tbl_wdata[ST_HMASK_LO+:KEY_W] : csr_tbl_wdata[ST_MASK_LO+:KEY_W],
    csr_tbl_wdata[ST_MASK_LO+:KEY_W]
  };

  genvar ent;
  generate
    for (ent = 0; ent < N_ENT; ent = ent + 1) begin : g_ent
      localparam integer BLOCK = ent / DEPTH;
      localparam [ENT_AW-1:0] NUMBER = ent;

      assign tc_ent_wr[ent] = tc_wr_go &
          (tc_cmd_low == NUMBER || (tc_active && tc_cmd_high == NUMBER));

      always @(posedge gclk_cfg or negedge rst_n) begin
        if (!rst_n) begin
          tc_value_q[KEY_W*ent+:KEY_W] <= {KEY_W{1'b0}};
          tc_mask_q[KEY_W*ent+:KEY_W]  <= {KEY_W{1'b0}};
          tc_valid_q[ent]              <= 1'b0;
          tc_res_q[RES_W*ent+:RES_W]   <= {RES_W{1'b0}};
        end else if (tc_ent_wr[ent]) begin
          tc_value_q[KEY_W*ent+:KEY_W] <= tc_wr_value[KEY_W*BLOCK+:KEY_W];
          tc_mask_q[KEY_W*ent+:KEY_W]  <= tc_wr_mask[KEY_W*BLOCK+:KEY_W];
          tc_valid_q[ent]              <= csr_tbl_wdata[ST_VALID];
          tc_res_q[RES_W*ent+:RES_W]   <= csr_tbl_wdata[ST_RES_LO+:RES_W];
        end
      end
    end
  endgenerate

  assign tc_ent_en = |tc_ent_wr;

  // entry read
  reg [STAGING_W-1:0] tc_tbl_word;
  reg [KEY_W-1:0] tc_rd_value;
  reg [KEY_W-1:0] tc_rd_mask;
  reg [KEY_W-1:0] tc_rd_hval;
  reg [KEY_W-1:0] tc_rd_hmask;
  reg tc_rd_valid;
  reg [RES_W-1:0] tc_rd_res;
  wire [ST_W-1:0] tc_rd_word;
  integer rd_ent;

  always @* begin
    tc_rd_value = {KEY_W{1'b0}};
    tc_rd_mask  = {KEY_W{1'b0}};
    tc_rd_hval  = {KEY_W{1'b0}};
    tc_rd_hmask = {KEY_W{1'b0}};
    tc_rd_valid = 1'b0;
    tc_rd_res   = {RES_W{1'b0}};
    for (rd_ent = 0; rd_ent < N_ENT; rd_ent = rd_ent + 1) begin
      if (tc_cmd_low == rd_ent[ENT_AW-1:0]) begin
        tc_rd_value = tc_rd_value | tc_value_q[KEY_W*rd_ent+:KEY_W];
        tc_rd_mask  = tc_rd_mask | tc_mask_q[KEY_W*rd_ent+:KEY_W];
        tc_rd_valid = tc_rd_valid | tc_valid_q[rd_ent];
        tc_rd_res   = tc_rd_res | tc_res_q[RES_W*rd_ent+:RES_W];
      end
      if (tc_active && tc_cmd_high == rd_ent[ENT_AW-1:0]) begin
        tc_rd_hval  = tc_rd_hval | tc_value_q[KEY_W*rd_ent+:KEY_W];
        tc_rd_hmask = tc_rd_hmask | tc_mask_q[KEY_W*rd_ent+:KEY_W];
      end
    end
  end

  assign tc_rd_word = {tc_rd_res, tc_rd_valid, tc_rd_hmask, tc_rd_hval, tc_rd_mask, tc_rd_value};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_tbl_ack <= 1'b0;
    end else begin
      tc_tbl_ack <= tc_cmd_go;
    end
  end

  // the answer word is clocked only by a command and by its acknowledge, which
  // returns it to zero for the stage's OR of answers
  wire tc_ans_en;
  wire tc_ans_gclk;

  assign tc_ans_en = tc_cmd_go | tc_tbl_ack;

  kmap_icg u_ans_icg (
      .clk        (clk),
      .icg_en     (tc_ans_en),
      .icg_test_en(1'b0),
      .icg_gclk   (tc_ans_gclk)
  );

  always @(posedge tc_ans_gclk or negedge rst_n) begin
    if (!rst_n) begin
      tc_tbl_word <= {STAGING_W{1'b0}};
    end else begin
      if (tc_cmd_go && !tc_cmd_wr) begin
        tc_tbl_word <= {{(STAGING_W - ST_W) {1'b0}}, tc_rd_word};
      end else begin
        tc_tbl_word <= {STAGING_W{1'b0}};
      end
    end
  end

  assign tc_tbl_rdata = tc_tbl_word;
  assign tc_tbl_sbe   = 1'b0;
  assign tc_tbl_dbe   = 1'b0;

  // cycle 1 key register
  reg tc_look_q;
  reg tc_chain_q;
  reg [KEY_W-1:0] tc_key0_q;
  reg [KEY_W-1:0] tc_key1_q;
  wire tc_chain_c1;
  wire tc_key_load;

  assign tc_chain_c1 = seq_tepoch_c1 ? tc_bank1_q : tc_bank0_q;
  assign tc_key_load = seq_tapply_c1 & slot_phase & ~slot_hold;

  always @(posedge gclk_key or negedge rst_n) begin
    if (!rst_n) begin
      tc_look_q <= 1'b0;
    end else if (slot_phase && !slot_hold) begin
      tc_look_q <= seq_tapply_c1;
    end
  end

  always @(posedge gclk_key) begin
    if (tc_key_load) begin
      tc_chain_q <= tc_chain_c1;
      tc_key0_q  <= kx_tkey_c0;
      tc_key1_q  <= tc_chain_c1 ? kx_xkey_c1[KEY_W-1:0] : kx_tkey_c0;
    end
  end

  // cycle 2 block compare
  wire [N_ENT-1:0] tc_cmp_c2;
  wire [N_ENT-1:0] tc_match_c2;
  wire tc_match_load;
  reg [N_ENT-1:0] tc_match_q;

  generate
    for (ent = 0; ent < N_ENT; ent = ent + 1) begin : g_cmp
      if (ent < DEPTH) begin : g_block0
        assign tc_cmp_c2[ent] = ~|((tc_key0_q ^ tc_value_q[KEY_W*ent+:KEY_W]) &
            tc_mask_q[KEY_W*ent+:KEY_W]);
        assign tc_match_c2[ent] = tc_valid_q[ent] & tc_cmp_c2[ent] &
            (~tc_chain_q | tc_cmp_c2[ent+DEPTH]);
      end else begin : g_block1
        assign tc_cmp_c2[ent] = ~|((tc_key1_q ^ tc_value_q[KEY_W*ent+:KEY_W]) &
            tc_mask_q[KEY_W*ent+:KEY_W]);
        assign tc_match_c2[ent] = ~tc_chain_q & tc_valid_q[ent] & tc_cmp_c2[ent];
      end
    end
  endgenerate

  assign tc_match_load = tc_look_q & ~slot_phase & ~slot_hold;
  assign tc_mem_en = {N_TBLK{tc_match_load}};

  // match vector gate
  wire tc_match_gclk;

  kmap_icg u_match_icg (
      .clk        (clk),
      .icg_en     (tc_match_load),
      .icg_test_en(1'b0),
      .icg_gclk   (tc_match_gclk)
  );

  always @(posedge tc_match_gclk) begin
    if (tc_match_load) begin
      tc_match_q <= tc_match_c2;
    end
  end

  // cycle 3 priority encode
  localparam integer LEVELS = $clog2(N_ENT);
  localparam integer LEAVES = 1 << LEVELS;

  wire [2*LEAVES-1:1] tc_node_vld_c3;
  wire [2*LEAVES*RES_W-1:RES_W] tc_node_res_c3;
  wire [RES_W-1:0] tc_win_c3;
  wire tc_sel_load;
  genvar node;

  generate
    for (node = 0; node < LEAVES; node = node + 1) begin : g_leaf
      if (node < N_ENT) begin : g_entry
        assign tc_node_vld_c3[LEAVES+node] = tc_match_q[node];
        assign tc_node_res_c3[RES_W*(LEAVES+node)+:RES_W] = tc_res_q[RES_W*node+:RES_W];
      end else begin : g_empty
        assign tc_node_vld_c3[LEAVES+node] = 1'b0;
        assign tc_node_res_c3[RES_W*(LEAVES+node)+:RES_W] = {RES_W{1'b0}};
      end
    end

    for (node = 1; node < LEAVES; node = node + 1) begin : g_pair
      assign tc_node_vld_c3[node] = tc_node_vld_c3[2*node] | tc_node_vld_c3[2*node+1];
      assign tc_node_res_c3[RES_W*node+:RES_W] = tc_node_vld_c3[2*node] ?
          tc_node_res_c3[RES_W*(2*node)+:RES_W] : tc_node_res_c3[RES_W*(2*node+1)+:RES_W];
    end
  endgenerate

  assign tc_win_c3   = tc_node_res_c3[RES_W+:RES_W];

  assign tc_sel_load = tc_look_q & slot_phase & ~slot_hold;

  always @(posedge gclk_key or negedge rst_n) begin
    if (!rst_n) begin
      tc_hit_c5 <= 1'b0;
    end else if (slot_phase && !slot_hold) begin
      tc_hit_c5 <= tc_look_q & tc_node_vld_c3[1];
    end
  end

  always @(posedge gclk_key) begin
    if (tc_sel_load) begin
      tc_instr_c5 <= tc_win_c3[INSTR_W-1:0];
      tc_ext_c5   <= tc_win_c3[INSTR_W+:MU_EXT_W];
    end
  end

  // The bucket number of a winning group entry on a hash is taken here,
  // while kx still holds the hashes, and only for such an entry.
  wire [EXT_SEL_SRC_W-1:0] tc_win_src_c3;
  wire tc_bkt_load;

  assign tc_win_src_c3 = tc_win_c3[INSTR_W+EXT_SEL_SRC_LO+:EXT_SEL_SRC_W];
  assign tc_bkt_load = tc_sel_load & tc_node_vld_c3[1] &
      (tc_win_src_c3 == SELS_HASH0 || tc_win_src_c3 == SELS_HASH1);

  always @(posedge gclk_key) begin
    if (tc_bkt_load) begin
      tc_bkt_c5 <= tc_win_src_c3 == SELS_HASH1 ? kx_hash1_c2[SEL_B_W-1:0] :
          kx_hash0_c2[SEL_B_W-1:0];
    end
  end

  // The match vector has its own gate, so the key bank opens in odd cycles
  // only. A hit flag left by the last lookup clears at the next slot end.
  assign tc_key_en = tc_key_load | tc_sel_load | (tc_hit_c5 & slot_phase & ~slot_hold);

endmodule
