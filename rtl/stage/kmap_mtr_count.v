module kmap_mtr_count (
    clk,
    slot_phase,
    slot_hold,
    rmw_op_c9,
    rmw_cell_c9,
    seq_md_c8,
    count_cell_c10
);

  // shared constants, partly used
  // verilator lint_off UNUSEDPARAM
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire slot_phase;
  input wire slot_hold;
  input wire rmw_op_c9;
  input wire [MU_PAY_W-1:0] rmw_cell_c9;
  // verilator lint_off UNUSEDSIGNAL
  // frame length only
  input wire [MD_W-1:0] seq_md_c8;
  // verilator lint_on UNUSEDSIGNAL
  output wire [MU_PAY_W-1:0] count_cell_c10;

  localparam integer HALF_W = CNT_W / 2;

  // The low halves are added in cycle 9 and the high halves with their
  // carries in cycle 10, to keep one 32-bit carry chain in each cycle.
  wire [  HALF_W:0] count_pkts_lo_c9;
  wire [  HALF_W:0] count_bytes_lo_c9;
  reg  [  HALF_W:0] count_pkts_lo_c10;
  reg  [  HALF_W:0] count_bytes_lo_c10;
  reg  [HALF_W-1:0] count_pkts_hi_c10;
  reg  [HALF_W-1:0] count_bytes_hi_c10;

  assign count_pkts_lo_c9 = {1'b0, rmw_cell_c9[CNTW_PKTS_LO+:HALF_W]} + 1'b1;
  assign count_bytes_lo_c9 = {1'b0, rmw_cell_c9[CNTW_BYTES_LO+:HALF_W]} +
      {{(HALF_W + 1 - MD_FLEN_W) {1'b0}}, seq_md_c8[MD_FLEN_LO+:MD_FLEN_W]};

  always @(posedge clk) begin
    if (rmw_op_c9 && slot_phase && !slot_hold) begin
      count_pkts_lo_c10  <= count_pkts_lo_c9;
      count_bytes_lo_c10 <= count_bytes_lo_c9;
      count_pkts_hi_c10  <= rmw_cell_c9[CNTW_PKTS_LO+HALF_W+:HALF_W];
      count_bytes_hi_c10 <= rmw_cell_c9[CNTW_BYTES_LO+HALF_W+:HALF_W];
    end
  end

  // both counts wrap
  assign count_cell_c10[CNTW_PKTS_LO+:CNT_W] = {
    count_pkts_hi_c10 + {{(HALF_W - 1) {1'b0}}, count_pkts_lo_c10[HALF_W]},
    count_pkts_lo_c10[HALF_W-1:0]
  };
  assign count_cell_c10[CNTW_BYTES_LO+:CNT_W] = {
    count_bytes_hi_c10 + {{(HALF_W - 1) {1'b0}}, count_bytes_lo_c10[HALF_W]},
    count_bytes_lo_c10[HALF_W-1:0]
  };

endmodule
