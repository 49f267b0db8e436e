module kmap_mtr_mul (
    mul_q,
    mul_m,
    mul_first,
    mul_second,
    mul_third
);

  // shared constants, partly used
  // verilator lint_off UNUSEDPARAM
  `include "kmap_isa.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer N_ROW = MTRR_MANT_W;
  localparam integer PROD_W = MTR_Q_W + MTRR_MANT_W;
  localparam integer TREE_ROWS = 12;

  input wire [MTR_Q_W-1:0] mul_q;
  input wire [MTRR_MANT_W-1:0] mul_m;
  output wire [PROD_W-1:0] mul_first;
  output wire [PROD_W-1:0] mul_second;
  output wire [PROD_W-1:0] mul_third;

  // Every row and every partial sum is at most the product, which fits
  // PROD_W bits, so the carries dropped at the top of each 3:2 stage are zero.
  function [PROD_W-1:0] csa_sum;
    input [PROD_W-1:0] a;
    input [PROD_W-1:0] b;
    input [PROD_W-1:0] c;
    begin
      csa_sum = a ^ b ^ c;
    end
  endfunction

  function [PROD_W-1:0] csa_carry;
    input [PROD_W-1:0] a;
    input [PROD_W-1:0] b;
    input [PROD_W-1:0] c;
    begin
      csa_carry = ((a & b) | (a & c) | (b & c)) << 1;
    end
  endfunction

  // The 3:2 tree below is wired by hand for twelve rows. Any other mantissa
  // width instances a module that does not exist, so elaboration stops.
  generate
    if (N_ROW != TREE_ROWS) begin : g_rows_mismatch
      kmap_mtr_mul_rows_mismatch u_stop ();
    end
  endgenerate

  // one row per mantissa bit
  wire [PROD_W-1:0] mul_row[0:N_ROW-1];

  genvar row;
  generate
    for (row = 0; row < N_ROW; row = row + 1) begin : g_row
      assign mul_row[row] = {{MTRR_MANT_W{1'b0}}, mul_q & {MTR_Q_W{mul_m[row]}}} << row;
    end
  endgenerate

  // twelve rows to eight
  wire [PROD_W-1:0] mul_a0s;
  wire [PROD_W-1:0] mul_a0c;
  wire [PROD_W-1:0] mul_a1s;
  wire [PROD_W-1:0] mul_a1c;
  wire [PROD_W-1:0] mul_a2s;
  wire [PROD_W-1:0] mul_a2c;
  wire [PROD_W-1:0] mul_a3s;
  wire [PROD_W-1:0] mul_a3c;

  assign mul_a0s = csa_sum(mul_row[0], mul_row[1], mul_row[2]);
  assign mul_a0c = csa_carry(mul_row[0], mul_row[1], mul_row[2]);
  assign mul_a1s = csa_sum(mul_row[3], mul_row[4], mul_row[5]);
  assign mul_a1c = csa_carry(mul_row[3], mul_row[4], mul_row[5]);
  assign mul_a2s = csa_sum(mul_row[6], mul_row[7], mul_row[8]);
  assign mul_a2c = csa_carry(mul_row[6], mul_row[7], mul_row[8]);
  assign mul_a3s = csa_sum(mul_row[9], mul_row[10], mul_row[11]);
  assign mul_a3c = csa_carry(mul_row[9], mul_row[10], mul_row[11]);

  // eight to six
  wire [PROD_W-1:0] mul_b0s;
  wire [PROD_W-1:0] mul_b0c;
  wire [PROD_W-1:0] mul_b1s;
  wire [PROD_W-1:0] mul_b1c;

  assign mul_b0s = csa_sum(mul_a0s, mul_a0c, mul_a1s);
  assign mul_b0c = csa_carry(mul_a0s, mul_a0c, mul_a1s);
  assign mul_b1s = csa_sum(mul_a1c, mul_a2s, mul_a2c);
  assign mul_b1c = csa_carry(mul_a1c, mul_a2s, mul_a2c);

  // six to four
  wire [PROD_W-1:0] mul_c0s;
  wire [PROD_W-1:0] mul_c0c;
  wire [PROD_W-1:0] mul_c1s;
  wire [PROD_W-1:0] mul_c1c;

  assign mul_c0s = csa_sum(mul_b0s, mul_b0c, mul_b1s);
  assign mul_c0c = csa_carry(mul_b0s, mul_b0c, mul_b1s);
  assign mul_c1s = csa_sum(mul_b1c, mul_a3s, mul_a3c);
  assign mul_c1c = csa_carry(mul_b1c, mul_a3s, mul_a3c);

  // four to three
  // The last 3:2 stage is left to the next cycle.
  assign mul_first = csa_sum(mul_c0s, mul_c0c, mul_c1s);
  assign mul_second = csa_carry(mul_c0s, mul_c0c, mul_c1s);
  assign mul_third = mul_c1c;

endmodule
