// instruction word
localparam integer N_OPSLOT = 16;
localparam integer OP_W = 24;
localparam integer INS_CONST0_LO = 384;
localparam integer INS_CONST1_LO = 416;
localparam integer INS_HVSET_LO = 448;
localparam integer INS_HVCLR_LO = 480;
localparam integer INS_W = 512;
localparam integer INS_CHK_W = 11;
localparam integer IMEM_W = 523;
localparam integer IMEM_DEPTH = 64;
localparam integer IMEM_AW = 6;
localparam integer N_INSTR = 32;

// fields of one operation slot
localparam integer OPF_SRCB_LO = 0;
localparam integer OPF_SRCB_W = 5;
localparam integer OPF_KIND_LO = 5;
localparam integer OPF_KIND_W = 2;
localparam integer OPF_SRCA_LO = 7;
localparam integer OPF_SRCA_W = 5;
localparam integer OPF_OPC_LO = 12;
localparam integer OPF_OPC_W = 4;
localparam integer OPF_DST_LO = 16;
localparam integer OPF_DST_W = 7;
localparam integer OPF_EN = 23;

// operand b kinds
localparam [1:0] KIND_CONT = 2'd0;
localparam [1:0] KIND_AD = 2'd1;
localparam [1:0] KIND_CONST = 2'd2;
localparam [1:0] KIND_IMM = 2'd3;

// operand b of kind KIND_CONST under CTL_HASH_OP: hash b[0] when b[1] is set
localparam integer OPB_HASH_SEL = 1;
localparam integer OPB_HASH_NUM = 0;

// alu opcodes
localparam [3:0] OPC_SET = 4'd0;
localparam [3:0] OPC_COPY = 4'd1;
localparam [3:0] OPC_ADD = 4'd2;
localparam [3:0] OPC_SUB = 4'd3;
localparam [3:0] OPC_AND = 4'd4;
localparam [3:0] OPC_OR = 4'd5;
localparam [3:0] OPC_XOR = 4'd6;
localparam [3:0] OPC_SHL = 4'd7;
localparam [3:0] OPC_SHR = 4'd8;
localparam [3:0] OPC_MIN = 4'd9;
localparam [3:0] OPC_MAX = 4'd10;
localparam [3:0] OPC_CSET = 4'd11;
localparam [3:0] OPC_CSETZ = 4'd12;
localparam [3:0] OPC_CCOPY = 4'd13;
localparam [3:0] OPC_CCOPYZ = 4'd14;

// action controls
localparam integer CTL_NTBL_LO = 0;
localparam integer CTL_NTBL_W = 4;
localparam integer CTL_AD_EN = 4;
localparam integer CTL_SFU0_EN = 5;
localparam integer CTL_SFU1_EN = 6;
localparam integer CTL_SFU0_SRC_LO = 7;
localparam integer CTL_SFU1_SRC_LO = 9;
localparam integer CTL_MTR_EN = 11;
localparam integer CTL_MTR_SRC_LO = 12;
localparam integer CTL_CNT_EN = 14;
localparam integer CTL_CNT_SRC_LO = 15;
localparam integer CTL_SFU0_PROG_LO = 17;
localparam integer CTL_SFU1_PROG_LO = 19;
localparam integer CTL_HASH_OP = 21;
localparam integer CTL_USED_W = 22;
localparam integer CTL_W = 32;

// side-effect index sources
localparam integer CTL_SRC_W = 2;
localparam [1:0] SRC_IMM = 2'd0;
localparam [1:0] SRC_HASH = 2'd1;
localparam [1:0] SRC_CONT = 2'd2;
localparam [1:0] SRC_ZERO = 2'd3;

// stateful program control word
localparam integer N_SFU = 2;
localparam integer N_SFU_PROG = 4;
localparam integer SFUP_PAIR = 0;
localparam integer SFUP_BSEL_LO = 1;
localparam integer SFUP_BKIND_LO = 8;
localparam integer SFUP_ADW_LO = 10;
localparam integer SFUP_P0OP_LO = 12;
localparam integer SFUP_P1OP_LO = 15;
localparam integer SFUP_P0LHS = 18;
localparam integer SFUP_P0RHS = 19;
localparam integer SFUP_P1LHS = 20;
localparam integer SFUP_P1RHS = 21;
localparam integer SFUP_RSEL_LO = 22;
localparam integer SFUP_RDST_LO = 24;
localparam integer SFUP_PCTL_W = 31;

// stateful operand b kinds
localparam [1:0] SBK_CONT = 2'd0;
localparam [1:0] SBK_AD = 2'd1;
localparam [1:0] SBK_CONST = 2'd2;
localparam [1:0] SBK_TIME = 2'd3;

// stateful predicate comparisons
localparam [2:0] SPR_FALSE = 3'd0;
localparam [2:0] SPR_EQ = 3'd1;
localparam [2:0] SPR_NE = 3'd2;
localparam [2:0] SPR_LTU = 3'd3;
localparam [2:0] SPR_GEU = 3'd4;
localparam [2:0] SPR_LTS = 3'd5;
localparam [2:0] SPR_GES = 3'd6;
localparam [2:0] SPR_TRUE = 3'd7;

// stateful result selects
localparam [1:0] SRS_NONE = 2'd0;
localparam [1:0] SRS_OLD = 2'd1;
localparam [1:0] SRS_NEW = 2'd2;
localparam [1:0] SRS_PRED = 2'd3;

// stateful update expressions
localparam integer SFUE_W = 8;
localparam integer SFUE_OP_LO = 0;
localparam integer SFUE_X = 4;
localparam [SFUE_W-1:0] SFUE_DEFINED = 8'h1F;
localparam [3:0] SOP_KEEP = 4'd0;
localparam [3:0] SOP_SET = 4'd1;
localparam [3:0] SOP_ADD = 4'd2;
localparam [3:0] SOP_SUB = 4'd3;
localparam [3:0] SOP_SADD = 4'd4;
localparam [3:0] SOP_SSUB = 4'd5;
localparam [3:0] SOP_AND = 4'd6;
localparam [3:0] SOP_OR = 4'd7;
localparam [3:0] SOP_XOR = 4'd8;
localparam [3:0] SOP_MIN = 4'd9;
localparam [3:0] SOP_MAX = 4'd10;

// stateful cells
localparam integer SFU_CELL_W = 32;
localparam integer SFU_IDX_W = 11;
localparam integer SFU_CELLS_PER_WORD = 4;

// meter profiles and words
localparam integer N_MTR_PROF = 8;
localparam integer MTR_IDX_W = 9;
localparam integer CNT_IDX_W = 9;
localparam integer MTRR_MANT_LO = 0;
localparam integer MTRR_MANT_W = 12;
localparam integer MTRR_EXP_LO = 16;
localparam integer MTR_TIME_W = 56;
localparam integer MTR_Q_W = 32;
localparam integer MTRR_EXP_W = 5;
localparam integer MTRR_BYTES = 24;
localparam integer MTRR_AWARE = 25;
localparam integer MTR_BURST_W = 24;
localparam integer MTRW_TC_LO = 0;
localparam integer MTRW_TP_LO = 32;
localparam integer MTRW_TIME_LO = 64;
localparam integer MTRW_PROF_LO = 120;
localparam integer MTRW_PROF_W = 3;
localparam integer MTR_LEVEL_W = 32;
localparam integer MTR_FRAC_W = 8;
localparam [1:0] COLOR_GREEN = 2'd0;
localparam [1:0] COLOR_YELLOW = 2'd1;
localparam [1:0] COLOR_RED = 2'd2;

// counter words
localparam integer CNTW_PKTS_LO = 0;
localparam integer CNTW_BYTES_LO = 64;
localparam integer CNT_W = 64;

// gateway comparisons
localparam [1:0] GW_EQ = 2'd0;
localparam [1:0] GW_NE = 2'd1;
localparam [1:0] GW_LT = 2'd2;
localparam [1:0] GW_GE = 2'd3;
localparam [1:0] GWM_TRUE = 2'd0;
localparam [1:0] GWM_C0 = 2'd1;
localparam [1:0] GWM_AND = 2'd2;
localparam [1:0] GWM_OR = 2'd3;

// parser entry
localparam integer PST_W = 8;
localparam integer PKEY_W = 40;
localparam integer PRES_NSTATE_LO = 0;
localparam integer PRES_HDR_LO = 8;
localparam integer PRES_HDR_EN = 13;
localparam integer PRES_ACCEPT = 14;
localparam integer PRES_VALID = 15;
localparam integer PRES_LAOFF_LO = 16;
localparam integer PRES_W = 24;

// field map entry
localparam integer FM_EN = 0;
localparam integer FM_META = 1;
localparam integer FM_HDR_LO = 2;
localparam integer FM_OFF_LO = 8;
localparam integer FM_OFF_W = 7;
localparam integer FM_W = 15;
localparam integer HLEN_W = 7;
