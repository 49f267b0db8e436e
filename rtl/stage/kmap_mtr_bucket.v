module kmap_mtr_bucket (
    bucket_level,
    bucket_first,
    bucket_second,
    bucket_third,
    bucket_burst,
    bucket_take,
    bucket_new,
    bucket_below,
    bucket_drop
);

  // shared constants, partly used
  // verilator lint_off UNUSEDPARAM
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer PROD_W = MTR_Q_W + MTRR_MANT_W;
  localparam integer FILL_W = PROD_W + 1;
  localparam integer CMP_W = FILL_W + 1;
  localparam integer CAP_W = MTR_BURST_W + MTR_FRAC_W;
  localparam integer TAKE_W = MD_FLEN_W + MTR_FRAC_W;

  input wire [MTR_LEVEL_W-1:0] bucket_level;
  input wire [PROD_W-1:0] bucket_first;
  input wire [PROD_W-1:0] bucket_second;
  input wire [PROD_W-1:0] bucket_third;
  input wire [MTR_BURST_W-1:0] bucket_burst;
  input wire [TAKE_W-1:0] bucket_take;
  output wire [MTR_LEVEL_W-1:0] bucket_new;
  output wire bucket_below;
  output wire [MTR_LEVEL_W-1:0] bucket_drop;

  wire [CMP_W-1:0] bucket_level_ext;
  wire [CMP_W-1:0] bucket_first_ext;
  wire [CMP_W-1:0] bucket_second_ext;
  wire [CMP_W-1:0] bucket_third_ext;
  wire [CMP_W-1:0] bucket_cap_ext;
  wire [CMP_W-1:0] bucket_take_ext;

  assign bucket_level_ext = {{(CMP_W - MTR_LEVEL_W) {1'b0}}, bucket_level};
  assign bucket_first_ext = {{(CMP_W - PROD_W) {1'b0}}, bucket_first};
  assign bucket_second_ext = {{(CMP_W - PROD_W) {1'b0}}, bucket_second};
  assign bucket_third_ext = {{(CMP_W - PROD_W) {1'b0}}, bucket_third};
  assign bucket_cap_ext = {{(CMP_W - CAP_W) {1'b0}}, bucket_burst, {MTR_FRAC_W{1'b0}}};
  assign bucket_take_ext = {{(CMP_W - TAKE_W) {1'b0}}, bucket_take};

  // level plus product
  wire [CMP_W-1:0] bucket_hs;
  wire [CMP_W-1:0] bucket_hc;
  wire [CMP_W-1:0] bucket_fs;
  wire [CMP_W-1:0] bucket_fc;

  assign bucket_hs = bucket_level_ext ^ bucket_first_ext ^ bucket_second_ext;
  assign bucket_hc = ((bucket_level_ext & bucket_first_ext) |
      (bucket_level_ext & bucket_second_ext) | (bucket_first_ext & bucket_second_ext)) << 1;
  assign bucket_fs = bucket_hs ^ bucket_hc ^ bucket_third_ext;
  assign bucket_fc = ((bucket_hs & bucket_hc) | (bucket_hs & bucket_third_ext) |
      (bucket_hc & bucket_third_ext)) << 1;

  // The filled level and its margins over the cap and over the take are
  // three parallel adders. Each margin adds the inverted operand in one more
  // 3:2 stage and takes the carry-in of the subtraction in bit 0 of its carry
  // word, which is always free.
  wire [CMP_W-1:0] bucket_os;
  wire [CMP_W-2:0] bucket_om;
  wire [CMP_W-1:0] bucket_oc;
  wire [CMP_W-1:0] bucket_ls;
  wire [CMP_W-2:0] bucket_lm;
  wire [CMP_W-1:0] bucket_lc;
  wire [MTR_LEVEL_W-1:0] bucket_fill;
  wire [CMP_W-1:0] bucket_left;
  wire [MTR_LEVEL_W-1:0] bucket_cap_left;
  wire bucket_cap_carry;
  // verilator lint_off UNUSEDSIGNAL
  // cap margin sign only
  wire [CMP_W-1:0] bucket_over;
  // verilator lint_on UNUSEDSIGNAL

  assign bucket_os = bucket_fs ^ bucket_fc ^ ~bucket_cap_ext;
  assign bucket_om = (bucket_fs[CMP_W-2:0] & bucket_fc[CMP_W-2:0]) |
      (~bucket_cap_ext[CMP_W-2:0] & (bucket_fs[CMP_W-2:0] | bucket_fc[CMP_W-2:0]));
  assign bucket_oc = {bucket_om, 1'b1};
  assign bucket_ls = bucket_fs ^ bucket_fc ^ ~bucket_take_ext;
  assign bucket_lm = (bucket_fs[CMP_W-2:0] & bucket_fc[CMP_W-2:0]) |
      (~bucket_take_ext[CMP_W-2:0] & (bucket_fs[CMP_W-2:0] | bucket_fc[CMP_W-2:0]));
  assign bucket_lc = {bucket_lm, 1'b1};

  // verilator lint_off PINCONNECTEMPTY
  kmap_mtr_add #(
      .WIDTH(MTR_LEVEL_W)
  ) u_fill (
      .add_a   (bucket_fs[MTR_LEVEL_W-1:0]),
      .add_b   (bucket_fc[MTR_LEVEL_W-1:0]),
      .add_cin (1'b0),
      .add_sum (bucket_fill),
      .add_cout()
  );

  kmap_mtr_add #(
      .WIDTH(CMP_W)
  ) u_over (
      .add_a   (bucket_os),
      .add_b   (bucket_oc),
      .add_cin (1'b0),
      .add_sum (bucket_over),
      .add_cout()
  );

  kmap_mtr_add #(
      .WIDTH(CMP_W)
  ) u_left (
      .add_a   (bucket_ls),
      .add_b   (bucket_lc),
      .add_cin (1'b0),
      .add_sum (bucket_left),
      .add_cout()
  );
  // verilator lint_on PINCONNECTEMPTY

  // take from a full bucket
  kmap_mtr_add #(
      .WIDTH(MTR_LEVEL_W)
  ) u_cap_left (
      .add_a   (bucket_cap_ext[MTR_LEVEL_W-1:0]),
      .add_b   (~bucket_take_ext[MTR_LEVEL_W-1:0]),
      .add_cin (1'b1),
      .add_sum (bucket_cap_left),
      .add_cout(bucket_cap_carry)
  );

  // cap, then the take
  wire bucket_sat;

  assign bucket_sat   = ~bucket_over[CMP_W-1];
  assign bucket_new   = bucket_sat ? bucket_cap_ext[MTR_LEVEL_W-1:0] : bucket_fill;
  assign bucket_below = bucket_sat ? ~bucket_cap_carry : bucket_left[CMP_W-1];
  assign bucket_drop  = bucket_sat ? bucket_cap_left : bucket_left[MTR_LEVEL_W-1:0];

endmodule
