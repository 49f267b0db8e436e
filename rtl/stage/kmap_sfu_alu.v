module kmap_sfu_alu (
    clk,
    rst_n,
    slot_phase,
    slot_hold,
    alu_issue_c7,
    alu_issue_c9,
    alu_pctl_c7,
    alu_k_c7,
    rmw_op_c9,
    rmw_cell_c9,
    act_cancel_c9,
    alu_pctl_c9,
    alu_pexp_c9,
    alu_k_c9,
    seq_phv_c8,
    seq_md_c8,
    seq_hit_c8,
    seq_def_ad_c8,
    em_ad_c9,
    alu_upd_c10,
    alu_res_vld_c11,
    alu_res_cont_c11,
    alu_res_val_c11,
    alu_bank_en
);

  // shared constants, partly used
  // verilator lint_off UNUSEDPARAM
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer WORD_W = SFU_CELL_W;
  localparam integer HALF_W = WORD_W / 2;
  localparam integer CONT_W = 7;
  localparam integer OP_FIELD_W = 4;
  localparam integer AD_WORDS = MU_PAY_W / WORD_W;
  localparam integer AD_WORD_SEL_W = 2;
  localparam [CONT_W-1:0] FIRST_H = CONT_H_BASE[CONT_W-1:0];
  localparam [CONT_W-1:0] FIRST_W = CONT_W_BASE[CONT_W-1:0];
  localparam [CONT_W-1:0] LAST_W = N_CONT[CONT_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire slot_phase;
  input wire slot_hold;
  input wire alu_issue_c7;
  input wire alu_issue_c9;
  // verilator lint_off UNUSEDSIGNAL
  // operand B fields only
  input wire [SFUP_PCTL_W-1:0] alu_pctl_c7;
  // verilator lint_on UNUSEDSIGNAL
  input wire [WORD_W-1:0] alu_k_c7;
  input wire rmw_op_c9;
  input wire [WORD_W-1:0] rmw_cell_c9;
  input wire act_cancel_c9;
  // verilator lint_off UNUSEDSIGNAL
  // early control word copy
  input wire [SFUP_PCTL_W-1:0] alu_pctl_c9;
  // verilator lint_on UNUSEDSIGNAL
  input wire [4*SFUE_W-1:0] alu_pexp_c9;
  input wire [WORD_W-1:0] alu_k_c9;
  input wire [PHV_W-1:0] seq_phv_c8;
  // verilator lint_off UNUSEDSIGNAL
  // low timestamp word only
  input wire [MD_W-1:0] seq_md_c8;
  // verilator lint_on UNUSEDSIGNAL
  input wire seq_hit_c8;
  input wire [MU_PAY_W-1:0] seq_def_ad_c8;
  input wire [MU_PAY_W-1:0] em_ad_c9;
  output wire [WORD_W-1:0] alu_upd_c10;
  output reg alu_res_vld_c11;
  output reg [CONT_W-1:0] alu_res_cont_c11;
  output reg [WORD_W-1:0] alu_res_val_c11;
  output wire alu_bank_en;

  // container as a zero-extended word, numbers above 95 read as zero
  function [WORD_W-1:0] sfu_cont;
    input [PHV_W-1:0] phv;
    input [CONT_W-1:0] sel;
    begin
      if (sel < FIRST_H) begin
        sfu_cont = {{(WORD_W - 8) {1'b0}}, phv[PHV_B_LO+8*sel[4:0]+:8]};
      end else if (sel < FIRST_W) begin
        sfu_cont = {{(WORD_W - 16) {1'b0}}, phv[PHV_H_LO+16*sel[4:0]+:16]};
      end else if (sel <= LAST_W) begin
        sfu_cont = phv[PHV_W_LO+32*sel[4:0]+:32];
      end else begin
        sfu_cont = {WORD_W{1'b0}};
      end
    end
  endfunction

  function sfu_cmp32;
    input [2:0] op;
    input [WORD_W-1:0] lhs;
    input [WORD_W-1:0] rhs;
    begin
      case (op)
        SPR_FALSE: sfu_cmp32 = 1'b0;
        SPR_EQ: sfu_cmp32 = lhs == rhs;
        SPR_NE: sfu_cmp32 = lhs != rhs;
        SPR_LTU: sfu_cmp32 = lhs < rhs;
        SPR_GEU: sfu_cmp32 = lhs >= rhs;
        SPR_LTS: sfu_cmp32 = $signed(lhs) < $signed(rhs);
        SPR_GES: sfu_cmp32 = $signed(lhs) >= $signed(rhs);
        default: sfu_cmp32 = 1'b1;
      endcase
    end
  endfunction

  function sfu_cmp16;
    input [2:0] op;
    input [HALF_W-1:0] lhs;
    input [HALF_W-1:0] rhs;
    begin
      case (op)
        SPR_FALSE: sfu_cmp16 = 1'b0;
        SPR_EQ: sfu_cmp16 = lhs == rhs;
        SPR_NE: sfu_cmp16 = lhs != rhs;
        SPR_LTU: sfu_cmp16 = lhs < rhs;
        SPR_GEU: sfu_cmp16 = lhs >= rhs;
        SPR_LTS: sfu_cmp16 = $signed(lhs) < $signed(rhs);
        SPR_GES: sfu_cmp16 = $signed(lhs) >= $signed(rhs);
        default: sfu_cmp16 = 1'b1;
      endcase
    end
  endfunction

  function [WORD_W-1:0] sfu_expr32;
    input [OP_FIELD_W-1:0] op;
    input [WORD_W-1:0] value;
    input [WORD_W-1:0] x;
    reg [WORD_W:0] sum;
    reg [WORD_W:0] diff;
    begin
      sum  = {1'b0, value} + {1'b0, x};
      diff = {1'b0, value} - {1'b0, x};
      case (op)
        SOP_SET:  sfu_expr32 = x;
        SOP_ADD:  sfu_expr32 = sum[WORD_W-1:0];
        SOP_SUB:  sfu_expr32 = diff[WORD_W-1:0];
        SOP_SADD: sfu_expr32 = sum[WORD_W] ? {WORD_W{1'b1}} : sum[WORD_W-1:0];
        SOP_SSUB: sfu_expr32 = diff[WORD_W] ? {WORD_W{1'b0}} : diff[WORD_W-1:0];
        SOP_AND:  sfu_expr32 = value & x;
        SOP_OR:   sfu_expr32 = value | x;
        SOP_XOR:  sfu_expr32 = value ^ x;
        SOP_MIN:  sfu_expr32 = (x < value) ? x : value;
        SOP_MAX:  sfu_expr32 = (x > value) ? x : value;
        default:  sfu_expr32 = value;
      endcase
    end
  endfunction

  function [HALF_W-1:0] sfu_expr16;
    input [OP_FIELD_W-1:0] op;
    input [HALF_W-1:0] value;
    input [HALF_W-1:0] x;
    reg [HALF_W:0] sum;
    reg [HALF_W:0] diff;
    begin
      sum  = {1'b0, value} + {1'b0, x};
      diff = {1'b0, value} - {1'b0, x};
      case (op)
        SOP_SET:  sfu_expr16 = x;
        SOP_ADD:  sfu_expr16 = sum[HALF_W-1:0];
        SOP_SUB:  sfu_expr16 = diff[HALF_W-1:0];
        SOP_SADD: sfu_expr16 = sum[HALF_W] ? {HALF_W{1'b1}} : sum[HALF_W-1:0];
        SOP_SSUB: sfu_expr16 = diff[HALF_W] ? {HALF_W{1'b0}} : diff[HALF_W-1:0];
        SOP_AND:  sfu_expr16 = value & x;
        SOP_OR:   sfu_expr16 = value | x;
        SOP_XOR:  sfu_expr16 = value ^ x;
        SOP_MIN:  sfu_expr16 = (x < value) ? x : value;
        SOP_MAX:  sfu_expr16 = (x > value) ? x : value;
        default:  sfu_expr16 = value;
      endcase
    end
  endfunction

  // cycle 7 operand B decode
  wire [1:0] alu_bkind_c7;
  wire [CONT_W-1:0] alu_bsel_c7;
  reg [N_CONT-1:0] alu_bpick_c7;
  reg [N_CONT-1:0] alu_bpick_c8;
  reg alu_bconst_c8;
  reg alu_btime_c8;
  reg [AD_WORDS-1:0] alu_ad_pick_c8;
  integer cont;

  assign alu_bkind_c7 = alu_pctl_c7[SFUP_BKIND_LO+:2];
  assign alu_bsel_c7  = alu_pctl_c7[SFUP_BSEL_LO+:CONT_W];

  always @* begin
    for (cont = 0; cont < N_CONT; cont = cont + 1) begin
      alu_bpick_c7[cont] = (alu_bkind_c7 == SBK_CONT) && (alu_bsel_c7 == cont[CONT_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (alu_issue_c7 && slot_phase && !slot_hold) begin
      alu_bpick_c8 <= alu_bpick_c7;
      alu_bconst_c8 <= alu_bkind_c7 == SBK_CONST;
      alu_btime_c8 <= alu_bkind_c7 == SBK_TIME;
      alu_ad_pick_c8 <= {AD_WORDS{alu_bkind_c7 == SBK_AD}} &
          ({{(AD_WORDS - 1) {1'b0}}, 1'b1} << alu_pctl_c7[SFUP_ADW_LO+:AD_WORD_SEL_W]);
    end
  end

  // cycle 8 operand B
  // The picks are gated with the issue flag, a slot register that holds
  // through cycles 7 and 8, so the AND-OR stays at zero while the PHV and the
  // timestamp change under headers that skip the ALU.
  // A miss runs the default action, whose action data comes from program
  // flops and is taken here, while em_ad_c9 serves hits only.
  wire [N_CONT-1:0] alu_cont_sel_c8;
  wire alu_const_sel_c8;
  wire alu_time_sel_c8;
  wire [AD_WORDS-1:0] alu_defad_sel_c8;
  reg [WORD_W-1:0] alu_b_partial_c8;
  reg [WORD_W-1:0] alu_b_partial_c9;
  reg [AD_WORDS-1:0] alu_ad_pick_c9;
  integer source;
  integer word;

  assign alu_cont_sel_c8  = alu_bpick_c8 & {N_CONT{alu_issue_c7}};
  assign alu_const_sel_c8 = alu_bconst_c8 & alu_issue_c7;
  assign alu_time_sel_c8  = alu_btime_c8 & alu_issue_c7;
  assign alu_defad_sel_c8 = alu_ad_pick_c8 & {AD_WORDS{alu_issue_c7 & ~seq_hit_c8}};

  always @* begin
    alu_b_partial_c8 = ({WORD_W{alu_const_sel_c8}} & alu_k_c7) |
        ({WORD_W{alu_time_sel_c8}} & seq_md_c8[MD_TS_LO+:WORD_W]);
    for (source = 0; source < N_CONT; source = source + 1) begin
      alu_b_partial_c8 = alu_b_partial_c8 |
          ({WORD_W{alu_cont_sel_c8[source]}} & sfu_cont(seq_phv_c8, source[CONT_W-1:0]));
    end
    for (word = 0; word < AD_WORDS; word = word + 1) begin
      alu_b_partial_c8 = alu_b_partial_c8 |
          ({WORD_W{alu_defad_sel_c8[word]}} & seq_def_ad_c8[WORD_W*word+:WORD_W]);
    end
  end

  always @(posedge clk) begin
    if (alu_issue_c7 && !slot_phase && !slot_hold) begin
      alu_b_partial_c9 <= alu_b_partial_c8;
      alu_ad_pick_c9   <= alu_ad_pick_c8 & {AD_WORDS{seq_hit_c8}};
    end
  end

  // cycle 9 operand B, predicates
  // Action data is corrected and registered by the memory unit only at the
  // end of cycle 8, so its word is picked here by a registered one-hot mask.
  wire alu_pair_c9;
  wire [WORD_W-1:0] alu_b_c9;
  reg [WORD_W-1:0] alu_b_ad_c9;
  wire [WORD_W-1:0] alu_p0_lhs_c9;
  wire [WORD_W-1:0] alu_p0_rhs_c9;
  wire [WORD_W-1:0] alu_p1_lhs_c9;
  wire [WORD_W-1:0] alu_p1_rhs_c9;
  wire [2:0] alu_p0_op_c9;
  wire [2:0] alu_p1_op_c9;
  wire alu_p0_c9;
  wire alu_p1_c9;
  wire [1:0] alu_lo_exp_c9;
  wire [1:0] alu_hi_exp_c9;
  wire [SFUE_W-1:0] alu_lo_expr_c9;
  wire [SFUE_W-1:0] alu_hi_expr_c9;
  wire [HALF_W-1:0] alu_lo_x_c9;
  wire [HALF_W-1:0] alu_hi_x_c9;
  integer part;

  assign alu_pair_c9 = alu_pctl_c9[SFUP_PAIR];

  always @* begin
    alu_b_ad_c9 = {WORD_W{1'b0}};
    for (part = 0; part < AD_WORDS; part = part + 1) begin
      alu_b_ad_c9 = alu_b_ad_c9 | ({WORD_W{alu_issue_c9 & alu_ad_pick_c9[part]}} &
          em_ad_c9[WORD_W*part+:WORD_W]);
    end
  end

  assign alu_b_c9 = alu_b_partial_c9 | alu_b_ad_c9;
  assign alu_p0_lhs_c9 = alu_pctl_c9[SFUP_P0LHS] ? alu_b_c9 : rmw_cell_c9;
  assign alu_p0_rhs_c9 = alu_pctl_c9[SFUP_P0RHS] ? alu_k_c9 : alu_b_c9;
  assign alu_p1_lhs_c9 = alu_pctl_c9[SFUP_P1LHS] ? alu_b_c9 : rmw_cell_c9;
  assign alu_p1_rhs_c9 = alu_pctl_c9[SFUP_P1RHS] ? alu_k_c9 : alu_b_c9;
  assign alu_p0_op_c9 = alu_pctl_c9[SFUP_P0OP_LO+:3];
  assign alu_p1_op_c9 = alu_pctl_c9[SFUP_P1OP_LO+:3];

  // paired cells compare halves, predicate 0 the low ones and 1 the high ones
  assign alu_p0_c9 = alu_pair_c9 ? sfu_cmp16(
      alu_p0_op_c9, alu_p0_lhs_c9[HALF_W-1:0], alu_p0_rhs_c9[HALF_W-1:0]
  ) : sfu_cmp32(
      alu_p0_op_c9, alu_p0_lhs_c9, alu_p0_rhs_c9
  );
  assign alu_p1_c9 = alu_pair_c9 ? sfu_cmp16(
      alu_p1_op_c9, alu_p1_lhs_c9[WORD_W-1:HALF_W], alu_p1_rhs_c9[WORD_W-1:HALF_W]
  ) : sfu_cmp32(
      alu_p1_op_c9, alu_p1_lhs_c9, alu_p1_rhs_c9
  );

  // expression choice: one for the word, or p0 for the low half and 2 + p1 for the high
  assign alu_lo_exp_c9 = alu_pair_c9 ? {1'b0, alu_p0_c9} : {alu_p1_c9, alu_p0_c9};
  assign alu_hi_exp_c9 = alu_pair_c9 ? {1'b1, alu_p1_c9} : {alu_p1_c9, alu_p0_c9};
  assign alu_lo_expr_c9 = alu_pexp_c9[SFUE_W*alu_lo_exp_c9+:SFUE_W];
  assign alu_hi_expr_c9 = alu_pexp_c9[SFUE_W*alu_hi_exp_c9+:SFUE_W];
  assign alu_lo_x_c9 = alu_lo_expr_c9[SFUE_X] ? alu_k_c9[HALF_W-1:0] : alu_b_c9[HALF_W-1:0];
  assign alu_hi_x_c9 = alu_hi_expr_c9[SFUE_X] ? alu_k_c9[WORD_W-1:HALF_W] :
      alu_b_c9[WORD_W-1:HALF_W];

  reg alu_vld_c10;
  reg alu_pair_c10;
  reg [1:0] alu_pred_c10;
  reg [OP_FIELD_W-1:0] alu_lo_op_c10;
  reg [OP_FIELD_W-1:0] alu_hi_op_c10;
  reg [WORD_W-1:0] alu_cell_c10;
  reg [WORD_W-1:0] alu_x_c10;
  reg [1:0] alu_rsel_c10;
  reg [CONT_W-1:0] alu_rdst_c10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_vld_c10 <= 1'b0;
    end else if (slot_phase && !slot_hold) begin
      alu_vld_c10 <= rmw_op_c9 & ~act_cancel_c9;
    end
  end

  always @(posedge clk) begin
    if (rmw_op_c9 && !slot_hold) begin
      alu_pair_c10  <= alu_pair_c9;
      alu_pred_c10  <= {alu_p1_c9, alu_p0_c9};
      alu_lo_op_c10 <= alu_lo_expr_c9[SFUE_OP_LO+:OP_FIELD_W];
      alu_hi_op_c10 <= alu_hi_expr_c9[SFUE_OP_LO+:OP_FIELD_W];
      alu_cell_c10  <= rmw_cell_c9;
      alu_x_c10     <= {alu_hi_x_c9, alu_lo_x_c9};
      alu_rsel_c10  <= alu_pctl_c9[SFUP_RSEL_LO+:2];
      alu_rdst_c10  <= alu_pctl_c9[SFUP_RDST_LO+:CONT_W];
    end
  end

  // cycle 10 update expressions
  wire [WORD_W-1:0] alu_word_c10;
  wire [HALF_W-1:0] alu_lo_c10;
  wire [HALF_W-1:0] alu_hi_c10;
  reg  [WORD_W-1:0] alu_res_c10;

  assign alu_word_c10 = sfu_expr32(alu_lo_op_c10, alu_cell_c10, alu_x_c10);
  assign alu_lo_c10 = sfu_expr16(alu_lo_op_c10, alu_cell_c10[HALF_W-1:0], alu_x_c10[HALF_W-1:0]);
  assign alu_hi_c10 = sfu_expr16(
      alu_hi_op_c10, alu_cell_c10[WORD_W-1:HALF_W], alu_x_c10[WORD_W-1:HALF_W]
  );
  assign alu_upd_c10 = alu_pair_c10 ? {alu_hi_c10, alu_lo_c10} : alu_word_c10;

  always @* begin
    case (alu_rsel_c10)
      SRS_OLD: alu_res_c10 = alu_cell_c10;
      SRS_NEW: alu_res_c10 = alu_upd_c10;
      default: alu_res_c10 = {{(WORD_W - 2) {1'b0}}, alu_pred_c10};
    endcase
  end

  // merge result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_res_vld_c11 <= 1'b0;
    end else if (!slot_phase && !slot_hold) begin
      alu_res_vld_c11 <= alu_vld_c10 & (alu_rsel_c10 != SRS_NONE) &
          (alu_rdst_c10 < N_CONT[CONT_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (alu_vld_c10 && !slot_phase && !slot_hold) begin
      alu_res_cont_c11 <= alu_rdst_c10;
      alu_res_val_c11  <= alu_res_c10;
    end
  end

  assign alu_bank_en = (~slot_hold & alu_issue_c7) |
      (slot_phase & ~slot_hold & (rmw_op_c9 | alu_vld_c10)) |
      (~slot_phase & ~slot_hold & (alu_vld_c10 | alu_res_vld_c11));

endmodule
