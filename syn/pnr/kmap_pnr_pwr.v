module kmap_pnr_pwr #(
    parameter integer BANK_W = 32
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
    pwr_carriage_en,
    pwr_ev_slot,
    pwr_ev_xlook,
    pwr_ev_tlook,
    pwr_ev_rmw,
    pwr_ev_memen,
    bank_d,
    bank_q,
    carriage_q
);

  // verilator lint_off UNUSEDPARAM
  `include "kmap_defs.vh"
  `include "kmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  // bank 0 is split into the carriage gates, the last bank holds the counters
  localparam integer N_GATED = N_PWR_BANK - 2;

  input wire clk;
  input wire rst_n;
  input wire csr_cfg_sel;
  input wire csr_cfg_wr;
  input wire csr_cfg_rd;
  input wire [13:0] csr_cfg_addr;
  input wire [31:0] csr_cfg_wdata;
  output wire [31:0] pwr_cfg_rdata;
  output wire pwr_cfg_hit;
  input wire [N_PWR_BANK-1:0] pwr_bank_en;
  input wire pwr_test_en;
  input wire [N_CARRIAGE-1:0] pwr_carriage_en;
  input wire pwr_ev_slot;
  input wire pwr_ev_xlook;
  input wire pwr_ev_tlook;
  input wire [PWR_RMW_W-1:0] pwr_ev_rmw;
  input wire [PWR_MEMEN_W-1:0] pwr_ev_memen;
  input wire [BANK_W-1:0] bank_d;
  output wire [N_GATED*BANK_W-1:0] bank_q;
  output wire [N_CARRIAGE*BANK_W-1:0] carriage_q;

  // verilator lint_off UNUSEDSIGNAL
  wire [N_PWR_BANK-1:0] pwr_gclk;
  // verilator lint_on UNUSEDSIGNAL
  wire [N_CARRIAGE-1:0] pwr_carriage_gclk;

  kmap_pwr #(
      .CARRIAGE(N_CARRIAGE)
  ) u_pwr (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_cfg_sel      (csr_cfg_sel),
      .csr_cfg_wr       (csr_cfg_wr),
      .csr_cfg_rd       (csr_cfg_rd),
      .csr_cfg_addr     (csr_cfg_addr),
      .csr_cfg_wdata    (csr_cfg_wdata),
      .pwr_cfg_rdata    (pwr_cfg_rdata),
      .pwr_cfg_hit      (pwr_cfg_hit),
      .pwr_bank_en      (pwr_bank_en),
      .pwr_test_en      (pwr_test_en),
      .pwr_gclk         (pwr_gclk),
      .pwr_carriage_en  (pwr_carriage_en),
      .pwr_carriage_gclk(pwr_carriage_gclk),
      .pwr_ev_slot      (pwr_ev_slot),
      .pwr_ev_xlook     (pwr_ev_xlook),
      .pwr_ev_tlook     (pwr_ev_tlook),
      .pwr_ev_rmw       (pwr_ev_rmw),
      .pwr_ev_memen     (pwr_ev_memen)
  );

  // Each gated clock drives a register of BANK_W flops in place of the stage
  // bank it serves, so the clock tree is built and timed behind every gate.
  genvar bank;
  generate
    for (bank = 0; bank < N_GATED; bank = bank + 1) begin : g_bank
      reg [BANK_W-1:0] q;

      always @(posedge pwr_gclk[bank+1] or negedge rst_n) begin
        if (!rst_n) begin
          q <= {BANK_W{1'b0}};
        end else begin
          q <= bank_d;
        end
      end

      assign bank_q[BANK_W*bank+:BANK_W] = q;
    end
  endgenerate

  genvar carry;
  generate
    for (carry = 0; carry < N_CARRIAGE; carry = carry + 1) begin : g_carry
      reg [BANK_W-1:0] q;

      always @(posedge pwr_carriage_gclk[carry] or negedge rst_n) begin
        if (!rst_n) begin
          q <= {BANK_W{1'b0}};
        end else begin
          q <= bank_d;
        end
      end

      assign carriage_q[BANK_W*carry+:BANK_W] = q;
    end
  endgenerate

endmodule
