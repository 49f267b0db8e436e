// region bases
localparam [15:0] RGN_GLOBAL = 16'h0000;
localparam [15:0] RGN_PRS = 16'h1000;
localparam [15:0] RGN_DEP = 16'h2000;
localparam [15:0] RGN_STAGE0 = 16'h4000;
localparam [15:0] RGN_STAGE_STRIDE = 16'h1000;
localparam [15:0] RGN_SIZE = 16'h1000;

// program regions have a shadow view and a read-only active view
localparam [15:0] VIEW_ACTIVE = 16'h0800;
localparam integer VIEW_BIT = 11;

// global registers
localparam [11:0] REG_ID = 12'h000;
localparam [11:0] REG_VERSION = 12'h004;
localparam [11:0] REG_STATUS = 12'h008;
localparam [11:0] REG_COMMIT = 12'h00C;
localparam [11:0] REG_CMD = 12'h010;
localparam [11:0] REG_PASS = 12'h018;
localparam [11:0] REG_ARB = 12'h01C;
localparam [11:0] REG_STAGING = 12'h040;
localparam [11:0] REG_RDATA = 12'h0C0;
localparam [11:0] REG_ERR_SBE = 12'h200;
localparam [11:0] REG_ERR_DBE = 12'h204;
localparam [11:0] REG_ERR_LOG = 12'h208;
localparam [11:0] REG_IRQ_STATUS = 12'h210;
localparam [11:0] REG_IRQ_ENABLE = 12'h214;
localparam [11:0] REG_PKT_IN = 12'h220;
localparam [11:0] REG_PKT_OUT = 12'h224;
localparam [11:0] REG_PKT_DROP = 12'h228;
localparam [11:0] REG_PKT_EGR = 12'h22C;

localparam [31:0] KMAP_ID = 32'h4B4D_4150;
localparam [31:0] KMAP_VERSION = 32'h0001_0100;
localparam integer N_STAGING = 24;
localparam integer STAGING_W = 768;

// status bits
localparam integer ST_SWEEP_DONE = 0;
localparam integer ST_COMMIT_BUSY = 1;
localparam integer ST_EPOCH = 2;
localparam integer ST_CMD_BUSY = 3;
localparam integer ST_CMD_DONE = 4;
localparam integer ST_CMD_REFUSED = 5;
localparam integer ST_CMD_SBE = 6;
localparam integer ST_CMD_DBE = 7;
localparam integer ST_COMMIT_REFUSED = 8;
localparam integer ST_WRITE_REFUSED = 9;

// fields of REG_PASS and REG_ARB
localparam integer PASS_SEL = 0;
localparam integer ARB_ING_LO = 0;
localparam integer ARB_EGR_LO = 8;
localparam integer ARB_W = 4;
localparam [3:0] ARB_ING_RESET = 4'd7;
localparam [3:0] ARB_EGR_RESET = 4'd1;

// indirect command fields
localparam integer CMD_TGT_LO = 0;
localparam integer CMD_TGT_W = 3;
localparam integer CMD_OP_LO = 3;
localparam integer CMD_OP_W = 2;
localparam integer CMD_VIEW = 5;
localparam integer CMD_STAGE_LO = 6;
localparam integer CMD_STAGE_W = 3;
localparam integer CMD_UNIT_LO = 9;
localparam integer CMD_UNIT_W = 3;
localparam integer CMD_INDEX_LO = 12;
localparam integer CMD_INDEX_W = 12;
localparam [2:0] TGT_MEM = 3'd0;
localparam [2:0] TGT_INSTR = 3'd1;
localparam [2:0] TGT_TERN = 3'd2;
localparam [2:0] TGT_PARSER = 3'd3;
localparam [2:0] TGT_REG = 3'd4;
localparam [2:0] TGT_METER = 3'd5;
localparam [2:0] TGT_COUNT = 3'd6;
localparam [2:0] TGT_REFUSED = 3'd7;
localparam [1:0] OP_READ = 2'd0;
localparam [1:0] OP_WRITE = 2'd1;
localparam [1:0] OP_READ_RAW = 2'd2;
localparam [1:0] OP_WRITE_RAW = 2'd3;

// interrupt status bits
localparam integer IRQ_DBE = 0;
localparam integer IRQ_SBE = 1;
localparam integer IRQ_COMMIT = 2;
localparam integer IRQ_CMD = 3;
localparam integer IRQ_REFUSED = 4;

// error log fields
localparam integer LOG_VALID = 0;
localparam integer LOG_OVERFLOW = 1;
localparam integer LOG_STAGE_LO = 2;
localparam integer LOG_MEM_LO = 5;
localparam integer LOG_ADDR_LO = 9;

// parser program
localparam [10:0] PRS_START = 11'h000;
localparam [10:0] PRS_PACE = 11'h004;
localparam [10:0] PRS_IPV4 = 11'h008;
localparam [10:0] PRS_HLEN = 11'h040;
localparam [10:0] PRS_FMAP = 11'h100;

// fields of PRS_START and PRS_PACE
localparam integer START_STATE_LO = 0;
localparam integer START_LA_LO = 8;
localparam integer START_FIRST_LO = 16;
localparam integer START_W = 20;
localparam integer LA_W = 8;
localparam integer PACE_GROW_LO = 0;
localparam integer PACE_PARSE_LO = 8;
localparam integer PACE_FIELD_W = 8;
localparam integer PACE_W = 16;

// deparser program
localparam [10:0] DEP_CTRL = 11'h000;
localparam [10:0] DEP_ORDER = 11'h040;
localparam [10:0] DEP_DSC_PORT = 11'h080;
localparam [10:0] DEP_DSC_MCAST = 11'h084;
localparam [10:0] DEP_DSC_QUEUE = 11'h088;
localparam [10:0] DEP_DSC_FLAGS = 11'h08C;
localparam [10:0] DEP_DSC_REASON = 11'h090;
localparam [10:0] DEP_DSC_BRIDGE = 11'h094;

// fields of DEP_ORDER and DEP_DSC_*
localparam integer N_DEP_ORDER = 32;
localparam integer N_DEP_DSC = 6;
localparam integer DSEL_IDX_W = 5;
localparam integer DSEL_EN = 7;
localparam integer DSC_SEL_PORT = 0;
localparam integer DSC_SEL_MCAST = 1;
localparam integer DSC_SEL_QUEUE = 2;
localparam integer DSC_SEL_FLAGS = 3;
localparam integer DSC_SEL_REASON = 4;
localparam integer DSC_SEL_BRIDGE = 5;

// bits of the flags container
localparam integer DFLAG_DROP = 0;
localparam integer DFLAG_MIRROR = 1;
localparam integer DFLAG_EGR = 2;

// stage program
localparam [10:0] KX_XLANE = 11'h000;
localparam [10:0] KX_TLANE = 11'h010;
localparam [10:0] KX_HASH0 = 11'h020;
localparam [10:0] KX_SEED0 = 11'h024;
localparam [10:0] KX_HASH1 = 11'h028;
localparam [10:0] KX_SEED1 = 11'h02C;
localparam [10:0] SEQ_CTRL = 11'h100;
localparam [10:0] SEQ_GW_MODE = 11'h104;
localparam [10:0] SEQ_GW0_SEL = 11'h108;
localparam [10:0] SEQ_GW0_MASK = 11'h10C;
localparam [10:0] SEQ_GW0_CONST = 11'h110;
localparam [10:0] SEQ_GW1_SEL = 11'h114;
localparam [10:0] SEQ_GW1_MASK = 11'h118;
localparam [10:0] SEQ_GW1_CONST = 11'h11C;
localparam [10:0] SEQ_DEF_CTL = 11'h120;
localparam [10:0] SEQ_DEF_INSTR = 11'h140;
localparam [10:0] SEQ_DEF_AD = 11'h180;
localparam [10:0] SEQ_IDX = 11'h124;
localparam [10:0] SEQ_SEL = 11'h128;
localparam [10:0] EM_ROLES = 11'h200;
localparam [10:0] EM_CTRL = 11'h204;
localparam [10:0] ACT_CTL = 11'h300;
localparam [10:0] PWR_BASE = 11'h700;
localparam [10:0] TC_CTRL = 11'h400;
localparam [10:0] SFU_PCTL = 11'h500;
localparam [10:0] SFU_PEXP = 11'h504;
localparam [10:0] SFU_PK = 11'h508;
localparam [10:0] SFU_ALU_STRIDE = 11'h040;
localparam [10:0] SFU_PROG_STRIDE = 11'h010;
localparam [10:0] MTR_CIR = 11'h600;
localparam [10:0] MTR_PIR = 11'h604;
localparam [10:0] MTR_CBS = 11'h608;
localparam [10:0] MTR_PBS = 11'h60C;
localparam [10:0] MTR_PROF_STRIDE = 11'h010;
localparam [10:0] MTR_CTL = 11'h680;
localparam [10:0] PWR_SLOTS = 11'h700;
localparam [10:0] PWR_XLOOK = 11'h704;
localparam [10:0] PWR_TLOOK = 11'h708;
localparam [10:0] PWR_RMW = 11'h70C;
localparam [10:0] PWR_MEMEN = 11'h710;
localparam [10:0] PWR_OPEN = 11'h720;
localparam integer N_PWR_BANK = 8;
localparam integer PWR_RMW_W = 3;
localparam integer PWR_MEMEN_W = 4;

// stage clock banks
localparam integer BANK_PHV = 0;
localparam integer BANK_MATCH = 1;
localparam integer BANK_TKEY = 2;
localparam integer BANK_ACT = 3;
localparam integer BANK_RMW = 4;
localparam integer BANK_CFG = 5;
localparam integer BANK_IMEM = 6;
localparam integer BANK_CNT = 7;

// stage carriage gates
localparam integer N_CARRIAGE = 6;
localparam integer N_SEQ_SLOT = 4;
localparam integer CARRIAGE_SEQ = 0;
localparam integer CARRIAGE_ACT = 4;

// fields of SEQ_IDX and MTR_CTL
localparam integer IDXC_SFU0_LO = 0;
localparam integer IDXC_SFU1_LO = 8;
localparam integer IDXC_MTR_LO = 16;
localparam integer IDXC_CNT_LO = 24;
localparam integer SELC_CONT_LO = 0;
localparam integer MTRC_DST_LO = 0;
localparam integer MTRC_PRE_LO = 8;
localparam integer TCC_CHAIN = 0;

// stage control bits
localparam integer SEQC_BYPASS = 0;
localparam integer SEQC_XEN = 1;
localparam integer SEQC_TEN = 2;
localparam integer SEQC_TFIRST = 3;
