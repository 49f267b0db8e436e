module kmap_act_vliw_cov (
    input logic         clk,
    input logic         rst_n,
    input logic         slot_hold,
    input logic         seq_vld_c8,
    input logic         seq_run_c8,
    input logic         seq_hit_c8,
    input logic [511:0] seq_def_instr_c8
);

  `include "kmap_isa.vh"

  logic                shadowed;
  logic [N_OPSLOT-1:0] first;

  // a conditional operation is the lowest of two enabled slots that name one container
  always_comb begin
    shadowed = 1'b0;
    for (int k = 0; k < N_OPSLOT; k++) begin
      first[k] = seq_def_instr_c8[OP_W*k+OPF_EN];
      for (int j = 0; j < k; j++) begin
        if (seq_def_instr_c8[OP_W*j+OPF_EN] &&
            seq_def_instr_c8[OP_W*j+OPF_DST_LO+:OPF_DST_W] == seq_def_instr_c8[OP_W*k+OPF_DST_LO+:OPF_DST_W]) begin
          first[k] = 1'b0;
        end
      end
    end
    for (int k = 0; k < N_OPSLOT; k++) begin
      for (int j = k + 1; j < N_OPSLOT; j++) begin
        if (first[k] && seq_def_instr_c8[OP_W*k+OPF_OPC_LO+:OPF_OPC_W] >= OPC_CSET &&
            seq_def_instr_c8[OP_W*j+OPF_EN] &&
            seq_def_instr_c8[OP_W*j+OPF_DST_LO+:OPF_DST_W] == seq_def_instr_c8[OP_W*k+OPF_DST_LO+:OPF_DST_W]) begin
          shadowed = 1'b1;
        end
      end
    end
  end

  // the default action runs such an instruction
  c_lowest_conditional :
  cover property (@(posedge clk) disable iff (!rst_n) !slot_hold && seq_vld_c8 && seq_run_c8 && !seq_hit_c8 &&
                  shadowed);

endmodule
