module kmap_mtr_count (
    clk,
    slot_phase,
    slot_hold,
    rmw_op_c9,
    rmw_cell_c9,
    seq_md_c8,
    count_cell_c10
);

  // the shared figures are included whole, each module uses a few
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
  // only the frame length is counted
  input wire [MD_W-1:0] seq_md_c8;
  // verilator lint_on UNUSEDSIGNAL
  output wire [MU_PAY_W-1:0] count_cell_c10;

  reg [CNT_W-1:0] count_pkts_c10;
  reg [CNT_W-1:0] count_bytes_c10;
  reg [MD_FLEN_W-1:0] count_flen_c10;

  always @(posedge clk) begin
    if (rmw_op_c9 && slot_phase && !slot_hold) begin
      count_pkts_c10  <= rmw_cell_c9[CNTW_PKTS_LO+:CNT_W];
      count_bytes_c10 <= rmw_cell_c9[CNTW_BYTES_LO+:CNT_W];
      count_flen_c10  <= seq_md_c8[MD_FLEN_LO+:MD_FLEN_W];
    end
  end

  // both counts wrap
  assign count_cell_c10[CNTW_PKTS_LO+:CNT_W] = count_pkts_c10 + 1'b1;
  assign count_cell_c10[CNTW_BYTES_LO+:CNT_W] = count_bytes_c10 +
      {{(CNT_W - MD_FLEN_W) {1'b0}}, count_flen_c10};

endmodule
