#include <string.h>

#include "kmap_model.h"
#include "km_state.h"

int km_role_unit(const km_stage_regs *regs, int role, int nth)
{
    int unit;

    for (unit = 0; unit < KM_UNITS; unit++) {
        if ((int)((regs->roles >> (4 * unit)) & 0xFu) != role)
            continue;
        if (nth-- == 0)
            return unit;
    }
    return -1;
}

/* the word an operation works on */

void km_set_cycle(long long cycle)
{
    km.timed = 1;
    km.now = cycle;
}

int km_rmw_fetch(int stage, int unit, int address, uint32_t *word)
{
    const uint32_t *stored = km.mem[stage][unit][address];
    long long since = km.now - km.raw_at[stage][unit][address];

    if (km.timed && km.raw_open[stage][unit][address] && since > 0 && since <= 4) {
        memcpy(word, stored, KM_MU_WORDS * sizeof(uint32_t));
        word[KM_MU_WORDS - 1] &= (1u << (KM_MU_DATA_BITS % 32)) - 1;
        return 0;
    }
    return km_decode_mem(stored, word);
}

/* activity */

void km_pwr_add(int stage, int counter, uint32_t amount)
{
    uint32_t *count = &km.pwr[stage][counter];

    *count = *count > 0xFFFFFFFFu - amount ? 0xFFFFFFFFu : *count + amount;
}

void km_pwr_mark_open(int stage, int counter)
{
    km.pwr_open[stage][counter] = 1;
}

int km_pwr_exact(int stage, int offset)
{
    int counter = ((offset & 0x7FF) - 0x700) >> 2;

    if (stage < 0 || stage >= KM_STAGES || (offset & 3) || counter < 0 || counter >= KM_PWR_COUNTS)
        return 0;
    if (counter == KM_PWR_MEMEN && !km.sweep_done)
        return 0;
    return !km.pwr_open[stage][counter];
}

/* ternary entries */

static void km_bits_get(const uint32_t *from, int lo, int width, uint32_t *to)
{
    int i;

    memset(to, 0, (size_t)((width + 31) / 32) * sizeof(uint32_t));
    for (i = 0; i < width; i++)
        km_set_bit(to, i, km_bit(from, lo + i));
}

static void km_bits_put(uint32_t *to, int lo, int width, const uint32_t *from)
{
    int i;

    for (i = 0; i < width; i++)
        km_set_bit(to, lo + i, km_bit(from, i));
}

static int km_tern_chained(int stage)
{
    return (int)(km.bank[km.epoch].stg[stage].tc_ctrl & 1u);
}

static void km_tern_write(int stage, int index, const uint32_t *data)
{
    km_tentry low;
    int chained = km_tern_chained(stage);

    memset(&low, 0, sizeof(low));
    km_bits_get(data, 0, 80, low.value);
    km_bits_get(data, 80, 80, low.mask);
    low.valid = km_bit(data, 320);
    low.instr = km_field(data, 321, 5);
    low.ext = (uint64_t)km_field(data, 326, 32) | ((uint64_t)km_field(data, 358, 16) << 32);

    if (!chained) {
        index &= 2 * KM_TC_DEPTH - 1;
        km.tern[stage][index / KM_TC_DEPTH][index % KM_TC_DEPTH] = low;
        return;
    }

    /* both halves carry the valid bit and the result */
    index &= KM_TC_DEPTH - 1;
    km.tern[stage][0][index] = low;
    km.tern[stage][1][index] = low;
    km_bits_get(data, 160, 80, km.tern[stage][1][index].value);
    km_bits_get(data, 240, 80, km.tern[stage][1][index].mask);
}

static void km_tern_read(int stage, int index, uint32_t *words)
{
    const km_tentry *low;
    int chained = km_tern_chained(stage);
    uint32_t ext[2];
    uint32_t instr;

    memset(words, 0, 12 * sizeof(uint32_t));
    if (chained) {
        index &= KM_TC_DEPTH - 1;
        low = &km.tern[stage][0][index];
        km_bits_put(words, 160, 80, km.tern[stage][1][index].value);
        km_bits_put(words, 240, 80, km.tern[stage][1][index].mask);
    } else {
        index &= 2 * KM_TC_DEPTH - 1;
        low = &km.tern[stage][index / KM_TC_DEPTH][index % KM_TC_DEPTH];
    }
    km_bits_put(words, 0, 80, low->value);
    km_bits_put(words, 80, 80, low->mask);
    km_set_bit(words, 320, low->valid);
    instr = low->instr;
    km_bits_put(words, 321, 5, &instr);
    ext[0] = (uint32_t)low->ext;
    ext[1] = (uint32_t)(low->ext >> 32);
    km_bits_put(words, 326, 48, ext);
}

static int km_tern_match(const km_tentry *entry, const uint8_t *key)
{
    uint32_t packed[3] = {0, 0, 0};
    int i;

    for (i = 0; i < KM_TKEY_BYTES; i++)
        packed[i >> 2] |= (uint32_t)key[i] << (8 * (i & 3));
    for (i = 0; i < 3; i++)
        if ((packed[i] ^ entry->value[i]) & entry->mask[i])
            return 0;
    return 1;
}

void km_tern_lookup(int stage, const km_stage_regs *regs, const uint8_t *tkey, const uint8_t *xkey, int *hit,
                    uint32_t *instr, uint64_t *ext)
{
    const km_tentry *winner = NULL;
    int e;

    if (regs->tc_ctrl & 1u) {
        for (e = 0; e < KM_TC_DEPTH && !winner; e++) {
            const km_tentry *low = &km.tern[stage][0][e];
            if (low->valid && km_tern_match(low, tkey) && km_tern_match(&km.tern[stage][1][e], xkey))
                winner = low;
        }
    } else {
        for (e = 0; e < 2 * KM_TC_DEPTH && !winner; e++) {
            const km_tentry *entry = &km.tern[stage][e / KM_TC_DEPTH][e % KM_TC_DEPTH];
            if (entry->valid && km_tern_match(entry, tkey))
                winner = entry;
        }
    }
    *hit = winner != NULL;
    *instr = winner ? winner->instr : 0;
    *ext = winner ? winner->ext : 0;
}

/* register, meter and counter commands */

typedef struct {
    int target;
    int op;
    int view;
    int stage;
    int unit;
    int cell;
    int address;
    int read;
    int write;
} km_rmw_cmd;

static void km_rmw_decode(uint32_t cmd, km_rmw_cmd *rc)
{
    const km_stage_regs *regs;
    int role;
    int index = (int)((cmd >> 12) & 0xFFFu);

    rc->target = (int)(cmd & 7u);
    rc->op = (int)((cmd >> 3) & 3u);
    rc->view = (int)((cmd >> 5) & 1u);
    rc->stage = (int)((cmd >> 6) & 7u);
    regs = &km.bank[km.epoch].stg[rc->stage];
    rc->cell = index & 0x7FF;
    if (rc->target == KM_TGT_REG) {
        role = KM_ROLE_REG0 + (int)((cmd >> 9) & 1u);
        rc->address = rc->cell >> 2;
    } else {
        role = rc->target == KM_TGT_METER ? KM_ROLE_METER : KM_ROLE_COUNT;
        rc->address = index & 0x1FF;
    }
    rc->unit = rc->target == KM_TGT_TERN ? -1 : km_role_unit(regs, role, 0);
    rc->read = rc->unit >= 0;
    rc->write = rc->unit >= 0 &&
                (rc->op == 1 || rc->op == 3 || (rc->target == KM_TGT_COUNT && rc->op == 0 && rc->view));
}

static void km_cmd_rmw(const km_rmw_cmd *rc, const uint32_t *data)
{
    uint32_t *stored;
    uint32_t word[KM_MU_WORDS];
    int check;

    if (rc->op == 0 || rc->op == 2)
        memset(km.rdata, 0, sizeof(km.rdata));
    if (rc->unit < 0) {
        km_pwr_mark_open(rc->stage, KM_PWR_RMW);
        return;
    }
    km_pwr_add(rc->stage, KM_PWR_RMW, 1);
    km_pwr_add(rc->stage, KM_PWR_MEMEN, (uint32_t)(rc->read + rc->write));
    stored = km.mem[rc->stage][rc->unit][rc->address];

    /* raw access */
    if (rc->op == 2) {
        memcpy(km.rdata, stored, KM_MU_WORDS * sizeof(uint32_t));
        return;
    }
    if (rc->op == 3) {
        memcpy(stored, data, KM_MU_WORDS * sizeof(uint32_t));
        km.raw_at[rc->stage][rc->unit][rc->address] = km.now;
        km.raw_open[rc->stage][rc->unit][rc->address] = (uint8_t)km.timed;
        return;
    }

    /* checked access, a double-bit error reads as a zero word */
    check = km_rmw_fetch(rc->stage, rc->unit, rc->address, word);
    if (check) {
        km.sticky |= check == 1 ? KM_ST_CMD_SBE : KM_ST_CMD_DBE;
        km_count_error(check, rc->stage, rc->unit, rc->address);
    }
    if (check == 2)
        memset(word, 0, sizeof(word));

    if (rc->op == 0) {
        if (rc->target == KM_TGT_REG)
            km.rdata[0] = word[rc->cell & 3];
        else
            memcpy(km.rdata, word, 4 * sizeof(uint32_t));
        if (!rc->write)
            return;
        memset(word, 0, 4 * sizeof(uint32_t));
    } else if (rc->target == KM_TGT_REG) {
        word[rc->cell & 3] = data[0];
    } else {
        memcpy(word, data, 4 * sizeof(uint32_t));
    }
    km_encode_mem(word, stored);
}

/* queue of one, since a command is refused while another is busy */

int km_ordered_pending(void)
{
    return km.ordered_pending;
}

int km_ordered_apply(void)
{
    uint32_t cmd = km.ordered_cmd;
    int target = (int)(cmd & 7u);
    int op = (int)((cmd >> 3) & 3u);
    int stage = (int)((cmd >> 6) & 7u);
    int index = (int)((cmd >> 12) & 0xFFFu);

    if (!km.ordered_pending)
        return 0;
    km.ordered_pending = 0;

    if (target == KM_TGT_TERN) {
        if (op & 1) {
            km_tern_write(stage, index, km.ordered_data);
        } else {
            memset(km.rdata, 0, sizeof(km.rdata));
            km_tern_read(stage, index, km.rdata);
        }
    } else {
        km_rmw_cmd rc;
        km_rmw_decode(cmd, &rc);
        km_cmd_rmw(&rc, km.ordered_data);
    }
    km.sticky |= KM_ST_CMD_DONE;
    km.irq_status |= KM_IRQ_CMD;
    return 1;
}

void km_ordered_flush(void)
{
    while (km_ordered_apply())
        ;
}

int km_ordered_peek(int *tgt, int *stage, int *unit, int *op)
{
    km_rmw_cmd rc;

    km_rmw_decode(km.ordered_cmd, &rc);
    *tgt = rc.target;
    *stage = rc.stage;
    *unit = rc.unit;
    *op = rc.op;
    return km.ordered_pending;
}

void km_ordered_enables(int *stage, int *unit, int *read, int *write)
{
    km_rmw_cmd rc;

    km_rmw_decode(km.ordered_cmd, &rc);
    *stage = rc.stage;
    *unit = km.ordered_pending ? rc.unit : -1;
    *read = km.ordered_pending && rc.read;
    *write = km.ordered_pending && rc.write;
}

/* peeks */

static const uint32_t *km_role_word(int stage, int role, int address)
{
    static const uint32_t zero[KM_MU_WORDS] = {0};
    int unit = km_role_unit(&km.bank[km.epoch].stg[stage & 7], role, 0);

    return unit < 0 ? zero : km.mem[stage & 7][unit][address];
}

unsigned int km_reg_peek(int stage, int alu, int cell)
{
    return km_role_word(stage, KM_ROLE_REG0 + (alu & 1), (cell & 0x7FF) >> 2)[cell & 3];
}

void km_meter_peek(int stage, int index, unsigned int *words)
{
    memcpy(words, km_role_word(stage, KM_ROLE_METER, index & 0x1FF), 4 * sizeof(uint32_t));
}

void km_count_peek(int stage, int index, unsigned int *words)
{
    memcpy(words, km_role_word(stage, KM_ROLE_COUNT, index & 0x1FF), 4 * sizeof(uint32_t));
}

void km_tern_peek(int stage, int entry, unsigned int *words)
{
    km_tern_read(stage & 7, entry, words);
}
