#include <string.h>

#include "kmap_model.h"
#include "km_state.h"

#define KM_OKAY 0
#define KM_SLVERR 2

km_state km;
int km_stages = KM_STAGES;

void km_reset(void)
{
    int bank;
    int s;

    memset(&km, 0, sizeof(km));
    for (bank = 0; bank < 2; bank++)
        for (s = 0; s < KM_STAGES; s++) {
            km.bank[bank].stg[s].seq_ctrl = 1;
            km.bank[bank].egress.seq[s].seq_ctrl = 1;
        }
    km.arb = KM_ARB_RESET;
    km.sweep_done = 1;
}

void km_init(int stages)
{
    km_stages = (stages >= 1 && stages <= KM_STAGES) ? stages : KM_STAGES;
    km_reset();
}

void km_set_sweep_done(int done)
{
    km.sweep_done = done != 0;
}

int km_status_epoch(void)
{
    return km.epoch;
}

int km_commit_busy(void)
{
    return km.commit_busy;
}

int km_flip_pending(void)
{
    return km.flip_pending;
}

int km_irq(void)
{
    return (km.irq_status & km.irq_enable) != 0;
}

int km_roles_differ(void)
{
    int s;

    for (s = 0; s < KM_STAGES; s++)
        if (km.bank[0].stg[s].roles != km.bank[1].stg[s].roles)
            return 1;
    return 0;
}

int km_pace_slot(int win_len)
{
    return km_pace_slot_pass(win_len, 0);
}

int km_pace_slot_pass(int win_len, int pass)
{
    uint32_t pace = pass ? km.bank[km.epoch].egress.pace : km.bank[km.epoch].prs.pace;
    int growth = (int)(pace & 0xFF);
    int parse = (int)((pace >> 8) & 0xFF);
    int len = win_len < parse ? win_len : parse;

    return len + growth > KM_WIN_BYTES;
}

int km_last_errors(unsigned int *log_words, int max_words)
{
    int i;

    for (i = 0; i < km.last_err_count && i < max_words; i++)
        log_words[i] = km.last_err[i];
    return km.last_err_count;
}

void km_mem_peek(int stage, int unit, int index, unsigned int *word)
{
    memcpy(word, km.mem[stage & 7][unit & 7][index & 511], KM_MU_WORDS * sizeof(uint32_t));
}

void km_instr_peek(int stage, int bank, int index, unsigned int *word)
{
    memcpy(word, km.imem[stage & 7][(bank & 1) * KM_INSTRS + (index & 31)], KM_IMEM_WORDS * sizeof(uint32_t));
}

/* errors */

static uint32_t km_saturate_inc(uint32_t count)
{
    return count == 0xFFFFFFFFu ? count : count + 1;
}

/* a lookup's double-bit errors count once */
static int km_group_active;
static int km_group_counted;

void km_error_group(int begin)
{
    km_group_active = begin;
    km_group_counted = 0;
}

void km_count_error_as(int kind, int stage, int memory, int address, int new_lookup)
{
    uint32_t log = 1u | ((uint32_t)stage << 2) | ((uint32_t)memory << 5) | ((uint32_t)address << 9);

    if (kind == 1) {
        km.err_sbe = km_saturate_inc(km.err_sbe);
        km.irq_status |= KM_IRQ_SBE;
        return;
    }
    /* every counted lookup after the logged one overflows, also within a group */
    if (new_lookup) {
        km.err_dbe = km_saturate_inc(km.err_dbe);
        if (km.err_log & 1u)
            km.err_log |= 2u;
    }
    km.irq_status |= KM_IRQ_DBE;
    if (!(km.err_log & 1u))
        km.err_log = log;
    if (km.collect_errors && km.last_err_count < 64)
        km.last_err[km.last_err_count++] = log;
}

void km_count_error(int kind, int stage, int memory, int address)
{
    int new_lookup = !km_group_active || !km_group_counted;

    if (kind == 2)
        km_group_counted = 1;
    km_count_error_as(kind, stage, memory, address, new_lookup);
}

static void km_refuse(uint32_t status_bit)
{
    km.sticky |= status_bit;
    km.irq_status |= KM_IRQ_REFUSED;
}

/* program register decode, returns the register and its writable bits */

static uint32_t *km_prs_reg(km_prs_regs *regs, int offset, uint32_t *mask)
{
    if (offset == 0x000) {
        *mask = 0x000FFFFFu;
        return &regs->start;
    }
    if (offset == 0x004) {
        *mask = 0x0000FFFFu;
        return &regs->pace;
    }
    if (offset == 0x008) {
        *mask = 0xFFFFFFFFu;
        return &regs->ipv4;
    }
    if (offset >= 0x040 && offset <= 0x05C) {
        *mask = 0x7F7F7F7Fu;
        return &regs->hlen[(offset - 0x040) >> 2];
    }
    if (offset >= 0x100 && offset <= 0x27C) {
        *mask = 0x00007F7Fu;
        return &regs->fmap[(offset - 0x100) >> 2];
    }
    return NULL;
}

static uint32_t *km_dep_reg(km_dep_regs *regs, int offset, uint32_t *mask)
{
    if (offset == 0x000) {
        *mask = 0x1u;
        return &regs->ctrl;
    }
    if (offset >= 0x040 && offset <= 0x05C) {
        *mask = 0x9F9F9F9Fu;
        return &regs->order[(offset - 0x040) >> 2];
    }
    if (offset >= 0x080 && offset <= 0x080 + 4 * (KM_DSC_SELECTS - 1)) {
        *mask = 0x9Fu;
        return &regs->dsc[(offset - 0x080) >> 2];
    }
    return NULL;
}

static uint32_t *km_stage_reg(km_stage_regs *regs, int offset, uint32_t *mask)
{
    *mask = 0xFFFFFFFFu;
    if (offset <= 0x00C)
        return &regs->xlane[offset >> 2];
    if (offset >= 0x010 && offset <= 0x018) {
        if (offset == 0x018)
            *mask = 0xFFFFu;
        return &regs->tlane[(offset - 0x010) >> 2];
    }
    switch (offset) {
    case 0x020:
        *mask = 0x3u;
        return &regs->hash[0];
    case 0x024:
        return &regs->seed[0];
    case 0x028:
        *mask = 0x3u;
        return &regs->hash[1];
    case 0x02C:
        return &regs->seed[1];
    case 0x100:
        *mask = 0xFu;
        return &regs->seq_ctrl;
    case 0x104:
        *mask = 0xF7Fu;
        return &regs->gw_mode;
    case 0x108:
        *mask = 0x37Fu;
        return &regs->gw_sel[0];
    case 0x10C:
        return &regs->gw_mask[0];
    case 0x110:
        return &regs->gw_const[0];
    case 0x114:
        *mask = 0x37Fu;
        return &regs->gw_sel[1];
    case 0x118:
        return &regs->gw_mask[1];
    case 0x11C:
        return &regs->gw_const[1];
    case 0x120:
        *mask = 0x3FFFFFu;
        return &regs->def_ctl;
    case 0x124:
        *mask = 0x7F7F7F7Fu;
        return &regs->seq_idx;
    case 0x128:
        *mask = 0x7Fu;
        return &regs->seq_sel;
    case 0x400:
        *mask = 0x1u;
        return &regs->tc_ctrl;
    case 0x680:
        *mask = 0x7F7Fu;
        return &regs->mtr_ctl;
    case 0x200:
        return &regs->roles;
    case 0x204:
        *mask = 0x1Fu;
        return &regs->em_ctrl;
    default:
        break;
    }
    if (offset >= 0x140 && offset <= 0x17C)
        return &regs->def_instr[(offset - 0x140) >> 2];
    if (offset >= 0x180 && offset <= 0x18C)
        return &regs->def_ad[(offset - 0x180) >> 2];
    if (offset >= 0x300 && offset <= 0x37C) {
        *mask = 0x3FFFFFu;
        return &regs->act_ctl[(offset - 0x300) >> 2];
    }
    if (offset >= 0x500 && offset < 0x580) {
        int alu = (offset - 0x500) >> 6;
        int prog = (offset >> 4) & 3;
        switch (offset & 0xF) {
        case 0x0:
            *mask = 0x7FFFFFFFu;
            return &regs->sfu_pctl[alu][prog];
        case 0x4:
            *mask = 0x1F1F1F1Fu;
            return &regs->sfu_pexp[alu][prog];
        case 0x8:
            return &regs->sfu_pk[alu][prog];
        default:
            return NULL;
        }
    }
    if (offset >= 0x600 && offset < 0x680) {
        int prof = (offset - 0x600) >> 4;
        switch (offset & 0xF) {
        case 0x0:
            *mask = 0x031F0FFFu;
            return &regs->mtr_cir[prof];
        case 0x4:
            *mask = 0x00000FFFu;
            return &regs->mtr_pir[prof];
        case 0x8:
            *mask = 0xFFFFFFu;
            return &regs->mtr_cbs[prof];
        default:
            *mask = 0xFFFFFFu;
            return &regs->mtr_pbs[prof];
        }
    }
    return NULL;
}

/* egress copy of a stage's sequencer register, NULL outside the block */
static uint32_t *km_seq_copy(km_seq_regs *seq, int offset)
{
    switch (offset) {
    case 0x100:
        return &seq->seq_ctrl;
    case 0x104:
        return &seq->gw_mode;
    case 0x108:
        return &seq->gw_sel[0];
    case 0x10C:
        return &seq->gw_mask[0];
    case 0x110:
        return &seq->gw_const[0];
    case 0x114:
        return &seq->gw_sel[1];
    case 0x118:
        return &seq->gw_mask[1];
    case 0x11C:
        return &seq->gw_const[1];
    case 0x120:
        return &seq->def_ctl;
    case 0x124:
        return &seq->seq_idx;
    case 0x128:
        return &seq->seq_sel;
    default:
        break;
    }
    if (offset >= 0x140 && offset <= 0x17C)
        return &seq->def_instr[(offset - 0x140) >> 2];
    if (offset >= 0x180 && offset <= 0x18C)
        return &seq->def_ad[(offset - 0x180) >> 2];
    return NULL;
}

/* program register of a bank at a byte address, NULL when unmapped */
static uint32_t *km_program_reg(int addr, int bank, uint32_t *mask)
{
    int offset = addr & 0x7FF;
    km_program *prog = &km.bank[bank];
    int egress = km.pass_select & 1u;
    uint32_t *reg;

    if (addr >= 0x1000 && addr < 0x2000) {
        reg = km_prs_reg(&prog->prs, offset, mask);
        if (reg && egress && offset == 0x000)
            return &prog->egress.start;
        if (reg && egress && offset == 0x004)
            return &prog->egress.pace;
        return reg;
    }
    if (addr >= 0x2000 && addr < 0x3000) {
        reg = km_dep_reg(&prog->dep, offset, mask);
        if (reg && egress && offset >= 0x080 && offset <= 0x080 + 4 * (KM_DSC_SELECTS - 1))
            return &prog->egress.dsc[(offset - 0x080) >> 2];
        return reg;
    }
    if (addr >= 0x4000 && addr < 0x4000 + 0x1000 * km_stages) {
        int s = (addr - 0x4000) >> 12;
        reg = km_stage_reg(&prog->stg[s], offset, mask);
        if (reg && egress && km_seq_copy(&prog->egress.seq[s], offset))
            return km_seq_copy(&prog->egress.seq[s], offset);
        return reg;
    }
    return NULL;
}

/* the program a header of a pass runs: the shared registers and its pass's copy */
void km_pass_view(const km_program *bank, int pass, km_program *view)
{
    const km_pass_regs *copy = &bank->egress;
    int s;

    *view = *bank;
    if (!pass)
        return;
    view->prs.start = copy->start;
    view->prs.pace = copy->pace;
    memcpy(view->dep.dsc, copy->dsc, sizeof(view->dep.dsc));
    for (s = 0; s < KM_STAGES; s++) {
        const km_seq_regs *seq = &copy->seq[s];
        km_stage_regs *sr = &view->stg[s];

        sr->seq_ctrl = seq->seq_ctrl;
        sr->gw_mode = seq->gw_mode;
        memcpy(sr->gw_sel, seq->gw_sel, sizeof(sr->gw_sel));
        memcpy(sr->gw_mask, seq->gw_mask, sizeof(sr->gw_mask));
        memcpy(sr->gw_const, seq->gw_const, sizeof(sr->gw_const));
        sr->def_ctl = seq->def_ctl;
        sr->seq_idx = seq->seq_idx;
        sr->seq_sel = seq->seq_sel;
        memcpy(sr->def_instr, seq->def_instr, sizeof(sr->def_instr));
        memcpy(sr->def_ad, seq->def_ad, sizeof(sr->def_ad));
    }
}

/* activity counters, offset within the stage region or -1 */

static int km_pwr_offset(int addr)
{
    int offset = addr & 0x7FF;

    if (addr < 0x4000 || addr >= 0x4000 + 0x1000 * KM_STAGES)
        return -1;
    if ((offset >= 0x700 && offset <= 0x710) || (offset >= 0x720 && offset <= 0x73C))
        return offset;
    return -1;
}

static void km_pwr_clear(int stage, int offset)
{
    int counter = (offset - 0x700) >> 2;

    if (counter >= KM_PWR_COUNTS)
        return;
    km.pwr[stage][counter] = 0;
    km.pwr_open[stage][counter] = counter == KM_PWR_MEMEN && !km.sweep_done;
}

/* indirect commands */

static void km_staging_bits(uint32_t *dest, int nbits)
{
    int words = (nbits + 31) / 32;
    int i;

    memset(dest, 0, (size_t)words * sizeof(uint32_t));
    for (i = 0; i < words; i++)
        dest[i] = km.staging[i];
    if (nbits & 31)
        dest[words - 1] &= (1u << (nbits & 31)) - 1;
}

/* register, meter and counter units are reached only by the ordered targets */
static int km_rmw_role(int stage, int unit)
{
    int role = (int)((km.bank[km.epoch].stg[stage].roles >> (4 * unit)) & 0xFu);

    return role >= KM_ROLE_REG0 && role <= KM_ROLE_COUNT;
}

static void km_cmd_mem(int op, int stage, int unit, int index)
{
    uint32_t *stored = km.mem[stage][unit][index];
    uint32_t data[KM_MU_WORDS];
    int result;

    switch (op) {
    case 0:
        result = km_decode_mem(stored, data);
        memset(km.rdata, 0, sizeof(km.rdata));
        memcpy(km.rdata, data, sizeof(data));
        if (result) {
            km.sticky |= result == 1 ? KM_ST_CMD_SBE : KM_ST_CMD_DBE;
            km_count_error(result, stage, unit, index);
        }
        break;
    case 1:
        km_staging_bits(data, KM_MU_DATA_BITS);
        km_encode_mem(data, stored);
        break;
    case 2:
        memset(km.rdata, 0, sizeof(km.rdata));
        memcpy(km.rdata, stored, KM_MU_WORDS * sizeof(uint32_t));
        break;
    default:
        km_staging_bits(stored, KM_MU_BITS);
        break;
    }
}

static void km_cmd_instr(int op, int view, int stage, int index)
{
    int bank = view ? km.epoch : !km.epoch;
    int address = bank * KM_INSTRS + index;
    uint32_t *stored = km.imem[stage][address];
    uint32_t data[KM_IMEM_WORDS];
    int result;

    switch (op) {
    case 0:
        result = km_decode_imem(stored, data);
        memset(km.rdata, 0, sizeof(km.rdata));
        memcpy(km.rdata, data, 16 * sizeof(uint32_t));
        if (result) {
            km.sticky |= result == 1 ? KM_ST_CMD_SBE : KM_ST_CMD_DBE;
            km_count_error(result, stage, KM_MEM_IMEM, address);
        }
        break;
    case 1:
        km_staging_bits(data, KM_INS_BITS);
        km_encode_imem(data, stored);
        break;
    case 2:
        memset(km.rdata, 0, sizeof(km.rdata));
        memcpy(km.rdata, stored, KM_IMEM_WORDS * sizeof(uint32_t));
        break;
    default:
        km_staging_bits(stored, KM_IMEM_BITS);
        break;
    }
}

static void km_cmd_parser(int op, int view, int step, int index)
{
    int bank = view ? km.epoch : !km.epoch;
    km_pentry *entry = &km.bank[bank].pent[step][index];

    if (op == 1 || op == 3) {
        entry->vstate = km.staging[0] & 0xFFu;
        entry->vla = km.staging[1];
        entry->mstate = km.staging[2] & 0xFFu;
        entry->mla = km.staging[3];
        entry->result = km.staging[4] & 0xFFFFFFu;
        return;
    }
    memset(km.rdata, 0, sizeof(km.rdata));
    km.rdata[0] = entry->vstate;
    km.rdata[1] = entry->vla;
    km.rdata[2] = entry->mstate;
    km.rdata[3] = entry->mla;
    km.rdata[4] = entry->result;
}

static int km_command(uint32_t value)
{
    int target = (int)(value & 7u);
    int op = (int)((value >> 3) & 3u);
    int view = (int)((value >> 5) & 1u);
    int stage = (int)((value >> 6) & 7u);
    int unit = (int)((value >> 9) & 7u);
    int index = (int)((value >> 12) & 0xFFFu);
    int writes = op == 1 || op == 3;
    int legal;

    switch (target) {
    case 0:
        index &= KM_MU_DEPTH - 1;
        legal = 1;
        break;
    case 1:
        index &= KM_INSTRS - 1;
        legal = !(view && writes);
        break;
    case 3:
        index &= KM_PENTS - 1;
        legal = !(view && writes);
        break;
    case 7:
        legal = 0;
        break;
    default:
        legal = 1;
        break;
    }
    if (target != 3 && stage >= km_stages)
        legal = 0;
    if (km.commit_busy || !km.sweep_done || km.ordered_pending || !legal) {
        km_refuse(KM_ST_CMD_REFUSED);
        return KM_SLVERR;
    }

    km.cmd = value & 0xFFFFFFu;
    km.sticky &= ~(KM_ST_CMD_SBE | KM_ST_CMD_DBE);

    /* ordered targets complete in km_ordered_apply */
    if (target == KM_TGT_TERN || target >= KM_TGT_REG) {
        km.ordered_pending = 1;
        km.ordered_cmd = km.cmd;
        memcpy(km.ordered_data, km.staging, sizeof(km.ordered_data));
        return KM_OKAY;
    }

    if (target == KM_TGT_MEM && km_rmw_role(stage, unit)) {
        if (op == 0 || op == 2)
            memset(km.rdata, 0, sizeof(km.rdata));
    } else if (target == KM_TGT_MEM) {
        km_pwr_add(stage, KM_PWR_MEMEN, 1);
        km_cmd_mem(op, stage, unit, index);
    } else if (target == KM_TGT_INSTR) {
        km_pwr_add(stage, KM_PWR_MEMEN, 1);
        km_cmd_instr(op, view, stage, index);
    } else {
        km_cmd_parser(op, view, unit, index);
    }
    km.sticky |= KM_ST_CMD_DONE;
    km.irq_status |= KM_IRQ_CMD;
    return KM_OKAY;
}

/* commit */

void km_commit_flip(void)
{
    if (!km.flip_pending)
        return;
    km_ordered_flush();
    km.epoch ^= 1;
    km.flip_pending = 0;
}

void km_commit_done(void)
{
    int s;
    int i;
    int active;

    km_commit_flip();
    if (!km.commit_busy)
        return;
    active = km.epoch;
    km.bank[!active] = km.bank[active];
    for (s = 0; s < KM_STAGES; s++)
        km_pwr_add(s, KM_PWR_MEMEN, 2 * KM_INSTRS);

    /* copied raw, so a planted error survives the copy */
    for (s = 0; s < KM_STAGES; s++)
        for (i = 0; i < KM_INSTRS; i++)
            memcpy(km.imem[s][(!active) * KM_INSTRS + i], km.imem[s][active * KM_INSTRS + i],
                   KM_IMEM_WORDS * sizeof(uint32_t));
    km.commit_busy = 0;
    km.irq_status |= KM_IRQ_COMMIT;
}

/* bus */

static uint32_t km_status(void)
{
    uint32_t status = km.sticky;

    if (km.sweep_done)
        status |= KM_ST_SWEEP_DONE;
    if (km.commit_busy)
        status |= KM_ST_COMMIT_BUSY;
    if (km.epoch)
        status |= KM_ST_EPOCH;
    if (km.ordered_pending)
        status |= KM_ST_CMD_BUSY;
    return status;
}

static int km_global_write(int addr, uint32_t data)
{
    if (addr >= 0x040 && addr <= 0x09C) {
        km.staging[(addr - 0x040) >> 2] = data;
        return KM_OKAY;
    }
    switch (addr) {
    case 0x008:
        km.sticky &= ~(data & KM_ST_STICKY);
        return KM_OKAY;
    case 0x00C:
        if (km.commit_busy) {
            km_refuse(KM_ST_COMMIT_REFUSED);
            return KM_SLVERR;
        }
        if (data & 1u) {
            km.commit_busy = 1;
            km.flip_pending = 1;
        }
        return KM_OKAY;
    case 0x010:
        return km_command(data);
    case 0x018:
        km.pass_select = data & 1u;
        return KM_OKAY;
    case 0x01C:
        km.arb = data & KM_ARB_MASK;
        return KM_OKAY;
    case 0x200:
        km.err_sbe = 0;
        return KM_OKAY;
    case 0x204:
        km.err_dbe = 0;
        return KM_OKAY;
    case 0x208:
        km.err_log = 0;
        return KM_OKAY;
    case 0x210:
        km.irq_status &= ~(data & KM_IRQ_ALL);
        return KM_OKAY;
    case 0x214:
        km.irq_enable = data & KM_IRQ_ALL;
        return KM_OKAY;
    default:
        break;
    }
    return KM_SLVERR;
}

static int km_global_read(int addr, uint32_t *data)
{
    *data = 0;
    if (addr >= 0x040 && addr <= 0x09C) {
        *data = km.staging[(addr - 0x040) >> 2];
        return KM_OKAY;
    }
    if (addr >= 0x0C0 && addr <= 0x11C) {
        *data = km.rdata[(addr - 0x0C0) >> 2];
        return KM_OKAY;
    }
    switch (addr) {
    case 0x000:
        *data = 0x4B4D4150u;
        break;
    case 0x004:
        *data = 0x00010100u;
        break;
    case 0x008:
        *data = km_status();
        break;
    case 0x00C:
        break;
    case 0x010:
        *data = km.cmd;
        break;
    case 0x018:
        *data = km.pass_select;
        break;
    case 0x01C:
        *data = km.arb;
        break;
    case 0x200:
        *data = km.err_sbe;
        break;
    case 0x204:
        *data = km.err_dbe;
        break;
    case 0x208:
        *data = km.err_log;
        break;
    case 0x210:
        *data = km.irq_status;
        break;
    case 0x214:
        *data = km.irq_enable;
        break;
    case 0x220:
        *data = km.pkt_in;
        break;
    case 0x224:
        *data = km.pkt_out;
        break;
    case 0x228:
        *data = km.pkt_drop;
        break;
    case 0x22C:
        *data = km.pkt_egr;
        break;
    default:
        return KM_SLVERR;
    }
    return KM_OKAY;
}

int km_axil_write(int addr, int data)
{
    uint32_t *reg;
    uint32_t mask;

    addr &= 0xFFFC;
    if (addr < 0x1000)
        return km_global_write(addr, (uint32_t)data);

    if (km_pwr_offset(addr) >= 0) {
        if (addr & 0x800)
            return KM_SLVERR;
        if (km.commit_busy) {
            km_refuse(KM_ST_WRITE_REFUSED);
            return KM_SLVERR;
        }
        km_pwr_clear((addr - 0x4000) >> 12, km_pwr_offset(addr));
        return KM_OKAY;
    }

    reg = km_program_reg(addr, !km.epoch, &mask);
    if (!reg || (addr & 0x800))
        return KM_SLVERR;
    if (km.commit_busy) {
        km_refuse(KM_ST_WRITE_REFUSED);
        return KM_SLVERR;
    }
    *reg = (uint32_t)data & mask;
    return KM_OKAY;
}

int km_axil_read(int addr, int *data)
{
    uint32_t *reg;
    uint32_t mask;
    uint32_t value = 0;
    int resp;

    addr &= 0xFFFC;
    if (addr < 0x1000) {
        resp = km_global_read(addr, &value);
        *data = (int)value;
        return resp;
    }

    if (km_pwr_offset(addr) >= 0) {
        int counter = (km_pwr_offset(addr) - 0x700) >> 2;
        *data = 0;
        if (counter >= KM_PWR_COUNTS)
            return KM_RESP_UNPREDICTED;
        *data = (int)km.pwr[(addr - 0x4000) >> 12][counter];
        return KM_OKAY;
    }

    reg = km_program_reg(addr, (addr & 0x800) ? km.epoch : !km.epoch, &mask);
    if (!reg) {
        *data = 0;
        return KM_SLVERR;
    }
    *data = (int)*reg;
    return KM_OKAY;
}
