// figures of the exact match modules and the program word of one bank,
// included after kmap_defs.vh and kmap_regs.vh

// exact lookup and action data word, one flag each
localparam integer EM_GROUP_W = 2;
localparam integer N_WAY = 4;
localparam integer CRC_W = 32;
localparam integer WAY_HI_LO = 16;
localparam integer AD_PTR_W = EXT_AD_W;
localparam integer AD_RANK_W = AD_PTR_W - MU_AW;
localparam integer INSTR_W = 5;
localparam integer ERR_CNT_W = 4;
localparam integer UNIT_W = 3;

// fields of the word
localparam integer ROLES_W = N_UNIT * ROLE_W;
localparam integer EMC_ROLES_LO = 0;
localparam integer EMC_KB_LO = 32;
localparam integer EMC_KB_W = 5;
localparam integer EMC_W = 37;
localparam [EMC_KB_W-1:0] KEY_BYTES_MAX = XKEY_LANES[EMC_KB_W-1:0];

localparam [8:0] WORD_ROLES = EM_ROLES[10:2];
localparam [8:0] WORD_CTRL = EM_CTRL[10:2];
