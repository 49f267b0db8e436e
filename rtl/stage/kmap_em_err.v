module kmap_em_err (
    clk,
    rst_n,
    slot_phase,
    slot_hold,
    em_cmd_index,
    em_cmd_raw,
    em_word_cmd,
    em_word_ad,
    em_word_sel,
    em_word_sbe,
    em_word_dbe,
    em_ad_unit_c8,
    em_ad_addr_c8,
    em_ways_c4,
    em_way_addr_c4,
    em_way_sbe_c4,
    em_way_dbe_c4,
    em_err_sbe,
    em_err_dbe,
    em_err_loc
);

  // verilator lint_off UNUSEDPARAM
  // shared definitions, not every one is used here
  `include "kmap_defs.vh"
  `include "kmap_regs.vh"
  `include "kmap_em_word.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire slot_phase;
  input wire slot_hold;
  input wire [MU_AW-1:0] em_cmd_index;
  input wire em_cmd_raw;
  input wire em_word_cmd;
  input wire em_word_ad;
  input wire [N_UNIT-1:0] em_word_sel;
  input wire em_word_sbe;
  input wire em_word_dbe;
  input wire [N_UNIT-1:0] em_ad_unit_c8;
  input wire [MU_AW-1:0] em_ad_addr_c8;
  input wire [N_WAY*N_UNIT-1:0] em_ways_c4;
  input wire [N_WAY*MU_AW-1:0] em_way_addr_c4;
  input wire [N_WAY-1:0] em_way_sbe_c4;
  input wire [N_WAY-1:0] em_way_dbe_c4;
  output reg [ERR_CNT_W-1:0] em_err_sbe;
  output reg [EM_GROUP_W-1:0] em_err_dbe;
  output reg [ERR_LOC_W-1:0] em_err_loc;

  // error reports, registered once more to keep the location encode out of
  // the decode cycle
  reg [N_UNIT-1:0] em_dbe_units;
  reg [N_UNIT*MU_AW-1:0] em_unit_addr;
  reg [N_WAY:0] em_rep_sbe_q;
  reg [N_UNIT-1:0] em_rep_dbe_q;
  reg [EM_GROUP_W-1:0] em_rep_group_q;
  reg [N_UNIT*MU_AW-1:0] em_rep_addr_q;
  reg [ERR_CNT_W-1:0] em_sbe_count;
  reg [ERR_LOC_W-1:0] em_loc;
  wire em_word_counted;
  integer unit_report;
  integer way_report;
  integer sbe_source;
  integer dbe_unit;
  integer addr_unit;

  assign em_word_counted = em_word_ad | (em_word_cmd & ~em_cmd_raw);

  always @* begin
    em_dbe_units = em_word_sel & {N_UNIT{em_word_counted & em_word_dbe}};
    for (unit_report = 0; unit_report < N_UNIT; unit_report = unit_report + 1) begin
      if (slot_phase) begin
        em_unit_addr[MU_AW*unit_report+:MU_AW] = em_cmd_index;
      end else if (em_ad_unit_c8[unit_report]) begin
        em_unit_addr[MU_AW*unit_report+:MU_AW] = em_ad_addr_c8;
      end else begin
        em_unit_addr[MU_AW*unit_report+:MU_AW] = {MU_AW{1'b0}};
      end
      for (way_report = 0; way_report < N_WAY; way_report = way_report + 1) begin
        // The way map holds its last lookup, so a unit re-roled since then
        // takes the way address only with that way's own flag.
        if (em_ways_c4[N_UNIT*way_report+unit_report] && em_way_dbe_c4[way_report]) begin
          em_dbe_units[unit_report] = 1'b1;
          em_unit_addr[MU_AW*unit_report+:MU_AW] = em_way_addr_c4[MU_AW*way_report+:MU_AW];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_rep_sbe_q   <= {(N_WAY + 1) {1'b0}};
      em_rep_dbe_q   <= {N_UNIT{1'b0}};
      em_rep_group_q <= {EM_GROUP_W{1'b0}};
    end else if (slot_hold) begin
      em_rep_sbe_q   <= {(N_WAY + 1) {1'b0}};
      em_rep_dbe_q   <= {N_UNIT{1'b0}};
      em_rep_group_q <= {EM_GROUP_W{1'b0}};
    end else begin
      em_rep_sbe_q   <= {em_word_counted & em_word_sbe, em_way_sbe_c4};
      em_rep_dbe_q   <= em_dbe_units;
      em_rep_group_q <= {em_word_counted & em_word_dbe, |em_way_dbe_c4};
    end
  end

  // Each address loads only with its unit's double-bit flag, the one case in
  // which it is read, rather than following the slot phase in every cycle.
  always @(posedge clk) begin
    for (addr_unit = 0; addr_unit < N_UNIT; addr_unit = addr_unit + 1) begin
      if (!slot_hold && em_dbe_units[addr_unit]) begin
        em_rep_addr_q[MU_AW*addr_unit+:MU_AW] <= em_unit_addr[MU_AW*addr_unit+:MU_AW];
      end
    end
  end

  always @* begin
    em_sbe_count = {ERR_CNT_W{1'b0}};
    for (sbe_source = 0; sbe_source <= N_WAY; sbe_source = sbe_source + 1) begin
      em_sbe_count = em_sbe_count + {{(ERR_CNT_W - 1) {1'b0}}, em_rep_sbe_q[sbe_source]};
    end

    em_loc = {ERR_LOC_W{1'b0}};
    for (dbe_unit = N_UNIT - 1; dbe_unit >= 0; dbe_unit = dbe_unit - 1) begin
      if (em_rep_dbe_q[dbe_unit]) begin
        em_loc = {dbe_unit[ERR_MEM_W-1:0], em_rep_addr_q[MU_AW*dbe_unit+:MU_AW]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_err_sbe <= {ERR_CNT_W{1'b0}};
      em_err_dbe <= {EM_GROUP_W{1'b0}};
      em_err_loc <= {ERR_LOC_W{1'b0}};
    end else begin
      em_err_sbe <= em_sbe_count;
      em_err_dbe <= em_rep_group_q;
      em_err_loc <= em_loc;
    end
  end

endmodule
