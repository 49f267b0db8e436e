module kmap_act_alu #(
    parameter integer WIDTH = 8
) (
    clk,
    gclk_operand,
    gclk_result,
    rst_n,
    slot_phase,
    slot_hold,
    alu_sel_c9,
    alu_opc_c9,
    alu_opa_c9,
    alu_opb_c9,
    alu_res_c11,
    alu_wr_c11
);

  // shared constants, partly used
  // verilator lint_off UNUSEDPARAM
  `include "kmap_isa.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SHIFT_W = $clog2(WIDTH);

  input wire clk;
  input wire gclk_operand;
  input wire gclk_result;
  input wire rst_n;
  input wire slot_phase;
  input wire slot_hold;
  input wire [N_OPSLOT-1:0] alu_sel_c9;
  input wire [N_OPSLOT*OPF_OPC_W-1:0] alu_opc_c9;
  input wire [N_OPSLOT*WIDTH-1:0] alu_opa_c9;
  input wire [N_OPSLOT*WIDTH-1:0] alu_opb_c9;
  output reg [WIDTH-1:0] alu_res_c11;
  output reg alu_wr_c11;

  // cycle 9 winning slot
  reg [OPF_OPC_W-1:0] alu_opc_pick;
  reg [WIDTH-1:0] alu_opa_pick;
  reg [WIDTH-1:0] alu_opb_pick;
  integer slot;

  always @* begin
    alu_opc_pick = {OPF_OPC_W{1'b0}};
    alu_opa_pick = {WIDTH{1'b0}};
    alu_opb_pick = {WIDTH{1'b0}};
    for (slot = 0; slot < N_OPSLOT; slot = slot + 1) begin
      alu_opc_pick = alu_opc_pick |
          ({OPF_OPC_W{alu_sel_c9[slot]}} & alu_opc_c9[OPF_OPC_W*slot+:OPF_OPC_W]);
      alu_opa_pick = alu_opa_pick | ({WIDTH{alu_sel_c9[slot]}} & alu_opa_c9[WIDTH*slot+:WIDTH]);
      alu_opb_pick = alu_opb_pick | ({WIDTH{alu_sel_c9[slot]}} & alu_opb_c9[WIDTH*slot+:WIDTH]);
    end
  end

  reg alu_act_c10;
  reg [OPF_OPC_W-1:0] alu_opc_c10;
  reg [WIDTH-1:0] alu_opa_c10;
  reg [WIDTH-1:0] alu_opb_c10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_act_c10 <= 1'b0;
    end else if (slot_phase && !slot_hold) begin
      alu_act_c10 <= |alu_sel_c9;
    end
  end

  always @(posedge gclk_operand) begin
    if (slot_phase && !slot_hold && |alu_sel_c9) begin
      alu_opc_c10 <= alu_opc_pick;
      alu_opa_c10 <= alu_opa_pick;
      alu_opb_c10 <= alu_opb_pick;
    end
  end

  // cycle 10 operation
  reg [WIDTH-1:0] alu_res_c10;
  reg alu_wr_c10;
  wire alu_far_c10;

  assign alu_far_c10 = |alu_opb_c10[WIDTH-1:SHIFT_W];

  always @* begin
    alu_wr_c10  = 1'b1;
    alu_res_c10 = alu_opb_c10;
    case (alu_opc_c10)
      OPC_SET: alu_res_c10 = alu_opb_c10;
      OPC_COPY: alu_res_c10 = alu_opa_c10;
      OPC_ADD: alu_res_c10 = alu_opa_c10 + alu_opb_c10;
      OPC_SUB: alu_res_c10 = alu_opa_c10 - alu_opb_c10;
      OPC_AND: alu_res_c10 = alu_opa_c10 & alu_opb_c10;
      OPC_OR: alu_res_c10 = alu_opa_c10 | alu_opb_c10;
      OPC_XOR: alu_res_c10 = alu_opa_c10 ^ alu_opb_c10;
      OPC_SHL: alu_res_c10 = alu_far_c10 ? {WIDTH{1'b0}} : alu_opa_c10 << alu_opb_c10[SHIFT_W-1:0];
      OPC_SHR: alu_res_c10 = alu_far_c10 ? {WIDTH{1'b0}} : alu_opa_c10 >> alu_opb_c10[SHIFT_W-1:0];
      OPC_MIN: alu_res_c10 = (alu_opa_c10 < alu_opb_c10) ? alu_opa_c10 : alu_opb_c10;
      OPC_MAX: alu_res_c10 = (alu_opa_c10 < alu_opb_c10) ? alu_opb_c10 : alu_opa_c10;
      OPC_CSET: alu_wr_c10 = |alu_opa_c10;
      OPC_CSETZ: alu_wr_c10 = ~|alu_opa_c10;
      OPC_CCOPY: begin
        alu_res_c10 = alu_opa_c10;
        alu_wr_c10  = |alu_opb_c10;
      end
      OPC_CCOPYZ: begin
        alu_res_c10 = alu_opa_c10;
        alu_wr_c10  = ~|alu_opb_c10;
      end
      default: alu_wr_c10 = 1'b0;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_wr_c11 <= 1'b0;
    end else if (!slot_phase && !slot_hold) begin
      alu_wr_c11 <= alu_act_c10 & alu_wr_c10;
    end
  end

  always @(posedge gclk_result) begin
    if (!slot_phase && !slot_hold && alu_act_c10) begin
      alu_res_c11 <= alu_res_c10;
    end
  end

endmodule
