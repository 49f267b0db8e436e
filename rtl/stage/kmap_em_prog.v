module kmap_em_prog (
    gclk_cfg,
    rst_n,
    csr_cfg_sel,
    prs_epoch,
    csr_cfg_wr,
    csr_cfg_rd,
    csr_cfg_addr,
    csr_cfg_wdata,
    csr_cfg_copy,
    em_cfg_rdata,
    em_cfg_hit,
    em_cfg_en,
    seq_ad_rd_c5,
    seq_ad_tern_c5,
    seq_epoch_c5,
    em_ad_rank_c5,
    seq_ad_rd_c6,
    seq_ad_tern_c6,
    seq_epoch_c6,
    em_ad_rank_c6,
    em_roles_diff,
    em_ways_b0,
    em_ways_b1,
    em_kmask_b0,
    em_kmask_b1,
    em_rmw_units_b0,
    em_rmw_units_b1,
    em_rmw_has_b0,
    em_rmw_has_b1,
    em_rmw_unit_b0,
    em_rmw_unit_b1,
    em_rmw_role_act,
    em_ad_unit_c5,
    em_ad_unit_c6
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_regs.vh"
  `include "kmap_em_word.vh"
  // verilator lint_on UNUSEDPARAM

  input wire gclk_cfg;
  input wire rst_n;
  input wire csr_cfg_sel;
  input wire prs_epoch;
  input wire csr_cfg_wr;
  input wire csr_cfg_rd;
  input wire [13:0] csr_cfg_addr;
  input wire [31:0] csr_cfg_wdata;
  input wire csr_cfg_copy;
  output wire [31:0] em_cfg_rdata;
  output wire em_cfg_hit;
  output wire em_cfg_en;
  input wire seq_ad_rd_c5;
  input wire seq_ad_tern_c5;
  input wire seq_epoch_c5;
  input wire [AD_RANK_W-1:0] em_ad_rank_c5;
  input wire seq_ad_rd_c6;
  input wire seq_ad_tern_c6;
  input wire seq_epoch_c6;
  input wire [AD_RANK_W-1:0] em_ad_rank_c6;
  output wire em_roles_diff;
  output wire [N_WAY*N_UNIT-1:0] em_ways_b0;
  output wire [N_WAY*N_UNIT-1:0] em_ways_b1;
  output wire [XKEY_W-1:0] em_kmask_b0;
  output wire [XKEY_W-1:0] em_kmask_b1;
  output wire [N_RMW*N_UNIT-1:0] em_rmw_units_b0;
  output wire [N_RMW*N_UNIT-1:0] em_rmw_units_b1;
  output wire [N_RMW-1:0] em_rmw_has_b0;
  output wire [N_RMW-1:0] em_rmw_has_b1;
  output wire [N_RMW*UNIT_W-1:0] em_rmw_unit_b0;
  output wire [N_RMW*UNIT_W-1:0] em_rmw_unit_b1;
  output wire [N_UNIT-1:0] em_rmw_role_act;
  output wire [N_UNIT-1:0] em_ad_unit_c5;
  output wire [N_UNIT-1:0] em_ad_unit_c6;

  // lowest unit holding a role
  function [N_UNIT-1:0] em_first_of;
    input [ROLES_W-1:0] roles;
    input [ROLE_W-1:0] role;
    integer unit;
    reg found;
    begin
      em_first_of = {N_UNIT{1'b0}};
      found = 1'b0;
      for (unit = 0; unit < N_UNIT; unit = unit + 1) begin
        if (!found && roles[ROLE_W*unit+:ROLE_W] == role) begin
          em_first_of[unit] = 1'b1;
          found = 1'b1;
        end
      end
    end
  endfunction

  // unit holding a role for the rank-th time, in ascending unit order
  function [N_UNIT-1:0] em_nth_of;
    input [ROLES_W-1:0] roles;
    input [ROLE_W-1:0] role;
    input [AD_RANK_W-1:0] rank;
    integer unit;
    reg [UNIT_W:0] seen;
    begin
      em_nth_of = {N_UNIT{1'b0}};
      seen = {(UNIT_W + 1) {1'b0}};
      for (unit = 0; unit < N_UNIT; unit = unit + 1) begin
        if (roles[ROLE_W*unit+:ROLE_W] == role) begin
          em_nth_of[unit] = seen == {{(UNIT_W + 1 - AD_RANK_W) {1'b0}}, rank};
          seen = seen + 1'b1;
        end
      end
    end
  endfunction

  // number of the unit in a one-hot set
  function [UNIT_W-1:0] em_unit_num;
    input [N_UNIT-1:0] onehot;
    integer unit;
    begin
      em_unit_num = {UNIT_W{1'b0}};
      for (unit = 0; unit < N_UNIT; unit = unit + 1) begin
        if (onehot[unit]) begin
          em_unit_num = em_unit_num | unit[UNIT_W-1:0];
        end
      end
    end
  endfunction

  // compared key bytes, 0 and values over 16 mean all
  function [XKEY_W-1:0] em_key_mask;
    input [EMC_KB_W-1:0] key_bytes;
    integer lane;
    begin
      for (lane = 0; lane < XKEY_LANES; lane = lane + 1) begin
        em_key_mask[8*lane+:8] = {8{(key_bytes == 0) || (key_bytes > KEY_BYTES_MAX) ||
            (lane[EMC_KB_W-1:0] < key_bytes)}};
      end
    end
  endfunction

  wire [EMC_W-1:0] em_bank0_q;
  wire [EMC_W-1:0] em_bank1_q;
  // verilator lint_off UNUSEDSIGNAL
  // the active bank is read for its roles
  wire [EMC_W-1:0] em_active;
  // verilator lint_on UNUSEDSIGNAL
  wire [EMC_W-1:0] em_shadow;
  reg [EMC_W-1:0] em_shadow_next;

  wire em_cfg_view;
  wire [8:0] em_cfg_word;
  wire [EMC_W-1:0] em_cfg_bank;
  reg em_cfg_known;
  reg [31:0] em_cfg_value;

  // program access
  assign em_cfg_view = csr_cfg_addr[VIEW_BIT-2];
  assign em_cfg_word = csr_cfg_addr[8:0];

  always @* begin
    em_cfg_known   = 1'b1;
    em_cfg_value   = 32'd0;
    em_shadow_next = em_shadow;
    if (em_cfg_word == WORD_ROLES) begin
      em_cfg_value = em_cfg_bank[EMC_ROLES_LO+:ROLES_W];
      em_shadow_next[EMC_ROLES_LO+:ROLES_W] = csr_cfg_wdata;
    end else if (em_cfg_word == WORD_CTRL) begin
      em_cfg_value[EMC_KB_W-1:0] = em_cfg_bank[EMC_KB_LO+:EMC_KB_W];
      em_shadow_next[EMC_KB_LO+:EMC_KB_W] = csr_cfg_wdata[EMC_KB_W-1:0];
    end else begin
      em_cfg_known = 1'b0;
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  kmap_prog_bank #(
      .WORD_W(EMC_W)
  ) u_bank (
      .gclk_cfg        (gclk_cfg),
      .rst_n           (rst_n),
      .prs_epoch       (prs_epoch),
      .csr_cfg_sel     (csr_cfg_sel),
      .csr_cfg_wr      (csr_cfg_wr),
      .csr_cfg_rd      (csr_cfg_rd),
      .csr_cfg_copy    (csr_cfg_copy),
      .bank_view       (em_cfg_view),
      .bank_pass       (1'b0),
      .bank_field      (em_cfg_known),
      .bank_known      (em_cfg_known),
      .bank_word_next  (em_shadow_next),
      .bank_value      (em_cfg_value),
      .bank_cfg_word   (em_cfg_bank),
      .bank_shadow_word(em_shadow),
      .bank_active_word(em_active),
      .bank_load_word  (),
      .bank0_q         (em_bank0_q),
      .bank1_q         (em_bank1_q),
      .bank_rdata      (em_cfg_rdata),
      .bank_hit        (em_cfg_hit),
      .bank_shadow_en  (),
      .bank_cfg_en     (em_cfg_en)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign em_roles_diff = em_bank0_q[EMC_ROLES_LO+:ROLES_W] != em_bank1_q[EMC_ROLES_LO+:ROLES_W];

  // role decode per bank
  genvar way;
  generate
    for (way = 0; way < N_WAY; way = way + 1) begin : g_role
      localparam [ROLE_W-1:0] WAY_ROLE = ROLE_WAY0 + way;
      assign em_ways_b0[N_UNIT*way+:N_UNIT] = em_first_of(
          em_bank0_q[EMC_ROLES_LO+:ROLES_W], WAY_ROLE
      );
      assign em_ways_b1[N_UNIT*way+:N_UNIT] = em_first_of(
          em_bank1_q[EMC_ROLES_LO+:ROLES_W], WAY_ROLE
      );
    end
  endgenerate

  assign em_kmask_b0 = em_key_mask(em_bank0_q[EMC_KB_LO+:EMC_KB_W]);
  assign em_kmask_b1 = em_key_mask(em_bank1_q[EMC_KB_LO+:EMC_KB_W]);

  // read-modify-write clients, each served by the lowest unit with its role
  genvar client;
  generate
    for (client = 0; client < N_RMW; client = client + 1) begin : g_client
      localparam [ROLE_W-1:0] CLIENT_ROLE = ROLE_REG0 + client;
      assign em_rmw_units_b0[N_UNIT*client+:N_UNIT] = em_first_of(
          em_bank0_q[EMC_ROLES_LO+:ROLES_W], CLIENT_ROLE
      );
      assign em_rmw_units_b1[N_UNIT*client+:N_UNIT] = em_first_of(
          em_bank1_q[EMC_ROLES_LO+:ROLES_W], CLIENT_ROLE
      );
      assign em_rmw_has_b0[client] = |em_rmw_units_b0[N_UNIT*client+:N_UNIT];
      assign em_rmw_has_b1[client] = |em_rmw_units_b1[N_UNIT*client+:N_UNIT];
      assign em_rmw_unit_b0[UNIT_W*client+:UNIT_W] = em_unit_num(
          em_rmw_units_b0[N_UNIT*client+:N_UNIT]
      );
      assign em_rmw_unit_b1[UNIT_W*client+:UNIT_W] = em_unit_num(
          em_rmw_units_b1[N_UNIT*client+:N_UNIT]
      );
    end
  endgenerate

  // units in a read-modify-write role of the active epoch take no spare-cycle command
  genvar role_unit;
  generate
    for (role_unit = 0; role_unit < N_UNIT; role_unit = role_unit + 1) begin : g_rmw_role
      wire [ROLE_W-1:0] role;
      assign role = em_active[EMC_ROLES_LO+ROLE_W*role_unit+:ROLE_W];
      assign em_rmw_role_act[role_unit] = (role >= ROLE_REG0) && (role <= ROLE_COUNT);
    end
  endgenerate

  // cycles 5 and 6: action data unit of the packet's epoch
  wire [ROLES_W-1:0] em_roles_c5;

  assign em_roles_c5 = seq_epoch_c5 ? em_bank1_q[EMC_ROLES_LO+:ROLES_W] :
      em_bank0_q[EMC_ROLES_LO+:ROLES_W];
  assign em_ad_unit_c5 = em_nth_of(
      em_roles_c5, seq_ad_tern_c5 ? ROLE_TAD : ROLE_XAD, em_ad_rank_c5
  ) & {N_UNIT{seq_ad_rd_c5}};

  wire [ROLES_W-1:0] em_roles_c6;

  assign em_roles_c6 = seq_epoch_c6 ? em_bank1_q[EMC_ROLES_LO+:ROLES_W] :
      em_bank0_q[EMC_ROLES_LO+:ROLES_W];
  assign em_ad_unit_c6 = em_nth_of(
      em_roles_c6, seq_ad_tern_c6 ? ROLE_TAD : ROLE_XAD, em_ad_rank_c6
  ) & {N_UNIT{seq_ad_rd_c6}};

endmodule
