module kmap_act_alu_cov #(
    parameter integer WIDTH = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  slot_hold,
    input logic [          15:0] alu_sel_c9,
    input logic [          63:0] alu_opc_c9,
    input logic [16*WIDTH-1 : 0] alu_opa_c9,
    input logic [16*WIDTH-1 : 0] alu_opb_c9
);

  `include "kmap_isa.vh"

  logic             found;
  logic [      3:0] opc;
  logic [WIDTH-1:0] opa;
  logic [WIDTH-1:0] opb;
  logic             writes;

  // the slot that wins this container
  always_comb begin
    found = 1'b0;
    opc   = '0;
    opa   = '0;
    opb   = '0;
    for (int k = 0; k < N_OPSLOT; k++) begin
      if (alu_sel_c9[k] && !found) begin
        found = 1'b1;
        opc   = alu_opc_c9[4*k+:4];
        opa   = alu_opa_c9[WIDTH*k+:WIDTH];
        opb   = alu_opb_c9[WIDTH*k+:WIDTH];
      end
    end
  end

  assign writes = opc == OPC_CSET && opa != '0 || opc == OPC_CSETZ && opa == '0 || opc == OPC_CCOPY && opb != '0 ||
      opc == OPC_CCOPYZ && opb == '0;

  // both outcomes of each conditional operation
  c_cset_write :
  cover property (@(posedge clk) disable iff (!rst_n) !slot_hold && found && opc == OPC_CSET && writes);
  c_cset_keep :
  cover property (@(posedge clk) disable iff (!rst_n) !slot_hold && found && opc == OPC_CSET && !writes);
  c_csetz_write :
  cover property (@(posedge clk) disable iff (!rst_n) !slot_hold && found && opc == OPC_CSETZ && writes);
  c_csetz_keep :
  cover property (@(posedge clk) disable iff (!rst_n) !slot_hold && found && opc == OPC_CSETZ && !writes);
  c_ccopy_write :
  cover property (@(posedge clk) disable iff (!rst_n) !slot_hold && found && opc == OPC_CCOPY && writes);
  c_ccopy_keep :
  cover property (@(posedge clk) disable iff (!rst_n) !slot_hold && found && opc == OPC_CCOPY && !writes);
  c_ccopyz_write :
  cover property (@(posedge clk) disable iff (!rst_n) !slot_hold && found && opc == OPC_CCOPYZ && writes);
  c_ccopyz_keep :
  cover property (@(posedge clk) disable iff (!rst_n) !slot_hold && found && opc == OPC_CCOPYZ && !writes);
  c_opc15 :
  cover property (@(posedge clk) disable iff (!rst_n) !slot_hold && found && opc == 4'd15);

endmodule
