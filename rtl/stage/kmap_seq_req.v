module kmap_seq_req (
    gclk_slot6,
    gclk_imem,
    rst_n,
    seq_slot_end,
    seq_run_c4,
    seq_hash_idx0_c4,
    seq_hash_idx1_c4,
    seq_cont_idx_c5,
    seq_hit_c5,
    seq_tern_c5,
    seq_instr_c5,
    seq_ext_c5,
    seq_ctl_c5,
    seq_rmw_en_c5,
    seq_rmw_idx_c5,
    seq_ad_rd_c6,
    seq_ad_ptr_c6,
    seq_ad_tern_c6,
    seq_ins_rd_c6,
    seq_instr_c6,
    seq_rmw_idx_c6,
    seq_sfu_prog_c6
);

  // shared constants, partly used
  // verilator lint_off UNUSEDPARAM
  `include "kmap_defs.vh"
  `include "kmap_isa.vh"
  `include "kmap_regs.vh"
  `include "kmap_seq_word.vh"
  // verilator lint_on UNUSEDPARAM

  input wire gclk_slot6;
  input wire gclk_imem;
  input wire rst_n;
  input wire seq_slot_end;
  input wire seq_run_c4;
  input wire [RMW_IDX_W-1:0] seq_hash_idx0_c4;
  input wire [RMW_IDX_W-1:0] seq_hash_idx1_c4;
  input wire [N_RMW*RMW_IDX_W-1:0] seq_cont_idx_c5;
  input wire seq_hit_c5;
  input wire seq_tern_c5;
  input wire [4:0] seq_instr_c5;
  input wire [MU_EXT_W-1:0] seq_ext_c5;
  input wire [CTL_USED_W-1:0] seq_ctl_c5;
  output wire [N_RMW-1:0] seq_rmw_en_c5;
  output reg [N_RMW*RMW_IDX_W-1:0] seq_rmw_idx_c5;
  output reg seq_ad_rd_c6;
  output reg [EXT_AD_W-1:0] seq_ad_ptr_c6;
  output reg seq_ad_tern_c6;
  output reg seq_ins_rd_c6;
  output reg [4:0] seq_instr_c6;
  output reg [N_RMW*RMW_IDX_W-1:0] seq_rmw_idx_c6;
  output reg [N_SFU*SFU_PROG_W-1:0] seq_sfu_prog_c6;

  // running action requests
  // The default action has no immediates.
  wire [N_RMW*CTL_SRC_W-1:0] seq_rmw_src_c5;
  wire [N_RMW*RMW_IDX_W-1:0] seq_rmw_imm_c5;
  wire [N_RMW*RMW_IDX_W-1:0] seq_rmw_hash_c5;
  // verilator lint_off UNUSEDSIGNAL
  // pointer and reserved bits unused
  wire [MU_EXT_W-1:0] seq_imm_c5;
  // verilator lint_on UNUSEDSIGNAL
  integer req_client;

  assign seq_imm_c5 = seq_hit_c5 ? seq_ext_c5 : {MU_EXT_W{1'b0}};

  assign seq_rmw_en_c5 = {
    seq_ctl_c5[CTL_CNT_EN], seq_ctl_c5[CTL_MTR_EN], seq_ctl_c5[CTL_SFU1_EN], seq_ctl_c5[CTL_SFU0_EN]
  } & {N_RMW{seq_run_c4}};
  assign seq_rmw_src_c5 = {
    seq_ctl_c5[CTL_CNT_SRC_LO+:CTL_SRC_W],
    seq_ctl_c5[CTL_MTR_SRC_LO+:CTL_SRC_W],
    seq_ctl_c5[CTL_SFU1_SRC_LO+:CTL_SRC_W],
    seq_ctl_c5[CTL_SFU0_SRC_LO+:CTL_SRC_W]
  };
  assign seq_rmw_imm_c5 = {
    {(RMW_IDX_W - CNT_IDX_W) {1'b0}},
    seq_imm_c5[EXT_CNT_LO+:CNT_IDX_W],
    {(RMW_IDX_W - MTR_IDX_W) {1'b0}},
    seq_imm_c5[EXT_MTR_LO+:MTR_IDX_W],
    seq_imm_c5[EXT_REG_LO+:EXT_REG_W],
    seq_imm_c5[EXT_REG_LO+:EXT_REG_W]
  };
  assign seq_rmw_hash_c5 = {
    {(RMW_IDX_W - CNT_IDX_W) {1'b0}},
    seq_hash_idx1_c4[RMW_IDX_W-1-:CNT_IDX_W],
    {(RMW_IDX_W - MTR_IDX_W) {1'b0}},
    seq_hash_idx0_c4[RMW_IDX_W-1-:MTR_IDX_W],
    seq_hash_idx1_c4,
    seq_hash_idx0_c4
  };

  always @* begin
    for (req_client = 0; req_client < N_RMW; req_client = req_client + 1) begin
      case (seq_rmw_src_c5[CTL_SRC_W*req_client+:CTL_SRC_W])
        SRC_IMM:
        seq_rmw_idx_c5[RMW_IDX_W*req_client+:RMW_IDX_W] =
            seq_rmw_imm_c5[RMW_IDX_W*req_client+:RMW_IDX_W];
        SRC_HASH:
        seq_rmw_idx_c5[RMW_IDX_W*req_client+:RMW_IDX_W] =
            seq_rmw_hash_c5[RMW_IDX_W*req_client+:RMW_IDX_W];
        SRC_CONT:
        seq_rmw_idx_c5[RMW_IDX_W*req_client+:RMW_IDX_W] =
            seq_cont_idx_c5[RMW_IDX_W*req_client+:RMW_IDX_W];
        default: seq_rmw_idx_c5[RMW_IDX_W*req_client+:RMW_IDX_W] = {RMW_IDX_W{1'b0}};
      endcase
    end
    // nine-bit meter and counter indexes
    seq_rmw_idx_c5[RMW_IDX_W*RMW_MTR+MTR_IDX_W+:RMW_IDX_W-MTR_IDX_W] =
        {(RMW_IDX_W - MTR_IDX_W) {1'b0}};
    seq_rmw_idx_c5[RMW_IDX_W*RMW_CNT+CNT_IDX_W+:RMW_IDX_W-CNT_IDX_W] =
        {(RMW_IDX_W - CNT_IDX_W) {1'b0}};
  end

  // reads of a hit
  always @(posedge gclk_imem or negedge rst_n) begin
    if (!rst_n) begin
      seq_ad_rd_c6   <= 1'b0;
      seq_ad_ptr_c6  <= {EXT_AD_W{1'b0}};
      seq_ad_tern_c6 <= 1'b0;
      seq_ins_rd_c6  <= 1'b0;
      seq_instr_c6   <= 5'd0;
    end else if (seq_slot_end) begin
      seq_ad_rd_c6  <= seq_hit_c5 & seq_ctl_c5[CTL_AD_EN];
      seq_ins_rd_c6 <= seq_hit_c5;
      if (seq_hit_c5) begin
        seq_ad_ptr_c6  <= seq_ext_c5[EXT_AD_LO+:EXT_AD_W];
        seq_ad_tern_c6 <= seq_tern_c5;
        seq_instr_c6   <= seq_instr_c5;
      end
    end
  end

  // request indexes
  always @(posedge gclk_slot6) begin
    if (seq_slot_end && (|seq_rmw_en_c5)) begin
      seq_rmw_idx_c6 <= seq_rmw_idx_c5;
      seq_sfu_prog_c6 <= {
        seq_ctl_c5[CTL_SFU1_PROG_LO+:SFU_PROG_W], seq_ctl_c5[CTL_SFU0_PROG_LO+:SFU_PROG_W]
      };
    end
  end

endmodule
