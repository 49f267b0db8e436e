module kmap_act_vliw (
    clk,
    gclk_act,
    gclk_slot10,
    gclk_out,
    rst_n,
    stg_id,
    slot_phase,
    slot_hold,
    seq_vld_c8,
    seq_phv_c8,
    seq_hv_c8,
    seq_md_c8,
    seq_run_c8,
    seq_used_c8,
    seq_hit_c8,
    seq_ntbl_c8,
    seq_def_instr_c8,
    seq_def_ad_c8,
    seq_def_ntbl_c8,
    seq_hop_c8,
    seq_hash0_c8,
    seq_hash1_c8,
    em_ad_c9,
    em_ad_dbe_c9,
    imem_word_c9,
    imem_dbe_c9,
    act_cancel_c9,
    sfu_res_vld_c11,
    sfu_res_cont_c11,
    sfu_res_val_c11,
    mtr_col_vld_c11,
    mtr_col_cont_c11,
    mtr_col_c11,
    sfu_pkt_dbe_c11,
    mtr_pkt_dbe_c11,
    act_vld_o,
    act_phv_o,
    act_hv_o,
    act_md_o,
    act_epochs_o,
    act_passes_o,
    act_reaches_o,
    act_vliw_en,
    vliw_slot_en
);

  // shared constants, partly used
  // verilator lint_off UNUSEDPARAM
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer AD_W = MU_PAY_W;
  localparam integer CONT_NUM_W = 7;
  localparam integer COLOR_W = 2;
  localparam integer CRC_W = 32;

  input wire clk;
  input wire gclk_act;
  input wire gclk_slot10;
  input wire gclk_out;
  input wire rst_n;
  input wire [2:0] stg_id;
  input wire slot_phase;
  input wire slot_hold;
  input wire seq_vld_c8;
  input wire [PHV_W-1:0] seq_phv_c8;
  input wire [N_HDR-1:0] seq_hv_c8;
  input wire [MD_W-1:0] seq_md_c8;
  input wire seq_run_c8;
  input wire [N_ISO_GROUP-1:0] seq_used_c8;
  input wire seq_hit_c8;
  input wire [CTL_NTBL_W-1:0] seq_ntbl_c8;
  input wire [INS_W-1:0] seq_def_instr_c8;
  input wire [AD_W-1:0] seq_def_ad_c8;
  input wire [CTL_NTBL_W-1:0] seq_def_ntbl_c8;
  input wire [1:0] seq_hop_c8;
  input wire [CRC_W-1:0] seq_hash0_c8;
  input wire [CRC_W-1:0] seq_hash1_c8;
  input wire [AD_W-1:0] em_ad_c9;
  input wire em_ad_dbe_c9;
  input wire [INS_W-1:0] imem_word_c9;
  input wire imem_dbe_c9;
  output wire act_cancel_c9;
  input wire [N_SFU-1:0] sfu_res_vld_c11;
  input wire [N_SFU*CONT_NUM_W-1:0] sfu_res_cont_c11;
  input wire [N_SFU*SFU_CELL_W-1:0] sfu_res_val_c11;
  input wire mtr_col_vld_c11;
  input wire [CONT_NUM_W-1:0] mtr_col_cont_c11;
  input wire [COLOR_W-1:0] mtr_col_c11;
  input wire sfu_pkt_dbe_c11;
  input wire mtr_pkt_dbe_c11;
  output reg act_vld_o;
  output reg [PHV_W-1:0] act_phv_o;
  output reg [N_HDR-1:0] act_hv_o;
  output reg [MD_W-1:0] act_md_o;
  output reg [N_ISO_GROUP-1:0] act_epochs_o;
  output reg [N_ISO_GROUP-1:0] act_passes_o;
  output reg [N_ISO_GROUP-1:0] act_reaches_o;
  output wire act_vliw_en;
  output wire [1:0] vliw_slot_en;

  // cycle 9 action select
  wire vliw_run_c9;
  wire vliw_subst_c9;
  wire vliw_use_hit_c9;
  wire [INS_W-1:0] vliw_ins_c9;
  wire [AD_W-1:0] vliw_ad_c9;
  wire [CTL_NTBL_W-1:0] vliw_ntbl_c9;
  wire vliw_hash_op_c9;

  assign vliw_run_c9 = seq_vld_c8 & seq_run_c8;
  assign vliw_subst_c9 = seq_hit_c8 & (imem_dbe_c9 | em_ad_dbe_c9);
  assign vliw_use_hit_c9 = seq_hit_c8 & ~imem_dbe_c9 & ~em_ad_dbe_c9;
  assign vliw_ins_c9 = vliw_use_hit_c9 ? imem_word_c9 : seq_def_instr_c8;
  assign vliw_ad_c9 = vliw_use_hit_c9 ? em_ad_c9 : seq_def_ad_c8;
  assign vliw_ntbl_c9 = vliw_use_hit_c9 ? seq_ntbl_c8 : seq_def_ntbl_c8;
  assign vliw_hash_op_c9 = vliw_use_hit_c9 ? seq_hop_c8[0] : seq_hop_c8[1];

  // the stateful, meter and counter operations of a replaced hit write their words back unchanged
  assign act_cancel_c9 = vliw_run_c9 & vliw_subst_c9;

  // header valid bits and metadata
  reg [N_HDR-1:0] vliw_hv_c9;
  reg [ MD_W-1:0] vliw_md_c9;

  always @* begin
    vliw_hv_c9 = seq_hv_c8;
    vliw_md_c9 = seq_md_c8;
    if (vliw_run_c9) begin
      vliw_hv_c9 = (seq_hv_c8 & ~vliw_ins_c9[INS_HVCLR_LO+:N_HDR]) |
          vliw_ins_c9[INS_HVSET_LO+:N_HDR];
      vliw_md_c9[MD_NTBL_LO+:MD_NTBL_W] = vliw_ntbl_c9;
      vliw_md_c9[MD_ERR] = seq_md_c8[MD_ERR] | vliw_subst_c9;
    end
  end

  // operation slots: a slot wins its destination unless a lower slot names it
  wire [N_OPSLOT-1:0] vliw_en_c9;
  wire [N_OPSLOT*OPF_DST_W-1:0] vliw_dst_c9;
  wire [N_OPSLOT*OPF_OPC_W-1:0] vliw_opc_c9;
  wire [N_OPSLOT-1:0] vliw_win_c9;
  wire [N_OPSLOT*N_CONT-1:0] vliw_hot_c9;
  wire [N_OPSLOT*8-1:0] vliw_opa8_c9;
  wire [N_OPSLOT*8-1:0] vliw_opb8_c9;
  wire [N_OPSLOT*16-1:0] vliw_opa16_c9;
  wire [N_OPSLOT*16-1:0] vliw_opb16_c9;
  wire [N_OPSLOT*32-1:0] vliw_opa32_c9;
  wire [N_OPSLOT*32-1:0] vliw_opb32_c9;
  wire [31:0] vliw_const0_c9;
  wire [31:0] vliw_const1_c9;
  wire [PHV_W-1:0] vliw_cont_c9;

  assign vliw_const0_c9 = vliw_ins_c9[INS_CONST0_LO+:32];
  assign vliw_const1_c9 = vliw_ins_c9[INS_CONST1_LO+:32];

  genvar slot;
  genvar cont;
  genvar group;

  // Operand isolation: the operand selects see zeros unless the vector of
  // cycle 8 runs an action here. The flag changes only with a new header.
  generate
    for (group = 0; group < N_ISO_GROUP; group = group + 1) begin : g_iso
      assign vliw_cont_c9[ISO_GROUP_W*group+:ISO_GROUP_W] =
          seq_phv_c8[ISO_GROUP_W*group+:ISO_GROUP_W] & {ISO_GROUP_W{seq_used_c8[group]}};
    end
  endgenerate

  generate
    for (slot = 0; slot < N_OPSLOT; slot = slot + 1) begin : g_slot
      wire [OP_W-1:0] op;
      reg shadowed;
      integer lower;

      assign op = vliw_ins_c9[OP_W*slot+:OP_W];
      assign vliw_en_c9[slot] = op[OPF_EN];
      assign vliw_dst_c9[OPF_DST_W*slot+:OPF_DST_W] = op[OPF_DST_LO+:OPF_DST_W];
      assign vliw_opc_c9[OPF_OPC_W*slot+:OPF_OPC_W] = op[OPF_OPC_LO+:OPF_OPC_W];

      always @* begin
        shadowed = 1'b0;
        for (lower = 0; lower < slot; lower = lower + 1) begin
          shadowed = shadowed | (vliw_en_c9[lower] &
              (vliw_dst_c9[OPF_DST_W*lower+:OPF_DST_W] == op[OPF_DST_LO+:OPF_DST_W]));
        end
      end

      assign vliw_win_c9[slot] = vliw_run_c9 & op[OPF_EN] & ~shadowed;

      // destination decode
      for (cont = 0; cont < N_CONT; cont = cont + 1) begin : g_hot
        assign vliw_hot_c9[N_CONT*slot+cont] = op[OPF_DST_LO+:OPF_DST_W] == cont;
      end

      kmap_act_opsel #(
          .WIDTH(8)
      ) u_op8 (
          .opsel_cont   (vliw_cont_c9[PHV_B_LO+:N_CONT_CLASS*8]),
          .opsel_ad     (vliw_ad_c9),
          .opsel_const0 (vliw_const0_c9[7:0]),
          .opsel_const1 (vliw_const1_c9[7:0]),
          .opsel_hash_op(vliw_hash_op_c9),
          .opsel_hash0  (seq_hash0_c8[7:0]),
          .opsel_hash1  (seq_hash1_c8[7:0]),
          .opsel_a      (op[OPF_SRCA_LO+:OPF_SRCA_W]),
          .opsel_kind   (op[OPF_KIND_LO+:OPF_KIND_W]),
          .opsel_b      (op[OPF_SRCB_LO+:OPF_SRCB_W]),
          .opsel_opa    (vliw_opa8_c9[8*slot+:8]),
          .opsel_opb    (vliw_opb8_c9[8*slot+:8])
      );

      kmap_act_opsel #(
          .WIDTH(16)
      ) u_op16 (
          .opsel_cont   (vliw_cont_c9[PHV_H_LO+:N_CONT_CLASS*16]),
          .opsel_ad     (vliw_ad_c9),
          .opsel_const0 (vliw_const0_c9[15:0]),
          .opsel_const1 (vliw_const1_c9[15:0]),
          .opsel_hash_op(vliw_hash_op_c9),
          .opsel_hash0  (seq_hash0_c8[15:0]),
          .opsel_hash1  (seq_hash1_c8[15:0]),
          .opsel_a      (op[OPF_SRCA_LO+:OPF_SRCA_W]),
          .opsel_kind   (op[OPF_KIND_LO+:OPF_KIND_W]),
          .opsel_b      (op[OPF_SRCB_LO+:OPF_SRCB_W]),
          .opsel_opa    (vliw_opa16_c9[16*slot+:16]),
          .opsel_opb    (vliw_opb16_c9[16*slot+:16])
      );

      kmap_act_opsel #(
          .WIDTH(32)
      ) u_op32 (
          .opsel_cont   (vliw_cont_c9[PHV_W_LO+:N_CONT_CLASS*32]),
          .opsel_ad     (vliw_ad_c9),
          .opsel_const0 (vliw_const0_c9),
          .opsel_const1 (vliw_const1_c9),
          .opsel_hash_op(vliw_hash_op_c9),
          .opsel_hash0  (seq_hash0_c8),
          .opsel_hash1  (seq_hash1_c8),
          .opsel_a      (op[OPF_SRCA_LO+:OPF_SRCA_W]),
          .opsel_kind   (op[OPF_KIND_LO+:OPF_KIND_W]),
          .opsel_b      (op[OPF_SRCB_LO+:OPF_SRCB_W]),
          .opsel_opa    (vliw_opa32_c9[32*slot+:32]),
          .opsel_opb    (vliw_opb32_c9[32*slot+:32])
      );
    end
  endgenerate

  // engine bank enable
  reg vliw_run_c10;
  reg vliw_run_c11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vliw_run_c10 <= 1'b0;
      vliw_run_c11 <= 1'b0;
    end else if (!slot_hold) begin
      if (slot_phase) begin
        vliw_run_c10 <= vliw_run_c9;
      end else begin
        vliw_run_c11 <= vliw_run_c10;
      end
    end
  end

  assign act_vliw_en = ~slot_hold &
      (slot_phase ? vliw_run_c9 | vliw_run_c10 : vliw_run_c10 | vliw_run_c11);

  // The alu operands and results load only for a running header, and the
  // flags beside them in bank 3 also load the zero behind it. The wide
  // registers have gates of their own, so a lone header clocks each once.
  wire vliw_operand_en;
  wire vliw_result_en;
  wire vliw_operand_gclk;
  wire vliw_result_gclk;

  assign vliw_operand_en = slot_phase & ~slot_hold & vliw_run_c9;
  assign vliw_result_en  = ~slot_phase & ~slot_hold & vliw_run_c10;

  kmap_icg u_operand_icg (
      .clk        (clk),
      .icg_en     (vliw_operand_en),
      .icg_test_en(1'b0),
      .icg_gclk   (vliw_operand_gclk)
  );

  kmap_icg u_result_icg (
      .clk        (clk),
      .icg_en     (vliw_result_en),
      .icg_test_en(1'b0),
      .icg_gclk   (vliw_result_gclk)
  );

  // one alu per container
  wire [ PHV_W-1:0] vliw_res_c11;
  wire [N_CONT-1:0] vliw_wr_c11;
  wire [N_CONT-1:0] vliw_take_c11;
  wire [ PHV_W-1:0] vliw_phv_c11;
  reg  [ PHV_W-1:0] vliw_phv_c10;

  // idle headers take no result
  assign vliw_take_c11 = vliw_wr_c11 & {N_CONT{vliw_run_c11}};

  generate
    for (cont = 0; cont < N_CONT; cont = cont + 1) begin : g_alu
      wire [N_OPSLOT-1:0] sel;
      genvar pick;

      for (pick = 0; pick < N_OPSLOT; pick = pick + 1) begin : g_sel
        assign sel[pick] = vliw_win_c9[pick] & vliw_hot_c9[N_CONT*pick+cont];
      end

      if (cont < CONT_H_BASE) begin : g_byte
        kmap_act_alu #(
            .WIDTH(8)
        ) u_alu (
            .clk         (gclk_act),
            .gclk_operand(vliw_operand_gclk),
            .gclk_result (vliw_result_gclk),
            .rst_n       (rst_n),
            .slot_phase  (slot_phase),
            .slot_hold   (slot_hold),
            .alu_sel_c9  (sel),
            .alu_opc_c9  (vliw_opc_c9),
            .alu_opa_c9  (vliw_opa8_c9),
            .alu_opb_c9  (vliw_opb8_c9),
            .alu_res_c11 (vliw_res_c11[PHV_B_LO+8*cont+:8]),
            .alu_wr_c11  (vliw_wr_c11[cont])
        );

        assign vliw_phv_c11[PHV_B_LO+8*cont+:8] = vliw_take_c11[cont] ?
            vliw_res_c11[PHV_B_LO+8*cont+:8] : vliw_phv_c10[PHV_B_LO+8*cont+:8];
      end else if (cont < CONT_W_BASE) begin : g_half
        kmap_act_alu #(
            .WIDTH(16)
        ) u_alu (
            .clk         (gclk_act),
            .gclk_operand(vliw_operand_gclk),
            .gclk_result (vliw_result_gclk),
            .rst_n       (rst_n),
            .slot_phase  (slot_phase),
            .slot_hold   (slot_hold),
            .alu_sel_c9  (sel),
            .alu_opc_c9  (vliw_opc_c9),
            .alu_opa_c9  (vliw_opa16_c9),
            .alu_opb_c9  (vliw_opb16_c9),
            .alu_res_c11 (vliw_res_c11[PHV_H_LO+16*(cont-CONT_H_BASE)+:16]),
            .alu_wr_c11  (vliw_wr_c11[cont])
        );

        assign vliw_phv_c11[PHV_H_LO+16*(cont-CONT_H_BASE)+:16] = vliw_take_c11[cont] ?
            vliw_res_c11[PHV_H_LO+16*(cont-CONT_H_BASE)+:16] :
            vliw_phv_c10[PHV_H_LO+16*(cont-CONT_H_BASE)+:16];
      end else begin : g_word
        kmap_act_alu #(
            .WIDTH(32)
        ) u_alu (
            .clk         (gclk_act),
            .gclk_operand(vliw_operand_gclk),
            .gclk_result (vliw_result_gclk),
            .rst_n       (rst_n),
            .slot_phase  (slot_phase),
            .slot_hold   (slot_hold),
            .alu_sel_c9  (sel),
            .alu_opc_c9  (vliw_opc_c9),
            .alu_opa_c9  (vliw_opa32_c9),
            .alu_opb_c9  (vliw_opb32_c9),
            .alu_res_c11 (vliw_res_c11[PHV_W_LO+32*(cont-CONT_W_BASE)+:32]),
            .alu_wr_c11  (vliw_wr_c11[cont])
        );

        assign vliw_phv_c11[PHV_W_LO+32*(cont-CONT_W_BASE)+:32] = vliw_take_c11[cont] ?
            vliw_res_c11[PHV_W_LO+32*(cont-CONT_W_BASE)+:32] :
            vliw_phv_c10[PHV_W_LO+32*(cont-CONT_W_BASE)+:32];
      end
    end
  endgenerate

  // cycles 10 and 11 register
  wire [1:0] vliw_vector_en;
  wire [1:0] vliw_vector_gclk;
  genvar vector;
  reg vliw_vld_c10;
  reg [N_HDR-1:0] vliw_hv_c10;
  reg [MD_W-1:0] vliw_md_c10;

  always @(posedge gclk_slot10 or negedge rst_n) begin
    if (!rst_n) begin
      vliw_vld_c10 <= 1'b0;
    end else if (slot_phase && !slot_hold) begin
      vliw_vld_c10 <= seq_vld_c8;
    end
  end

  always @(posedge vliw_vector_gclk[0]) begin
    if (slot_phase && !slot_hold && seq_vld_c8) begin
      vliw_phv_c10 <= seq_phv_c8;
      vliw_hv_c10  <= vliw_hv_c9;
      vliw_md_c10  <= vliw_md_c9;
    end
  end

  // stateful results, meter color
  wire [PHV_W-1:0] vliw_merge_c11;
  reg  [ MD_W-1:0] vliw_md_c11;

  generate
    for (cont = 0; cont < N_CONT; cont = cont + 1) begin : g_merge
      localparam integer WIDTH = (cont < CONT_H_BASE) ? 8 : (cont < CONT_W_BASE) ? 16 : 32;
      localparam integer LO = (cont < CONT_H_BASE) ? PHV_B_LO + 8 * cont :
          (cont < CONT_W_BASE) ? PHV_H_LO + 16 * (cont - CONT_H_BASE) :
          PHV_W_LO + 32 * (cont - CONT_W_BASE);
      localparam [CONT_NUM_W-1:0] NUM = cont;
      wire sfu0_hit;
      wire sfu1_hit;
      wire mtr_hit;

      assign sfu0_hit = sfu_res_vld_c11[0] & (sfu_res_cont_c11[0+:CONT_NUM_W] == NUM);
      assign sfu1_hit = sfu_res_vld_c11[1] & (sfu_res_cont_c11[CONT_NUM_W+:CONT_NUM_W] == NUM);
      assign mtr_hit = mtr_col_vld_c11 & (mtr_col_cont_c11 == NUM);
      assign vliw_merge_c11[LO+:WIDTH] = mtr_hit ? {{(WIDTH - COLOR_W) {1'b0}}, mtr_col_c11} :
          sfu1_hit ? sfu_res_val_c11[SFU_CELL_W+:WIDTH] :
          sfu0_hit ? sfu_res_val_c11[0+:WIDTH] : vliw_phv_c11[LO+:WIDTH];
    end
  endgenerate

  always @* begin
    vliw_md_c11 = vliw_md_c10;
    vliw_md_c11[MD_ERR] = vliw_md_c10[MD_ERR] | sfu_pkt_dbe_c11 | mtr_pkt_dbe_c11;
  end

  // stage output register
  always @(posedge gclk_out or negedge rst_n) begin
    if (!rst_n) begin
      act_vld_o <= 1'b0;
    end else if (slot_phase && !slot_hold) begin
      act_vld_o <= vliw_vld_c10;
    end
  end

  always @(posedge vliw_vector_gclk[1]) begin
    if (slot_phase && !slot_hold && vliw_vld_c10) begin
      act_phv_o <= vliw_merge_c11;
      act_hv_o  <= vliw_hv_c10;
      act_md_o  <= vliw_md_c11;
    end
  end

  // Epoch, pass and reach bits of the next stage, one set of flops per
  // isolation group of its key crossbar, loaded with the metadata. The keep attribute
  // stops synthesis from merging them back into one net.
  wire [MD_NTBL_W-1:0] vliw_next_stage;
  wire vliw_reach_c11;

  assign vliw_next_stage = {1'b0, stg_id} + 4'd1;
  assign vliw_reach_c11 = ~vliw_md_c11[MD_DROP] &
      (vliw_md_c11[MD_NTBL_LO+:MD_NTBL_W] <= vliw_next_stage);

  generate
    for (group = 0; group < N_ISO_GROUP; group = group + 1) begin : g_iso_copy
      (* keep *)
      always @(posedge vliw_vector_gclk[1]) begin
        if (vliw_vld_c10 && slot_phase && !slot_hold) begin
          act_epochs_o[group]  <= vliw_md_c11[MD_EPOCH];
          act_passes_o[group]  <= vliw_md_c11[MD_PASS];
          act_reaches_o[group] <= vliw_reach_c11;
        end
      end
    end
  endgenerate

  // carriage gates
  assign vliw_slot_en = {2{slot_phase & ~slot_hold}} & {
    vliw_vld_c10 | act_vld_o, seq_vld_c8 | vliw_vld_c10
  };

  // vectors of cycle 10 and of the output, each loaded with a header only
  assign vliw_vector_en = {2{slot_phase & ~slot_hold}} & {vliw_vld_c10, seq_vld_c8};

  generate
    for (vector = 0; vector < 2; vector = vector + 1) begin : g_vector
      kmap_icg u_icg (
          .clk        (clk),
          .icg_en     (vliw_vector_en[vector]),
          .icg_test_en(1'b0),
          .icg_gclk   (vliw_vector_gclk[vector])
      );
    end
  endgenerate

endmodule
