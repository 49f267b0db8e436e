#ifndef KM_STATE_H
#define KM_STATE_H

#include <stdint.h>

#define KM_STAGES 8
#define KM_UNITS 8
#define KM_MU_DEPTH 512
#define KM_MU_DATA_BITS 183
#define KM_MU_BITS 192
#define KM_MU_WORDS 6
#define KM_IMEM_DEPTH 64
#define KM_INS_BITS 512
#define KM_IMEM_BITS 523
#define KM_IMEM_WORDS 17
#define KM_INSTRS 32
#define KM_PSTEPS 8
#define KM_PENTS 32
#define KM_CONTS 96
#define KM_PHV_BYTES 224
#define KM_HDRS 32
#define KM_WIN_BYTES 128
#define KM_OUT_MAX 160
#define KM_STAGING 24
#define KM_TBLKS 2
#define KM_TC_DEPTH 64
#define KM_TKEY_BYTES 10
#define KM_SFU_PROGS 4
#define KM_MTR_PROFS 8
#define KM_CLIENTS 4
#define KM_PWR_COUNTS 5
#define KM_PASSES 2
#define KM_MD_BYTES 32
#define KM_DSC_SELECTS 6

/* REG_ARB, ingress weight [3:0] and egress weight [11:8] */
#define KM_ARB_MASK 0x00000F0Fu
#define KM_ARB_RESET 0x00000107u

/* dsc[] order */
#define KM_DSC_PORT 0
#define KM_DSC_MCAST 1
#define KM_DSC_QUEUE 2
#define KM_DSC_FLAGS 3
#define KM_DSC_REASON 4
#define KM_DSC_BRIDGE 5

/* descriptor flag bits */
#define KM_DFLAG_DROP 0
#define KM_DFLAG_MIRROR 1
#define KM_DFLAG_EGR 2

/* drop reasons */
#define KM_RSN_RUNT 0x01
#define KM_RSN_DEPTH 0x02
#define KM_RSN_NOMATCH 0x03
#define KM_RSN_GAP 0x04
#define KM_RSN_OVERSIZE 0x05
#define KM_RSN_PROGRAM 0x10

/* roles */
#define KM_ROLE_WAY0 1
#define KM_ROLE_XAD 5
#define KM_ROLE_TAD 6
#define KM_ROLE_REG0 7
#define KM_ROLE_METER 9
#define KM_ROLE_COUNT 10

/* command targets */
#define KM_TGT_MEM 0
#define KM_TGT_INSTR 1
#define KM_TGT_TERN 2
#define KM_TGT_PARSER 3
#define KM_TGT_REG 4
#define KM_TGT_METER 5
#define KM_TGT_COUNT 6

/* read-modify-write clients, in merge order */
#define KM_CLIENT_SFU0 0
#define KM_CLIENT_SFU1 1
#define KM_CLIENT_MTR 2
#define KM_CLIENT_CNT 3

/* activity counters, PWR_SLOTS at offset 0x700 and one word apart */
#define KM_PWR_SLOTS 0
#define KM_PWR_XLOOK 1
#define KM_PWR_TLOOK 2
#define KM_PWR_RMW 3
#define KM_PWR_MEMEN 4

/* status and interrupt bits */
#define KM_ST_SWEEP_DONE 0x001u
#define KM_ST_COMMIT_BUSY 0x002u
#define KM_ST_EPOCH 0x004u
#define KM_ST_CMD_BUSY 0x008u
#define KM_ST_CMD_DONE 0x010u
#define KM_ST_CMD_REFUSED 0x020u
#define KM_ST_CMD_SBE 0x040u
#define KM_ST_CMD_DBE 0x080u
#define KM_ST_COMMIT_REFUSED 0x100u
#define KM_ST_WRITE_REFUSED 0x200u
#define KM_ST_STICKY 0x3F0u

#define KM_IRQ_DBE 0x01u
#define KM_IRQ_SBE 0x02u
#define KM_IRQ_COMMIT 0x04u
#define KM_IRQ_CMD 0x08u
#define KM_IRQ_REFUSED 0x10u
#define KM_IRQ_ALL 0x1Fu

#define KM_MEM_IMEM 8

typedef struct {
    uint32_t start;
    uint32_t pace;
    uint32_t ipv4;
    uint32_t hlen[8];
    uint32_t fmap[KM_CONTS];
} km_prs_regs;

typedef struct {
    uint32_t ctrl;
    uint32_t order[8];
    uint32_t dsc[KM_DSC_SELECTS];
} km_dep_regs;

typedef struct {
    uint32_t xlane[4];
    uint32_t hash[2];
    uint32_t seed[2];
    uint32_t seq_ctrl;
    uint32_t gw_mode;
    uint32_t gw_sel[2];
    uint32_t gw_mask[2];
    uint32_t gw_const[2];
    uint32_t def_ctl;
    uint32_t def_instr[16];
    uint32_t def_ad[4];
    uint32_t roles;
    uint32_t em_ctrl;
    uint32_t act_ctl[KM_INSTRS];
    uint32_t tlane[3];
    uint32_t seq_idx;
    uint32_t seq_sel;
    uint32_t tc_ctrl;
    uint32_t sfu_pctl[2][KM_SFU_PROGS];
    uint32_t sfu_pexp[2][KM_SFU_PROGS];
    uint32_t sfu_pk[2][KM_SFU_PROGS];
    uint32_t mtr_cir[KM_MTR_PROFS];
    uint32_t mtr_pir[KM_MTR_PROFS];
    uint32_t mtr_cbs[KM_MTR_PROFS];
    uint32_t mtr_pbs[KM_MTR_PROFS];
    uint32_t mtr_ctl;
} km_stage_regs;

typedef struct {
    uint32_t vstate;
    uint32_t vla;
    uint32_t mstate;
    uint32_t mla;
    uint32_t result;
} km_pentry;

/* one block entry, bit i of a value or mask in word i/32 */
typedef struct {
    uint32_t value[3];
    uint32_t mask[3];
    int valid;
    uint32_t instr;
    uint64_t ext;
} km_tentry;

/* sequencer block of a stage, one copy per pass */
typedef struct {
    uint32_t seq_ctrl;
    uint32_t gw_mode;
    uint32_t gw_sel[2];
    uint32_t gw_mask[2];
    uint32_t gw_const[2];
    uint32_t def_ctl;
    uint32_t seq_idx;
    uint32_t seq_sel;
    uint32_t def_instr[16];
    uint32_t def_ad[4];
} km_seq_regs;

/* the egress pass copy of the per-pass registers */
typedef struct {
    uint32_t start;
    uint32_t pace;
    uint32_t dsc[KM_DSC_SELECTS];
    km_seq_regs seq[KM_STAGES];
} km_pass_regs;

/* prs, dep and stg hold the shared registers and the ingress pass copy */
typedef struct {
    km_prs_regs prs;
    km_dep_regs dep;
    km_stage_regs stg[KM_STAGES];
    km_pentry pent[KM_PSTEPS][KM_PENTS];
    km_pass_regs egress;
} km_program;

typedef struct {
    km_program bank[2];
    uint32_t mem[KM_STAGES][KM_UNITS][KM_MU_DEPTH][KM_MU_WORDS];
    uint32_t imem[KM_STAGES][KM_IMEM_DEPTH][KM_IMEM_WORDS];
    km_tentry tern[KM_STAGES][KM_TBLKS][KM_TC_DEPTH];

    uint32_t pwr[KM_STAGES][KM_PWR_COUNTS];
    int pwr_open[KM_STAGES][KM_PWR_COUNTS];

    /* pipeline cycle of the next operation, and of the last raw write of each word */
    int timed;
    long long now;
    long long raw_at[KM_STAGES][KM_UNITS][KM_MU_DEPTH];
    uint8_t raw_open[KM_STAGES][KM_UNITS][KM_MU_DEPTH];

    int ordered_pending;
    uint32_t ordered_cmd;
    uint32_t ordered_data[KM_STAGING];

    int epoch;
    int commit_busy;
    int flip_pending;
    int sweep_done;
    uint32_t sticky;

    uint32_t cmd;
    uint32_t staging[KM_STAGING];
    uint32_t rdata[KM_STAGING];

    uint32_t err_sbe;
    uint32_t err_dbe;
    uint32_t err_log;
    uint32_t irq_status;
    uint32_t irq_enable;

    uint32_t pkt_in;
    uint32_t pkt_out;
    uint32_t pkt_drop;
    uint32_t pkt_egr;

    /* REG_PASS and REG_ARB */
    uint32_t pass_select;
    uint32_t arb;

    /* grant predictor */
    int arb_grant;
    int arb_last;
    int arb_turn;
    int arb_run;

    int collect_errors;
    int last_err_count;
    uint32_t last_err[64];
} km_state;

/* header as it travels, PHV byte b in phv[b] */
typedef struct {
    uint8_t phv[KM_PHV_BYTES];
    uint32_t hv;
    uint32_t port;
    uint32_t flen;
    uint64_t ts;
    int epoch;
    int ntbl;
    int drop;
    int reason;
    int pend;
    uint32_t ipsum;
    int ipvld;
    int iphdr;
    int err;
    int pass;
    uint32_t eport;
    uint32_t queue;
    uint32_t qdepth;
    uint32_t qdelay;
    int iepoch;
    uint32_t bridge;
} km_hdr;

extern km_state km;
extern int km_stages;

/* bit vectors, bit i in word i/32 */
static inline int km_bit(const uint32_t *v, int i)
{
    return (int)((v[i >> 5] >> (i & 31)) & 1u);
}

static inline void km_set_bit(uint32_t *v, int i, int b)
{
    if (b)
        v[i >> 5] |= 1u << (i & 31);
    else
        v[i >> 5] &= ~(1u << (i & 31));
}

static inline uint32_t km_field(const uint32_t *v, int lo, int width)
{
    uint64_t pair = v[lo >> 5];
    int shift = lo & 31;
    uint64_t mask = width >= 32 ? 0xFFFFFFFFull : ((1ull << width) - 1);
    if (shift + width > 32)
        pair |= (uint64_t)v[(lo >> 5) + 1] << 32;
    return (uint32_t)((pair >> shift) & mask);
}

static inline uint32_t km_fold16(uint32_t sum)
{
    while (sum >> 16)
        sum = (sum & 0xFFFFu) + (sum >> 16);
    return sum;
}

/* codes */
int km_decode_mem(const uint32_t *stored, uint32_t *data);
int km_decode_imem(const uint32_t *stored, uint32_t *data);
void km_encode_mem(const uint32_t *data, uint32_t *stored);
void km_encode_imem(const uint32_t *data, uint32_t *stored);

/*
 * error accounting, kind 1 corrected and 2 uncorrectable. Errors of one group
 * are found in one cycle of one stage. Every uncorrectable lookup counted
 * while the log holds an error sets its overflow, so a second lookup of a
 * group overflows the log that the first one filled. km_count_error counts
 * one uncorrectable lookup per group, and km_count_error_as lets the caller
 * say which errors start a new lookup.
 */
void km_count_error(int kind, int stage, int memory, int address);
void km_count_error_as(int kind, int stage, int memory, int address, int new_lookup);
void km_error_group(int begin);

/* operation context and container result of a read-modify-write client */
typedef struct {
    const km_stage_regs *regs;
    const uint8_t *phv;
    const uint8_t *ad;
    uint32_t flen;
    uint64_t ts;
} km_op_ctx;

typedef struct {
    int cont;
    uint32_t value;
} km_result;

void km_sfu_update(const km_op_ctx *ctx, int alu, int prog, int cell, uint32_t *payload, km_result *result);
void km_mtr_update(const km_op_ctx *ctx, uint32_t *payload, km_result *result);
void km_cnt_update(const km_op_ctx *ctx, uint32_t *payload);

/* read-modify-write units and activity */
int km_role_unit(const km_stage_regs *regs, int role, int nth);
int km_rmw_fetch(int stage, int unit, int address, uint32_t *word);
void km_pwr_add(int stage, int counter, uint32_t amount);
void km_pwr_mark_open(int stage, int counter);
void km_apply_command(uint32_t cmd, const uint32_t *data);
void km_ordered_flush(void);
void km_tern_lookup(int stage, const km_stage_regs *regs, const uint8_t *tkey, const uint8_t *xkey, int *hit,
                    uint32_t *instr, uint64_t *ext);

void km_pass_view(const km_program *bank, int pass, km_program *view);

/* containers */
int km_cont_width(int cont);
uint32_t km_cont_get(const uint8_t *phv, int cont);
void km_cont_set(uint8_t *phv, int cont, uint32_t value);

#endif
