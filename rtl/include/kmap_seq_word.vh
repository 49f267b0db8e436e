// must be included after kmap_defs.vh, kmap_isa.vh and kmap_regs.vh, whose names it uses

localparam integer GW_W = 32;
localparam integer N_GW = 2;
localparam integer AD_W = MU_PAY_W;
localparam integer CRC_W = 32;
localparam integer CONT_NUM_W = 7;
localparam integer RMW_IDX_W = SFU_IDX_W;
localparam integer SFU_PROG_W = 2;

// fields of the word
localparam integer SQC_CTRL_LO = 0;
localparam integer SQC_CTRL_W = SEQC_TFIRST + 1;
localparam integer SQC_MODE_LO = 4;
localparam integer SQC_APT_LO = 6;
localparam integer SQC_APF_LO = 8;
localparam integer SQC_SKIP = 10;
localparam integer SQC_FNEXT_LO = 11;
localparam integer SQC_GW_LO = 15;
localparam integer SQC_GW_CONT = 0;
localparam integer SQC_GW_OP = 7;
localparam integer SQC_GW_MASK = 9;
localparam integer SQC_GW_CONST = 41;
localparam integer SQC_GW_W = 73;
localparam integer SQC_DEFCTL_LO = SQC_GW_LO + N_GW * SQC_GW_W;
localparam integer SQC_IDX_LO = SQC_DEFCTL_LO + CTL_USED_W;
localparam integer SQC_IDX_W = N_RMW * CONT_NUM_W;
localparam integer SQC_SEL_LO = SQC_IDX_LO + SQC_IDX_W;
localparam integer SQC_DEFINS_LO = SQC_SEL_LO + CONT_NUM_W;
localparam integer SQC_DEFAD_LO = SQC_DEFINS_LO + INS_W;
localparam integer SQC_W = SQC_DEFAD_LO + AD_W;
