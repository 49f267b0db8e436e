module kmap_act_opsel #(
    parameter integer WIDTH = 8
) (
    opsel_cont,
    opsel_ad,
    opsel_const0,
    opsel_const1,
    opsel_hash_op,
    opsel_hash0,
    opsel_hash1,
    opsel_a,
    opsel_kind,
    opsel_b,
    opsel_opa,
    opsel_opb
);

  // shared constants, partly used
  // verilator lint_off UNUSEDPARAM
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer AD_W = MU_PAY_W;
  localparam integer AD_PAD_W = 8 * (N_CONT_CLASS - 1) + WIDTH;

  input wire [N_CONT_CLASS*WIDTH-1:0] opsel_cont;
  input wire [AD_W-1:0] opsel_ad;
  input wire [WIDTH-1:0] opsel_const0;
  input wire [WIDTH-1:0] opsel_const1;
  input wire opsel_hash_op;
  input wire [WIDTH-1:0] opsel_hash0;
  input wire [WIDTH-1:0] opsel_hash1;
  input wire [OPF_SRCA_W-1:0] opsel_a;
  input wire [OPF_KIND_W-1:0] opsel_kind;
  input wire [OPF_SRCB_W-1:0] opsel_b;
  output wire [WIDTH-1:0] opsel_opa;
  output reg [WIDTH-1:0] opsel_opb;

  // action data past bit 127 reads as zero
  wire [AD_PAD_W-1:0] opsel_ad_pad;

  assign opsel_ad_pad = {{(AD_PAD_W - AD_W) {1'b0}}, opsel_ad};
  assign opsel_opa = opsel_cont[WIDTH*opsel_a+:WIDTH];

  always @* begin
    case (opsel_kind)
      KIND_CONT: opsel_opb = opsel_cont[WIDTH*opsel_b+:WIDTH];
      KIND_AD:   opsel_opb = opsel_ad_pad[8*opsel_b+:WIDTH];
      KIND_CONST:
      if (opsel_hash_op && opsel_b[OPB_HASH_SEL]) begin
        opsel_opb = opsel_b[OPB_HASH_NUM] ? opsel_hash1 : opsel_hash0;
      end else begin
        opsel_opb = opsel_b[0] ? opsel_const1 : opsel_const0;
      end
      default:   opsel_opb = {{(WIDTH - OPF_SRCB_W) {1'b0}}, opsel_b};
    endcase
  end

endmodule
