module kmap_pwr #(
    parameter integer BANKS = 8,
    parameter integer COUNTERS = 1,
    parameter integer COUNT_W = 32,
    parameter integer CARRIAGE = 1
) (
    clk,
    rst_n,
    csr_cfg_sel,
    csr_cfg_wr,
    csr_cfg_rd,
    csr_cfg_addr,
    csr_cfg_wdata,
    pwr_cfg_rdata,
    pwr_cfg_hit,
    pwr_bank_en,
    pwr_test_en,
    pwr_gclk,
    pwr_carriage_en,
    pwr_carriage_gclk,
    pwr_ev_slot,
    pwr_ev_xlook,
    pwr_ev_tlook,
    pwr_ev_rmw,
    pwr_ev_memen
);

  // verilator lint_off UNUSEDPARAM
  // shared constants, partly used
  `include "kmap_defs.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  // counter numbers, in register order
  localparam integer CNT_SLOTS = 0;
  localparam integer CNT_XLOOK = 1;
  localparam integer CNT_TLOOK = 2;
  localparam integer CNT_RMW = 3;
  localparam integer CNT_MEMEN = 4;
  localparam integer CNT_OPEN = 5;
  localparam integer N_COUNT = CNT_OPEN + N_PWR_BANK;

  // last bank holds the counters
  localparam integer BANK_OWN = BANKS - 1;
  localparam integer CNT_OWN = CNT_OPEN + BANK_OWN;
  localparam integer N_GCOUNT = CNT_OWN;

  localparam integer INC_W = PWR_MEMEN_W;
  localparam [8:0] WORD_BASE = PWR_BASE[10:2];
  localparam [3:0] WORD_OPEN = PWR_OPEN[5:2];
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  input wire clk;
  // verilator lint_off UNUSEDSIGNAL
  // wdata unused, rest without counters
  input wire rst_n;
  input wire csr_cfg_sel;
  input wire csr_cfg_wr;
  input wire csr_cfg_rd;
  input wire [13:0] csr_cfg_addr;
  input wire [31:0] csr_cfg_wdata;
  // verilator lint_on UNUSEDSIGNAL
  output wire [31:0] pwr_cfg_rdata;
  output wire pwr_cfg_hit;
  // verilator lint_off UNUSEDSIGNAL
  // split banks leave some bits unused
  input wire [BANKS-1:0] pwr_bank_en;
  input wire [CARRIAGE-1:0] pwr_carriage_en;
  // verilator lint_on UNUSEDSIGNAL
  input wire pwr_test_en;
  output wire [BANKS-1:0] pwr_gclk;
  output wire [CARRIAGE-1:0] pwr_carriage_gclk;
  // verilator lint_off UNUSEDSIGNAL
  input wire pwr_ev_slot;
  input wire pwr_ev_xlook;
  input wire pwr_ev_tlook;
  input wire [PWR_RMW_W-1:0] pwr_ev_rmw;
  input wire [PWR_MEMEN_W-1:0] pwr_ev_memen;
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker
  wire [BANKS-1:0] pwr_gate_en;
  wire [BANKS-1:0] pwr_open;
  wire [N_COUNT-1:0] pwr_clear;
  wire [N_COUNT*COUNT_W-1:0] pwr_counts;
  wire pwr_event_en;
  wire pwr_event_gclk;
  wire [N_COUNT-1:0] pwr_counter_en;
  wire [N_COUNT-1:0] pwr_counter_gclk;
  // verilator lint_on UNUSEDSIGNAL

  // bank gates
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      if (COUNTERS != 0 && bank == BANK_OWN) begin : g_own
        assign pwr_gate_en[bank] = |pwr_counter_en[N_GCOUNT-1:0];
        assign pwr_gclk[bank]    = 1'b0;
        assign pwr_open[bank]    = pwr_gate_en[bank];
      end else if (CARRIAGE > 1 && bank == 0) begin : g_split
        assign pwr_gate_en[bank] = pwr_bank_en[bank];
        assign pwr_gclk[bank]    = 1'b0;
        assign pwr_open[bank]    = |pwr_carriage_en;
      end else begin : g_gate
        assign pwr_gate_en[bank] = pwr_bank_en[bank];
        assign pwr_open[bank]    = pwr_gate_en[bank];

        kmap_icg u_icg (
            .clk        (clk),
            .icg_en     (pwr_gate_en[bank]),
            .icg_test_en(pwr_test_en),
            .icg_gclk   (pwr_gclk[bank])
        );
      end
    end
  endgenerate

  // Bank 0 split into one gate per slot register, so a header opens only the
  // registers it passes through. Bank 0 counts as open when any of them is.
  genvar carry;
  generate
    if (CARRIAGE > 1) begin : g_carriage
      for (carry = 0; carry < CARRIAGE; carry = carry + 1) begin : g_carry
        kmap_icg u_icg (
            .clk        (clk),
            .icg_en     (pwr_carriage_en[carry]),
            .icg_test_en(pwr_test_en),
            .icg_gclk   (pwr_carriage_gclk[carry])
        );
      end
    end else begin : g_whole
      assign pwr_carriage_gclk = pwr_gclk[0];
    end
  endgenerate

  genvar cnt;
  generate
    if (COUNTERS != 0) begin : g_count
      wire pwr_cfg_view;
      wire pwr_cfg_block;
      wire [N_COUNT-1:0] pwr_cfg_sel;
      reg [31:0] pwr_cfg_value;
      reg [31:0] pwr_cfg_rdata_q;
      reg pwr_cfg_hit_q;
      reg [N_GCOUNT*INC_W-1:0] pwr_inc;
      reg [N_GCOUNT*INC_W-1:0] pwr_inc_q;
      reg [N_COUNT-1:0] pwr_clear_q;
      reg [N_GCOUNT*COUNT_W-1:0] pwr_next;
      reg [N_GCOUNT-1:0] pwr_change;
      reg [COUNT_W:0] pwr_sum;
      wire pwr_own_inc;
      reg pwr_own_inc_q;
      reg [COUNT_W-1:0] pwr_own_q;
      integer rd;
      integer gate;
      integer add;

      // register access
      assign pwr_cfg_view  = csr_cfg_addr[VIEW_BIT-2];
      assign pwr_cfg_block = csr_cfg_addr[8:4] == WORD_BASE[8:4];

      for (cnt = 0; cnt < N_COUNT; cnt = cnt + 1) begin : g_sel
        localparam integer INDEX = cnt;
        localparam integer OPEN = cnt - CNT_OPEN;
        localparam [3:0] WORD = (cnt < CNT_OPEN) ? INDEX[3:0] : WORD_OPEN + OPEN[3:0];
        assign pwr_cfg_sel[cnt] = pwr_cfg_block & (csr_cfg_addr[3:0] == WORD);
      end

      assign pwr_clear = {N_COUNT{csr_cfg_wr & csr_cfg_sel & ~pwr_cfg_view}} & pwr_cfg_sel;

      always @* begin
        pwr_cfg_value = 32'd0;
        for (rd = 0; rd < N_COUNT; rd = rd + 1) begin
          if (pwr_cfg_sel[rd]) begin
            pwr_cfg_value[COUNT_W-1:0] = pwr_cfg_value[COUNT_W-1:0] |
                pwr_counts[COUNT_W*rd+:COUNT_W];
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pwr_cfg_hit_q   <= 1'b0;
          pwr_cfg_rdata_q <= 32'd0;
        end else begin
          pwr_cfg_hit_q   <= (csr_cfg_wr | csr_cfg_rd) & csr_cfg_sel & (|pwr_cfg_sel);
          pwr_cfg_rdata_q <= (csr_cfg_rd & csr_cfg_sel) ? pwr_cfg_value : 32'd0;
        end
      end

      assign pwr_cfg_hit   = pwr_cfg_hit_q;
      assign pwr_cfg_rdata = pwr_cfg_rdata_q;

      // increments of this cycle
      always @* begin
        pwr_inc = {N_GCOUNT * INC_W{1'b0}};
        pwr_inc[INC_W*CNT_SLOTS+:INC_W] = {{(INC_W - 1) {1'b0}}, pwr_ev_slot};
        pwr_inc[INC_W*CNT_XLOOK+:INC_W] = {{(INC_W - 1) {1'b0}}, pwr_ev_xlook};
        pwr_inc[INC_W*CNT_TLOOK+:INC_W] = {{(INC_W - 1) {1'b0}}, pwr_ev_tlook};
        pwr_inc[INC_W*CNT_RMW+:INC_W] = {{(INC_W - PWR_RMW_W) {1'b0}}, pwr_ev_rmw};
        pwr_inc[INC_W*CNT_MEMEN+:INC_W] = pwr_ev_memen;

        // open cycles, test mode included
        for (gate = 0; gate < BANK_OWN; gate = gate + 1) begin
          pwr_inc[INC_W*(CNT_OPEN+gate)+:INC_W] = {
            {(INC_W - 1) {1'b0}}, pwr_open[gate] | pwr_test_en
          };
        end
      end

      // The events and clears of a cycle are registered and reach the counters
      // one cycle later. The events come from the stage inputs through its
      // memory enables, too late for an add in the same cycle. The gate of
      // these registers also opens in the cycle after an event or a clear, to
      // load the zero that follows it.
      assign pwr_event_en = (|pwr_inc) | pwr_own_inc | (|pwr_clear) |
          (|pwr_inc_q) | pwr_own_inc_q | (|pwr_clear_q);

      kmap_icg u_event_icg (
          .clk        (clk),
          .icg_en     (pwr_event_en),
          .icg_test_en(pwr_test_en),
          .icg_gclk   (pwr_event_gclk)
      );

      always @(posedge pwr_event_gclk or negedge rst_n) begin
        if (!rst_n) begin
          pwr_inc_q     <= {N_GCOUNT * INC_W{1'b0}};
          pwr_own_inc_q <= 1'b0;
          pwr_clear_q   <= {N_COUNT{1'b0}};
        end else begin
          pwr_inc_q     <= pwr_inc;
          pwr_own_inc_q <= pwr_own_inc;
          pwr_clear_q   <= pwr_clear;
        end
      end

      // saturating add, clear wins
      always @* begin
        for (add = 0; add < N_GCOUNT; add = add + 1) begin
          pwr_sum = {1'b0, pwr_counts[COUNT_W*add+:COUNT_W]} +
              {{(COUNT_W + 1 - INC_W) {1'b0}}, pwr_inc_q[INC_W*add+:INC_W]};
          pwr_change[add] = (|pwr_inc_q[INC_W*add+:INC_W]) &
              (pwr_counts[COUNT_W*add+:COUNT_W] != COUNT_MAX);
          if (pwr_clear_q[add]) begin
            pwr_next[COUNT_W*add+:COUNT_W] = {COUNT_W{1'b0}};
          end else if (pwr_sum[COUNT_W]) begin
            pwr_next[COUNT_W*add+:COUNT_W] = COUNT_MAX;
          end else begin
            pwr_next[COUNT_W*add+:COUNT_W] = pwr_sum[COUNT_W-1:0];
          end
        end
      end

      // one gate per counter
      for (cnt = 0; cnt < N_GCOUNT; cnt = cnt + 1) begin : g_counter
        reg [COUNT_W-1:0] pwr_count_q;

        assign pwr_counter_en[cnt] = pwr_change[cnt] | pwr_clear_q[cnt];

        kmap_icg u_icg (
            .clk        (clk),
            .icg_en     (pwr_counter_en[cnt]),
            .icg_test_en(pwr_test_en),
            .icg_gclk   (pwr_counter_gclk[cnt])
        );

        always @(posedge pwr_counter_gclk[cnt] or negedge rst_n) begin
          if (!rst_n) begin
            pwr_count_q <= {COUNT_W{1'b0}};
          end else begin
            pwr_count_q <= pwr_next[COUNT_W*cnt+:COUNT_W];
          end
        end

        assign pwr_counts[COUNT_W*cnt+:COUNT_W] = pwr_count_q;
      end

      // The open count of bank 7 leaves out its own gate, which would
      // otherwise reopen itself in every cycle after an open one.
      assign pwr_own_inc = pwr_open[BANK_OWN] | pwr_test_en;
      assign pwr_counter_en[CNT_OWN] = pwr_clear_q[CNT_OWN] |
          (pwr_own_inc_q & (pwr_own_q != COUNT_MAX));

      kmap_icg u_own_icg (
          .clk        (clk),
          .icg_en     (pwr_counter_en[CNT_OWN]),
          .icg_test_en(pwr_test_en),
          .icg_gclk   (pwr_counter_gclk[CNT_OWN])
      );

      // The load conditions repeat the gate enable, because the scan test
      // enable opens the gate in every cycle.
      always @(posedge pwr_counter_gclk[CNT_OWN] or negedge rst_n) begin
        if (!rst_n) begin
          pwr_own_q <= {COUNT_W{1'b0}};
        end else if (pwr_clear_q[CNT_OWN]) begin
          pwr_own_q <= {COUNT_W{1'b0}};
        end else if (pwr_own_inc_q && pwr_own_q != COUNT_MAX) begin
          pwr_own_q <= pwr_own_q + 1'b1;
        end
      end

      assign pwr_counts[COUNT_W*CNT_OWN+:COUNT_W] = pwr_own_q;
    end else begin : g_plain
      assign pwr_event_en     = 1'b0;
      assign pwr_event_gclk   = 1'b0;
      assign pwr_counter_en   = {N_COUNT{1'b0}};
      assign pwr_counter_gclk = {N_COUNT{1'b0}};
      assign pwr_clear        = {N_COUNT{1'b0}};
      assign pwr_counts       = {N_COUNT * COUNT_W{1'b0}};
      assign pwr_cfg_hit      = 1'b0;
      assign pwr_cfg_rdata    = 32'd0;
    end
  endgenerate

endmodule
