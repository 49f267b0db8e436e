#include <string.h>

#include "kmap_model.h"
#include "km_state.h"

typedef struct {
    const uint8_t *bytes;
    int len;
} km_window;

static uint8_t km_win_byte(const km_window *win, int index)
{
    if (index < 0 || index >= win->len)
        return 0;
    return win->bytes[index];
}

static int km_hlen(const km_prs_regs *prs, int hdr)
{
    return (int)((prs->hlen[hdr >> 2] >> (8 * (hdr & 3))) & 0x7Fu);
}

/* parser */

static void km_run_parser(const km_program *prog, int epoch, const km_window *win, int port, int frame_len,
                          uint64_t ts, int gap, const km_hdr *egress, km_hdr *hdr)
{
    const km_prs_regs *prs = &prog->prs;
    int start[KM_HDRS];
    int found[KM_PSTEPS];
    int found_count = 0;
    uint32_t valid = 0;
    int state = (int)(prs->start & 0xFFu);
    int pos = 0;
    int la = (int)((prs->start >> 8) & 0xFFu);
    int done = 0;
    int reason = 0;
    int step;
    uint8_t meta[KM_MD_BYTES];
    int c;
    int i;

    memset(hdr, 0, sizeof(*hdr));
    hdr->port = (uint32_t)port & 0xFFu;
    hdr->flen = (uint32_t)frame_len & 0xFFFFu;
    hdr->ts = ts;
    hdr->epoch = epoch;
    hdr->ntbl = (int)((prs->start >> 16) & 0xFu);
    if (egress) {
        hdr->pass = 1;
        hdr->eport = egress->eport & 0xFFu;
        hdr->queue = egress->queue & 0xFFu;
        hdr->qdepth = egress->qdepth & 0xFFFFu;
        hdr->qdelay = egress->qdelay;
        hdr->iepoch = egress->iepoch & 1;
        hdr->bridge = egress->bridge;
    }

    /* parse steps */
    if (gap)
        reason = KM_RSN_GAP;
    for (step = 0; step < KM_PSTEPS && !gap && !done && !reason; step++) {
        uint32_t look = 0;
        const km_pentry *win_entry = NULL;
        uint32_t result;
        int entry;

        for (i = 0; i < 4; i++)
            look = (look << 8) | km_win_byte(win, pos + la + i);
        for (entry = 0; entry < KM_PENTS; entry++) {
            const km_pentry *pe = &prog->pent[step][entry];
            if (!((pe->result >> 15) & 1u))
                continue;
            if (((((uint32_t)state ^ pe->vstate) & pe->mstate) & 0xFFu) == 0 && ((look ^ pe->vla) & pe->mla) == 0) {
                win_entry = pe;
                break;
            }
        }
        if (!win_entry) {
            reason = KM_RSN_NOMATCH;
            break;
        }
        result = win_entry->result;

        if ((result >> 13) & 1u) {
            int number = (int)((result >> 8) & 0x1Fu);
            int end = pos + km_hlen(prs, number);
            if (end > (int)hdr->flen) {
                reason = KM_RSN_RUNT;
                break;
            }
            if (end > KM_WIN_BYTES) {
                reason = KM_RSN_DEPTH;
                break;
            }
            start[number] = pos;
            valid |= 1u << number;
            found[found_count++] = number;
            pos = end;
        }

        state = (int)(result & 0xFFu);
        la = (int)(int8_t)(uint8_t)((result >> 16) & 0xFFu);
        if ((result >> 14) & 1u)
            done = 1;
    }
    if (!done && !reason)
        reason = KM_RSN_DEPTH;

    if (reason) {
        hdr->drop = 1;
        hdr->reason = reason;
        hdr->pend = 0;
        valid = 0;
    } else {
        hdr->pend = pos;
    }
    hdr->hv = valid;

    /* metadata bytes */
    memset(meta, 0, sizeof(meta));
    meta[0] = (uint8_t)hdr->port;
    meta[1] = (uint8_t)(hdr->flen >> 8);
    meta[2] = (uint8_t)hdr->flen;
    for (i = 0; i < 8; i++)
        meta[3 + i] = (uint8_t)(ts >> (56 - 8 * i));
    meta[11] = (uint8_t)hdr->eport;
    meta[12] = (uint8_t)hdr->queue;
    meta[13] = (uint8_t)(hdr->qdepth >> 8);
    meta[14] = (uint8_t)hdr->qdepth;
    for (i = 0; i < 4; i++) {
        meta[15 + i] = (uint8_t)(hdr->qdelay >> (24 - 8 * i));
        meta[19 + i] = (uint8_t)(hdr->bridge >> (24 - 8 * i));
    }
    meta[23] = (uint8_t)hdr->iepoch;
    meta[24] = (uint8_t)hdr->pass;

    /* extraction */
    for (c = 0; c < KM_CONTS; c++) {
        uint32_t fm = prs->fmap[c];
        int width = km_cont_width(c);
        int number = (int)((fm >> 2) & 0x1Fu);
        int offset = (int)((fm >> 8) & 0x7Fu);
        uint32_t value = 0;

        if (!(fm & 1u))
            continue;
        if ((fm >> 1) & 1u) {
            for (i = 0; i < width; i++)
                value = (value << 8) | (offset + i < KM_MD_BYTES ? meta[offset + i] : 0);
        } else {
            if (!((valid >> number) & 1u))
                continue;
            for (i = 0; i < width; i++)
                value = (value << 8) | km_win_byte(win, start[number] + offset + i);
        }
        km_cont_set(hdr->phv, c, value);
    }
    if (hdr->drop)
        memset(hdr->phv, 0, sizeof(hdr->phv));

    /* received ipv4 sum, first ipv4 header in parse order */
    for (i = 0; i < found_count && valid; i++) {
        int number = found[i];
        int later = 0;
        int j;

        for (j = i + 1; j < found_count; j++)
            if (found[j] == number)
                later = 1;
        if (later || !((prs->ipv4 >> number) & 1u))
            continue;
        {
            int len = km_hlen(prs, number);
            uint32_t sum = 0;
            int k;
            for (k = 0; 2 * k < len; k++) {
                uint32_t word;
                if (k == 5)
                    continue;
                word = (uint32_t)km_win_byte(win, start[number] + 2 * k) << 8;
                if (2 * k + 1 < len)
                    word |= km_win_byte(win, start[number] + 2 * k + 1);
                sum = km_fold16(sum + word);
            }
            hdr->ipvld = 1;
            hdr->iphdr = number;
            hdr->ipsum = sum;
        }
        break;
    }
}

/* stage */

static int km_gw_condition(const km_stage_regs *sr, const uint8_t *phv, int n)
{
    int cont = (int)(sr->gw_sel[n] & 0x7Fu);
    int op = (int)((sr->gw_sel[n] >> 8) & 3u);
    uint32_t value = (cont < KM_CONTS ? km_cont_get(phv, cont) : 0) & sr->gw_mask[n];
    uint32_t constant = sr->gw_const[n];

    switch (op) {
    case 0:
        return value == constant;
    case 1:
        return value != constant;
    case 2:
        return value < constant;
    default:
        return value >= constant;
    }
}

typedef struct {
    int hash_op;
    uint32_t hash[2];
} km_hash_operands;

static uint32_t km_operand_b(int kind, int b, int width, const uint8_t *in, int class_base,
                             const uint32_t *instr, const uint8_t *ad, const km_hash_operands *hashes)
{
    uint32_t mask = width == 32 ? 0xFFFFFFFFu : ((1u << width) - 1);
    uint32_t value = 0;
    int i;

    switch (kind) {
    case 0:
        return km_cont_get(in, class_base + b);
    case 1:
        for (i = width / 8 - 1; i >= 0; i--)
            value = (value << 8) | (b + i < 16 ? ad[b + i] : 0);
        return value;
    case 2:
        if (hashes->hash_op && ((b >> 1) & 1))
            return hashes->hash[b & 1] & mask;
        return instr[(b & 1) ? 13 : 12] & mask;
    default:
        return (uint32_t)b & mask;
    }
}

static void km_execute(const uint32_t *instr, const uint8_t *ad, const km_hash_operands *hashes, km_hdr *hdr)
{
    uint8_t in[KM_PHV_BYTES];
    int claimed[KM_CONTS];
    int k;

    memcpy(in, hdr->phv, sizeof(in));
    memset(claimed, 0, sizeof(claimed));

    for (k = 0; k < 16; k++) {
        uint32_t slot = km_field(instr, 24 * k, 24);
        int dst = (int)((slot >> 16) & 0x7Fu);
        int opc = (int)((slot >> 12) & 0xFu);
        int a = (int)((slot >> 7) & 0x1Fu);
        int kind = (int)((slot >> 5) & 3u);
        int b = (int)(slot & 0x1Fu);
        int width;
        int class_base;
        uint32_t mask;
        uint32_t va;
        uint32_t vb;
        uint32_t result;

        if (!((slot >> 23) & 1u) || dst >= KM_CONTS || claimed[dst])
            continue;
        claimed[dst] = 1;
        width = 8 * km_cont_width(dst);
        class_base = dst & ~31;
        mask = width == 32 ? 0xFFFFFFFFu : ((1u << width) - 1);
        va = km_cont_get(in, class_base + a);
        vb = km_operand_b(kind, b, width, in, class_base, instr, ad, hashes);
        result = km_cont_get(in, dst);

        switch (opc) {
        case 0:
            result = vb;
            break;
        case 1:
            result = va;
            break;
        case 2:
            result = va + vb;
            break;
        case 3:
            result = va - vb;
            break;
        case 4:
            result = va & vb;
            break;
        case 5:
            result = va | vb;
            break;
        case 6:
            result = va ^ vb;
            break;
        case 7:
            result = vb >= (uint32_t)width ? 0 : va << vb;
            break;
        case 8:
            result = vb >= (uint32_t)width ? 0 : va >> vb;
            break;
        case 9:
            result = va < vb ? va : vb;
            break;
        case 10:
            result = va > vb ? va : vb;
            break;
        case 11:
            if (va != 0)
                result = vb;
            break;
        case 12:
            if (va == 0)
                result = vb;
            break;
        case 13:
            if (vb != 0)
                result = va;
            break;
        case 14:
            if (vb == 0)
                result = va;
            break;
        default:
            break;
        }
        km_cont_set(hdr->phv, dst, result & mask);
    }

    hdr->hv = (hdr->hv & ~instr[15]) | instr[14];
}

static int km_unit_role(const km_stage_regs *sr, int unit)
{
    return (int)((sr->roles >> (4 * unit)) & 0xFu);
}

static int km_gateway(const km_stage_regs *sr, const uint8_t *phv)
{
    switch (sr->gw_mode & 3u) {
    case 0:
        return 1;
    case 1:
        return km_gw_condition(sr, phv, 0);
    case 2:
        return km_gw_condition(sr, phv, 0) && km_gw_condition(sr, phv, 1);
    default:
        return km_gw_condition(sr, phv, 0) || km_gw_condition(sr, phv, 1);
    }
}

static void km_lanes(const uint32_t *lanes, int count, const uint8_t *phv, uint8_t *key)
{
    int i;

    for (i = 0; i < count; i++) {
        int lane = (int)((lanes[i >> 2] >> (8 * (i & 3))) & 0xFFu);
        key[i] = lane < KM_PHV_BYTES ? phv[lane] : 0;
    }
}

typedef struct {
    int hit;
    int dbe;
    uint32_t instr;
    uint64_t ext;
} km_match;

static uint64_t km_entry_ext(const uint32_t *word)
{
    return (uint64_t)km_field(word, 128, 32) | ((uint64_t)km_field(word, 160, 16) << 32);
}

static void km_exact_lookup(int s, const km_stage_regs *sr, const uint8_t *key, uint32_t hash0, uint32_t hash1,
                            km_match *match, uint32_t *enables)
{
    int index[4];
    int serving[4] = {-1, -1, -1, -1};
    int way_hit[4] = {0, 0, 0, 0};
    uint32_t way_word[4][KM_MU_WORDS];
    int key_bytes = (int)(sr->em_ctrl & 0x1Fu);
    int unit;
    int w;
    int i;

    if (key_bytes == 0 || key_bytes > 16)
        key_bytes = 16;
    index[0] = (int)(hash0 & 0x1FFu);
    index[1] = (int)(hash1 & 0x1FFu);
    index[2] = (int)((hash0 >> 16) & 0x1FFu);
    index[3] = (int)((hash1 >> 16) & 0x1FFu);

    for (unit = KM_UNITS - 1; unit >= 0; unit--) {
        int role = km_unit_role(sr, unit);
        if (role >= KM_ROLE_WAY0 && role < KM_ROLE_WAY0 + 4)
            serving[role - KM_ROLE_WAY0] = unit;
    }

    km_error_group(1);
    for (unit = 0; unit < KM_UNITS; unit++) {
        int result;

        for (w = 0; w < 4; w++)
            if (serving[w] == unit)
                break;
        if (w == 4)
            continue;
        *enables |= 1u << unit;
        result = km_decode_mem(km.mem[s][unit][index[w]], way_word[w]);
        if (result)
            km_count_error(result, s, unit, index[w]);
        if (result == 2) {
            match->dbe = 1;
            continue;
        }
        way_hit[w] = km_bit(way_word[w], 176);
        for (i = 0; i < key_bytes; i++)
            if (((way_word[w][i >> 2] >> (8 * (i & 3))) & 0xFFu) != key[i])
                way_hit[w] = 0;
    }
    km_error_group(0);

    /* lowest hitting way wins, any double-bit error misses */
    for (w = 0; w < 4 && !match->dbe; w++) {
        if (way_hit[w]) {
            match->hit = 1;
            match->instr = km_field(way_word[w], 177, 5);
            match->ext = km_entry_ext(way_word[w]);
            break;
        }
    }
}

/* errors found together in stage cycle 8, logged lowest memory first */
typedef struct {
    int kind;
    int memory;
    int address;
    int lookup;
} km_found;

typedef struct {
    km_found list[KM_CLIENTS + 2];
    int count;
} km_found_set;

static void km_found_add(km_found_set *set, int kind, int memory, int address, int lookup)
{
    km_found *found;

    if (!kind)
        return;
    found = &set->list[set->count++];
    found->kind = kind;
    found->memory = memory;
    found->address = address;
    found->lookup = lookup;
}

static void km_found_report(int s, km_found_set *set)
{
    int counted[KM_CLIENTS + 1];
    int i;
    int j;

    for (i = 1; i < set->count; i++)
        for (j = i; j > 0 && set->list[j].memory < set->list[j - 1].memory; j--) {
            km_found swap = set->list[j];
            set->list[j] = set->list[j - 1];
            set->list[j - 1] = swap;
        }
    memset(counted, 0, sizeof(counted));
    km_error_group(1);
    for (i = 0; i < set->count; i++) {
        km_found *found = &set->list[i];
        km_count_error_as(found->kind, s, found->memory, found->address,
                          found->kind == 2 && !counted[found->lookup]);
        if (found->kind == 2)
            counted[found->lookup] = 1;
    }
    km_error_group(0);
}

/* bucket mask of the entry's group, zero for an ordinary entry */
static int km_sel_mask(uint64_t ext)
{
    int k = (int)((ext >> 40) & 0xFu);

    if (((ext >> 44) & 3u) == 0)
        return 0;
    return (1 << (k > 8 ? 8 : k)) - 1;
}

static int km_sel_bucket(uint64_t ext, uint32_t hash0, uint32_t hash1, const km_stage_regs *sr, const uint8_t *phv)
{
    int cont = (int)(sr->seq_sel & 0x7Fu);

    switch ((int)((ext >> 44) & 3u)) {
    case 1:
        return (int)(hash0 & 0xFFu);
    case 2:
        return (int)(hash1 & 0xFFu);
    case 3:
        return cont < KM_CONTS ? (int)(km_cont_get(phv, cont) & 0xFFu) : 0;
    default:
        return 0;
    }
}

/* side-effect controls of a client: enable bit and index source position */
static const int km_client_enable[KM_CLIENTS] = {5, 6, 11, 14};
static const int km_client_source[KM_CLIENTS] = {7, 9, 12, 15};

static int km_client_index(int client, int source, uint64_t ext, uint32_t hash0, uint32_t hash1,
                           const km_stage_regs *sr, const uint8_t *phv)
{
    int wide = client <= KM_CLIENT_SFU1;
    uint32_t mask = wide ? 0x7FFu : 0x1FFu;
    int cont = (int)((sr->seq_idx >> (8 * client)) & 0x7Fu);
    int group = km_sel_mask(ext);

    switch (source) {
    case 0:
        if (client == KM_CLIENT_MTR)
            return (int)((ext >> 22) & mask);
        if (client == KM_CLIENT_CNT)
            return ((int)((ext >> 31) & mask) & ~group) | (km_sel_bucket(ext, hash0, hash1, sr, phv) & group);
        return (int)((ext >> 11) & mask);
    case 1:
        if (client == KM_CLIENT_SFU0)
            return (int)(hash0 >> 21);
        if (client == KM_CLIENT_SFU1)
            return (int)(hash1 >> 21);
        return (int)((client == KM_CLIENT_MTR ? hash0 : hash1) >> 23);
    case 2:
        return cont < KM_CONTS ? (int)(km_cont_get(phv, cont) & mask) : 0;
    default:
        return 0;
    }
}

static int km_client_role(int client)
{
    if (client <= KM_CLIENT_SFU1)
        return KM_ROLE_REG0 + client;
    return client == KM_CLIENT_MTR ? KM_ROLE_METER : KM_ROLE_COUNT;
}

static int km_popcount(uint32_t value)
{
    int count = 0;

    for (; value; value &= value - 1)
        count++;
    return count;
}

static void km_run_stage(int s, const km_program *prog, km_hdr *hdr, uint32_t *en)
{
    const km_stage_regs *sr = &prog->stg[s];
    uint8_t in[KM_PHV_BYTES];
    uint8_t xkey[16];
    uint8_t tkey[KM_TKEY_BYTES];
    uint32_t hash0;
    uint32_t hash1;
    km_match xmatch;
    km_match tmatch;
    const km_match *winner = NULL;
    int winner_ternary = 0;
    km_found_set found;
    km_result result[KM_CLIENTS];
    km_op_ctx ctx;
    km_hash_operands hashes;
    uint32_t instr[16];
    uint8_t ad[16];
    uint32_t ctl = sr->def_ctl;
    uint64_t ext = 0;
    int ntbl;
    int gate;
    int apply;
    int xapply;
    int tapply;
    int bad = 0;
    int client;
    int i;

    if (hdr->drop || (sr->seq_ctrl & 1u) || hdr->ntbl > s)
        return;
    memcpy(in, hdr->phv, sizeof(in));

    /* gateway */
    gate = km_gateway(sr, in);
    if (!gate && ((sr->gw_mode >> 6) & 1u)) {
        hdr->ntbl = (int)((sr->gw_mode >> 8) & 0xFu);
        return;
    }
    apply = (int)((sr->gw_mode >> (gate ? 2 : 4)) & 3u);
    xapply = ((sr->seq_ctrl >> 1) & 1u) && (apply & 1);
    tapply = ((sr->seq_ctrl >> 2) & 1u) && (apply & 2);

    /* keys and hashes */
    km_lanes(sr->xlane, 16, in, xkey);
    km_lanes(sr->tlane, KM_TKEY_BYTES, in, tkey);
    hash0 = km_crc128(xkey, (int)(sr->hash[0] & 3u), sr->seed[0]);
    hash1 = km_crc128(xkey, (int)(sr->hash[1] & 3u), sr->seed[1]);

    /* lookups */
    memset(&xmatch, 0, sizeof(xmatch));
    memset(&tmatch, 0, sizeof(tmatch));
    if (xapply) {
        km_pwr_add(s, KM_PWR_XLOOK, 1);
        km_exact_lookup(s, sr, xkey, hash0, hash1, &xmatch, &en[0]);
        if (xmatch.dbe)
            hdr->err = 1;
    }
    if (tapply) {
        km_pwr_add(s, KM_PWR_TLOOK, 1);
        en[0] |= 3u << 9;
        km_tern_lookup(s, sr, tkey, xkey, &tmatch.hit, &tmatch.instr, &tmatch.ext);
    }

    /* table priority */
    if ((sr->seq_ctrl >> 3) & 1u) {
        if (tmatch.hit) {
            winner = &tmatch;
            winner_ternary = 1;
        } else if (xmatch.hit) {
            winner = &xmatch;
        }
    } else {
        if (xmatch.hit) {
            winner = &xmatch;
        } else if (tmatch.hit) {
            winner = &tmatch;
            winner_ternary = 1;
        }
    }

    /* action words */
    memcpy(instr, sr->def_instr, sizeof(instr));
    for (i = 0; i < 16; i++)
        ad[i] = (uint8_t)(sr->def_ad[i >> 2] >> (8 * (i & 3)));
    ntbl = (int)(sr->def_ctl & 0xFu);
    found.count = 0;

    if (winner) {
        int number = (int)winner->instr;
        int pointer = (int)(winner->ext & 0x7FFu);
        int address = hdr->epoch * KM_INSTRS + number;
        uint32_t hit_instr[KM_IMEM_WORDS];
        uint8_t hit_ad[16];
        int check;

        ctl = sr->act_ctl[number];
        ext = winner->ext;
        memset(hit_ad, 0, sizeof(hit_ad));
        if ((ctl >> 4) & 1u) {
            int unit = km_role_unit(sr, winner_ternary ? KM_ROLE_TAD : KM_ROLE_XAD, (pointer >> 9) & 3);
            int group = km_sel_mask(winner->ext);
            if (unit >= 0) {
                uint32_t word[KM_MU_WORDS];
                int row = (pointer & 0x1FF & ~group) | (km_sel_bucket(winner->ext, hash0, hash1, sr, in) & group);
                en[1] |= 1u << unit;
                check = km_decode_mem(km.mem[s][unit][row], word);
                km_found_add(&found, check, unit, row, 0);
                bad |= check == 2;
                for (i = 0; i < 16; i++)
                    hit_ad[i] = (uint8_t)(word[i >> 2] >> (8 * (i & 3)));
            }
        }

        en[1] |= 1u << 8;
        check = km_decode_imem(km.imem[s][address], hit_instr);
        km_found_add(&found, check, KM_MEM_IMEM, address, 0);
        bad |= check == 2;

        if (!bad) {
            memcpy(instr, hit_instr, sizeof(instr));
            memcpy(ad, hit_ad, sizeof(ad));
            ntbl = (int)(ctl & 0xFu);
        }
    }

    /* stateful, meter and counter operations, cancelled ones write back what they read */
    ctx.regs = sr;
    ctx.phv = in;
    ctx.ad = ad;
    ctx.flen = hdr->flen;
    ctx.ts = hdr->ts;
    for (client = 0; client < KM_CLIENTS; client++) {
        int source = (int)((ctl >> km_client_source[client]) & 3u);
        uint32_t word[KM_MU_WORDS];
        int index;
        int address;
        int unit;
        int check;

        result[client].cont = -1;
        if (!((ctl >> km_client_enable[client]) & 1u))
            continue;
        unit = km_role_unit(sr, km_client_role(client), 0);
        if (unit < 0) {
            km_pwr_mark_open(s, KM_PWR_RMW);
            continue;
        }
        index = km_client_index(client, source, ext, hash0, hash1, sr, in);
        address = client <= KM_CLIENT_SFU1 ? index >> 2 : index;
        en[1] |= 1u << unit;
        en[2] |= 1u << unit;
        km_pwr_add(s, KM_PWR_RMW, 1);

        check = km_rmw_fetch(s, unit, address, word);
        km_found_add(&found, check, unit, address, 1 + client);
        if (check == 2) {
            memset(word, 0, sizeof(word));
            hdr->err = 1;
        }
        if (!bad) {
            if (client <= KM_CLIENT_SFU1)
                km_sfu_update(&ctx, client, (int)((ctl >> (17 + 2 * client)) & 3u), index, word, &result[client]);
            else if (client == KM_CLIENT_MTR)
                km_mtr_update(&ctx, word, &result[client]);
            else
                km_cnt_update(&ctx, word);
        }
        km_encode_mem(word, km.mem[s][unit][address]);
    }
    km_found_report(s, &found);
    if (bad)
        hdr->err = 1;

    /* vliw, then alu 0, alu 1 and the meter color */
    hashes.hash_op = (int)(((bad ? sr->def_ctl : ctl) >> 21) & 1u);
    hashes.hash[0] = hash0;
    hashes.hash[1] = hash1;
    km_execute(instr, ad, &hashes, hdr);
    for (client = 0; client < KM_CLIENTS; client++)
        if (result[client].cont >= 0)
            km_cont_set(hdr->phv, result[client].cont, result[client].value);
    hdr->ntbl = ntbl;
}

/* deparser */

static uint8_t km_covered_byte(const km_program *prog, const km_hdr *hdr, int number, int offset)
{
    int c;

    for (c = 0; c < KM_CONTS; c++) {
        uint32_t fm = prog->prs.fmap[c];
        int width = km_cont_width(c);
        int start = (int)((fm >> 8) & 0x7Fu);

        if (!(fm & 1u) || ((fm >> 1) & 1u) || (int)((fm >> 2) & 0x1Fu) != number)
            continue;
        if (offset < start || offset >= start + width)
            continue;
        return (uint8_t)(km_cont_get(hdr->phv, c) >> (8 * (width - 1 - (offset - start))));
    }
    return 0;
}

static int km_dsc_enabled(const km_dep_regs *dep, int which)
{
    return (int)((dep->dsc[which] >> 7) & 1u);
}

static uint32_t km_dsc_cont(const km_dep_regs *dep, const km_hdr *hdr, int which, int cont_base)
{
    if (!km_dsc_enabled(dep, which))
        return 0;
    return km_cont_get(hdr->phv, cont_base + (int)(dep->dsc[which] & 0x1Fu));
}

static void km_run_deparser(const km_program *prog, km_hdr *hdr, uint8_t *out, int *out_len, uint32_t *desc)
{
    const km_dep_regs *dep = &prog->dep;
    uint8_t edited[KM_HDRS * 128];
    int length = 0;
    int ip_copy = -1;
    uint32_t portmap = 0;
    uint32_t mcast = 0;
    uint32_t queue = 0;
    uint32_t mirror = 0;
    uint32_t reason = 0;
    uint32_t egr = 0;
    uint32_t bridge = 0;
    uint32_t flags;
    int drop = hdr->drop;
    int j;

    memset(out, 0, KM_OUT_MAX);
    *out_len = 0;
    desc[0] = desc[1] = desc[2] = desc[3] = 0;
    reason = (uint32_t)hdr->reason;

    if (!drop) {
        /* emit in deparse order */
        for (j = 0; j < KM_HDRS; j++) {
            uint32_t slot = (dep->order[j >> 2] >> (8 * (j & 3))) & 0xFFu;
            int number = (int)(slot & 0x1Fu);
            int len = km_hlen(&prog->prs, number);
            int o;

            if (!((slot >> 7) & 1u) || !((hdr->hv >> number) & 1u))
                continue;
            if (hdr->ipvld && number == hdr->iphdr && ip_copy < 0)
                ip_copy = length;
            for (o = 0; o < len; o++)
                edited[length + o] = km_covered_byte(prog, hdr, number, o);
            length += len;
        }

        /* incremental ipv4 checksum */
        if ((dep->ctrl & 1u) && ip_copy >= 0 && km_hlen(&prog->prs, hdr->iphdr) >= 20) {
            int len = km_hlen(&prog->prs, hdr->iphdr);
            uint8_t *ip = edited + ip_copy;
            uint32_t old_check = ((uint32_t)ip[10] << 8) | ip[11];
            uint32_t sum = 0;
            uint32_t check;
            int k;

            for (k = 0; 2 * k < len; k++) {
                uint32_t word;
                if (k == 5)
                    continue;
                word = (uint32_t)ip[2 * k] << 8;
                if (2 * k + 1 < len)
                    word |= ip[2 * k + 1];
                sum = km_fold16(sum + word);
            }
            check = km_fold16((~old_check & 0xFFFFu) + (~hdr->ipsum & 0xFFFFu) + sum);
            check = ~check & 0xFFFFu;
            ip[10] = (uint8_t)(check >> 8);
            ip[11] = (uint8_t)check;
        }

        /* drops after the stages */
        flags = km_dsc_cont(dep, hdr, KM_DSC_FLAGS, 0);
        if (length > KM_OUT_MAX) {
            drop = 1;
            reason = KM_RSN_OVERSIZE;
        } else if (km_dsc_enabled(dep, KM_DSC_FLAGS) && (flags & 1u)) {
            drop = 1;
            reason = km_dsc_enabled(dep, KM_DSC_REASON) ? km_dsc_cont(dep, hdr, KM_DSC_REASON, 0) : KM_RSN_PROGRAM;
        } else {
            portmap = km_dsc_cont(dep, hdr, KM_DSC_PORT, 32);
            mcast = km_dsc_cont(dep, hdr, KM_DSC_MCAST, 32);
            queue = km_dsc_cont(dep, hdr, KM_DSC_QUEUE, 0) & 0xFu;
            mirror = (flags >> KM_DFLAG_MIRROR) & 1u;
            egr = (flags >> KM_DFLAG_EGR) & 1u;
            bridge = km_dsc_cont(dep, hdr, KM_DSC_BRIDGE, 64);
            reason = km_dsc_cont(dep, hdr, KM_DSC_REASON, 0);
        }
    }

    /* descriptor */
    desc[1] = ((uint32_t)drop << 4) | ((uint32_t)(hdr->err != 0) << 6) | ((uint32_t)hdr->epoch << 7) |
              ((reason & 0xFFu) << 8);
    desc[2] = hdr->port | ((uint32_t)hdr->pend << 16) | ((uint32_t)hdr->pass << 24);
    if (!drop) {
        uint32_t delta = (uint32_t)(length - hdr->pend) & 0x1FFu;
        desc[0] = (portmap & 0xFFFFu) | ((mcast & 0xFFFFu) << 16);
        desc[1] |= queue | (mirror << 5) | (delta << 16);
        desc[2] |= ((uint32_t)length << 8) | (egr << 25);
        desc[3] = bridge;
        memcpy(out, edited, (size_t)length);
        *out_len = length;
    }
    hdr->drop = drop;
    hdr->reason = (int)reason;
}

/* entry points */

static km_hdr km_last;

static void km_pack_md(const km_hdr *hdr, unsigned int *md)
{
    uint32_t bits[5];
    int i;

    memset(bits, 0, sizeof(bits));
    bits[0] = hdr->port | (hdr->flen << 8) | ((uint32_t)hdr->ts << 24);
    bits[1] = (uint32_t)(hdr->ts >> 8);
    bits[2] = (uint32_t)(hdr->ts >> 40);
    km_set_bit(bits, 88, hdr->epoch);
    for (i = 0; i < 4; i++)
        km_set_bit(bits, 89 + i, (hdr->ntbl >> i) & 1);
    km_set_bit(bits, 93, hdr->drop);
    for (i = 0; i < 8; i++) {
        km_set_bit(bits, 94 + i, (hdr->reason >> i) & 1);
        km_set_bit(bits, 102 + i, (hdr->pend >> i) & 1);
    }
    for (i = 0; i < 16; i++)
        km_set_bit(bits, 110 + i, (int)((hdr->ipsum >> i) & 1u));
    km_set_bit(bits, 126, hdr->ipvld);
    for (i = 0; i < 5; i++)
        km_set_bit(bits, 127 + i, (hdr->iphdr >> i) & 1);
    km_set_bit(bits, 132, hdr->err);
    km_set_bit(bits, 133, hdr->pass);
    for (i = 0; i < 5; i++)
        md[i] = bits[i];
}

static void km_window_of(km_window *win, const unsigned char *in_bytes, int win_len)
{
    win->bytes = in_bytes;
    win->len = win_len < 0 ? 0 : (win_len > KM_WIN_BYTES ? KM_WIN_BYTES : win_len);
}

static void km_export(const km_hdr *hdr, unsigned int *phv, unsigned int *hv, unsigned int *md)
{
    int i;

    for (i = 0; i < KM_PHV_BYTES / 4; i++)
        phv[i] = (uint32_t)hdr->phv[4 * i] | ((uint32_t)hdr->phv[4 * i + 1] << 8) |
                 ((uint32_t)hdr->phv[4 * i + 2] << 16) | ((uint32_t)hdr->phv[4 * i + 3] << 24);
    *hv = hdr->hv;
    km_pack_md(hdr, md);
}

void km_last_header(unsigned int *phv, unsigned int *hv, unsigned int *md)
{
    km_export(&km_last, phv, hv, md);
}

/* egress tuser words as the input carries them */
static void km_egress_fields(const unsigned int *tuser, km_hdr *fields, int *port, int *frame_len, long long *ts)
{
    memset(fields, 0, sizeof(*fields));
    fields->pass = 1;
    fields->eport = km_field(tuser, 0, 8);
    *frame_len = (int)km_field(tuser, 8, 16);
    *ts = (long long)((uint64_t)km_field(tuser, 24, 32) | ((uint64_t)km_field(tuser, 56, 32) << 32));
    *port = (int)km_field(tuser, 88, 8);
    fields->queue = km_field(tuser, 96, 8);
    fields->qdepth = km_field(tuser, 104, 16);
    fields->qdelay = km_field(tuser, 120, 32);
    fields->iepoch = km_bit(tuser, 152);
    fields->bridge = km_field(tuser, 160, 32);
}

static void km_parse_pass(const unsigned char *in_bytes, int win_len, int port, int frame_len, long long ts,
                          int gap, const km_hdr *egress, unsigned int *phv, unsigned int *hv, unsigned int *md)
{
    static km_program view;
    km_window win;
    km_hdr hdr;

    km_pass_view(&km.bank[km.epoch], egress != NULL, &view);
    km_window_of(&win, in_bytes, win_len);
    km_run_parser(&view, km.epoch, &win, port, frame_len, (uint64_t)ts, gap, egress, &hdr);
    km_export(&hdr, phv, hv, md);
}

void km_parse(const unsigned char *in_bytes, int win_len, int port, int frame_len, long long ts, int gap,
              unsigned int *phv, unsigned int *hv, unsigned int *md)
{
    km_parse_pass(in_bytes, win_len, port, frame_len, ts, gap, NULL, phv, hv, md);
}

void km_parse_egr(const unsigned char *in_bytes, int win_len, const unsigned int *tuser, int gap, unsigned int *phv,
                  unsigned int *hv, unsigned int *md)
{
    km_hdr fields;
    int port;
    int frame_len;
    long long ts;

    km_egress_fields(tuser, &fields, &port, &frame_len, &ts);
    km_parse_pass(in_bytes, win_len, port, frame_len, ts, gap, &fields, phv, hv, md);
}

static void km_packet_pass(const unsigned char *in_bytes, int win_len, int port, int frame_len, long long ts,
                           int gap, const km_hdr *egress, unsigned char *out_bytes, int *out_len, unsigned int *desc,
                           unsigned int *mem_en)
{
    static km_program view;
    const km_program *prog = &view;
    km_window win;
    km_hdr hdr;
    uint32_t descriptor[4];
    int s;

    km_pass_view(&km.bank[km.epoch], egress != NULL, &view);
    km_window_of(&win, in_bytes, win_len);
    km.collect_errors = 1;
    km.last_err_count = 0;
    km.pkt_in++;
    if (egress)
        km.pkt_egr++;

    km_run_parser(prog, km.epoch, &win, port, frame_len, (uint64_t)ts, gap, egress, &hdr);
    for (s = km_stages; s < KM_STAGES; s++)
        memset(&mem_en[4 * s], 0, 4 * sizeof(mem_en[0]));
    for (s = 0; s < km_stages; s++) {
        uint32_t enables[4] = {0, 0, 0, 0};
        km_run_stage(s, prog, &hdr, enables);
        memcpy(&mem_en[4 * s], enables, sizeof(enables));
        km_pwr_add(s, KM_PWR_SLOTS, 1);
        km_pwr_add(s, KM_PWR_MEMEN,
                   (uint32_t)(km_popcount(enables[0] & 0xFFu) + km_popcount(enables[1]) + km_popcount(enables[2])));
    }
    km_last = hdr;
    km_run_deparser(prog, &hdr, out_bytes, out_len, descriptor);
    for (s = 0; s < 4; s++)
        desc[s] = descriptor[s];

    km.pkt_out++;
    if (hdr.drop)
        km.pkt_drop++;
    km.collect_errors = 0;
}

void km_packet(const unsigned char *in_bytes, int win_len, int port, int frame_len, long long ts, int gap,
               unsigned char *out_bytes, int *out_len, unsigned int *desc, unsigned int *mem_en)
{
    km_packet_pass(in_bytes, win_len, port, frame_len, ts, gap, NULL, out_bytes, out_len, desc, mem_en);
}

void km_packet_egr(const unsigned char *in_bytes, int win_len, const unsigned int *tuser, int gap,
                   unsigned char *out_bytes, int *out_len, unsigned int *desc, unsigned int *mem_en)
{
    km_hdr fields;
    int port;
    int frame_len;
    long long ts;

    km_egress_fields(tuser, &fields, &port, &frame_len, &ts);
    km_packet_pass(in_bytes, win_len, port, frame_len, ts, gap, &fields, out_bytes, out_len, desc, mem_en);
}

/* grant predictor */

static int km_arb_weight(int input)
{
    int weight = (int)((km.arb >> (input ? 8 : 0)) & 0xFu);

    return weight ? weight : 1;
}

void km_arb_reset(void)
{
    km.arb_grant = 0;
    km.arb_last = 0;
    km.arb_turn = 0;
    km.arb_run = 0;
}

int km_arb_grant(void)
{
    return km.arb_grant;
}

void km_arb_even(int open, int taken)
{
    if (open) {
        if (km.arb_grant == km.arb_turn) {
            if (km.arb_run < 15)
                km.arb_run++;
        } else {
            km.arb_turn = km.arb_grant;
            km.arb_run = 1;
        }
    }
    if (taken >= 0)
        km.arb_last = taken & 1;
}

void km_arb_odd(int ingress_waiting, int egress_waiting)
{
    if (ingress_waiting && egress_waiting)
        km.arb_grant = km.arb_run < km_arb_weight(km.arb_turn) ? km.arb_turn : !km.arb_turn;
    else if (ingress_waiting || egress_waiting)
        km.arb_grant = egress_waiting;
    else
        km.arb_grant = km.arb_last;
}
