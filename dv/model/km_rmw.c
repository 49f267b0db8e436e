#include <string.h>

#include "kmap_model.h"
#include "km_state.h"

/* stateful alu */

static int km_predicate(int op, uint32_t lhs, uint32_t rhs, int width)
{
    int shift = 32 - width;
    int32_t slhs = (int32_t)(lhs << shift) >> shift;
    int32_t srhs = (int32_t)(rhs << shift) >> shift;

    switch (op) {
    case 1:
        return lhs == rhs;
    case 2:
        return lhs != rhs;
    case 3:
        return lhs < rhs;
    case 4:
        return lhs >= rhs;
    case 5:
        return slhs < srhs;
    case 6:
        return slhs >= srhs;
    case 7:
        return 1;
    default:
        return 0;
    }
}

static uint32_t km_expression(int op, uint32_t cell, uint32_t x, int width)
{
    uint32_t mask = width == 32 ? 0xFFFFFFFFu : 0xFFFFu;
    uint64_t sum = (uint64_t)cell + x;

    switch (op) {
    case 1:
        return x;
    case 2:
        return (uint32_t)sum & mask;
    case 3:
        return (cell - x) & mask;
    case 4:
        return sum > mask ? mask : (uint32_t)sum;
    case 5:
        return cell < x ? 0 : cell - x;
    case 6:
        return cell & x;
    case 7:
        return cell | x;
    case 8:
        return cell ^ x;
    case 9:
        return cell < x ? cell : x;
    case 10:
        return cell > x ? cell : x;
    default:
        return cell;
    }
}

static uint32_t km_container_or_zero(const uint8_t *phv, int cont)
{
    return cont < KM_CONTS ? km_cont_get(phv, cont) : 0;
}

static uint32_t km_ad_word(const uint8_t *ad, int word)
{
    return (uint32_t)ad[4 * word] | ((uint32_t)ad[4 * word + 1] << 8) | ((uint32_t)ad[4 * word + 2] << 16) |
           ((uint32_t)ad[4 * word + 3] << 24);
}

void km_sfu_update(const km_op_ctx *ctx, int alu, int prog, int cell, uint32_t *payload, km_result *result)
{
    uint32_t pctl = ctx->regs->sfu_pctl[alu][prog];
    uint32_t pexp = ctx->regs->sfu_pexp[alu][prog];
    uint32_t k = ctx->regs->sfu_pk[alu][prog];
    int pair = (int)(pctl & 1u);
    int bkind = (int)((pctl >> 8) & 3u);
    int rsel = (int)((pctl >> 22) & 3u);
    int rdst = (int)((pctl >> 24) & 0x7Fu);
    uint32_t old = payload[cell & 3];
    uint32_t b;
    uint32_t lhs[2];
    uint32_t rhs[2];
    uint32_t updated;
    int p[2];
    int n;

    /* operand b */
    switch (bkind) {
    case 0:
        b = km_container_or_zero(ctx->phv, (int)((pctl >> 1) & 0x7Fu));
        break;
    case 1:
        b = km_ad_word(ctx->ad, (int)((pctl >> 10) & 3u));
        break;
    case 2:
        b = k;
        break;
    default:
        b = (uint32_t)ctx->ts;
        break;
    }

    /* predicates */
    for (n = 0; n < 2; n++) {
        int op = (int)((pctl >> (12 + 3 * n)) & 7u);
        lhs[n] = ((pctl >> (18 + 2 * n)) & 1u) ? b : old;
        rhs[n] = ((pctl >> (19 + 2 * n)) & 1u) ? k : b;
        if (pair)
            p[n] = km_predicate(op, (lhs[n] >> (16 * n)) & 0xFFFFu, (rhs[n] >> (16 * n)) & 0xFFFFu, 16);
        else
            p[n] = km_predicate(op, lhs[n], rhs[n], 32);
    }

    /* update */
    if (pair) {
        uint32_t low_expr = (pexp >> (8 * p[0])) & 0xFFu;
        uint32_t high_expr = (pexp >> (8 * (2 + p[1]))) & 0xFFu;
        uint32_t low_x = ((low_expr >> 4) & 1u) ? k : b;
        uint32_t high_x = ((high_expr >> 4) & 1u) ? k : b;
        uint32_t low = km_expression((int)(low_expr & 0xFu), old & 0xFFFFu, low_x & 0xFFFFu, 16);
        uint32_t high = km_expression((int)(high_expr & 0xFu), old >> 16, high_x >> 16, 16);
        updated = low | (high << 16);
    } else {
        uint32_t expr = (pexp >> (8 * (2 * p[1] + p[0]))) & 0xFFu;
        uint32_t x = ((expr >> 4) & 1u) ? k : b;
        updated = km_expression((int)(expr & 0xFu), old, x, 32);
    }
    payload[cell & 3] = updated;

    /* result */
    result->cont = -1;
    if (rsel == 0 || rdst >= KM_CONTS)
        return;
    result->cont = rdst;
    if (rsel == 1)
        result->value = old;
    else if (rsel == 2)
        result->value = updated;
    else
        result->value = (uint32_t)(p[1] << 1 | p[0]);
}

/* meter */

static uint32_t km_bucket_fill(uint32_t level, uint32_t elapsed, uint32_t rate, uint32_t burst)
{
    uint64_t mantissa = rate & 0xFFFu;
    int exponent = (int)((rate >> 16) & 0x1Fu);
    uint64_t limit = 256ull * (burst & 0xFFFFFFu);
    uint64_t filled;

    if (elapsed >= (1u << 24))
        return (uint32_t)limit;
    filled = (uint64_t)level + ((elapsed * mantissa) >> exponent);
    return (uint32_t)(filled < limit ? filled : limit);
}

void km_mtr_update(const km_op_ctx *ctx, uint32_t *payload, km_result *result)
{
    const km_stage_regs *regs = ctx->regs;
    int profile = (int)(payload[3] & 7u);
    uint32_t cir = regs->mtr_cir[profile];
    uint32_t now = (uint32_t)ctx->ts;
    uint32_t elapsed = now - payload[2];
    uint32_t committed = km_bucket_fill(payload[0], elapsed, cir, regs->mtr_cbs[profile]);
    uint32_t peak = km_bucket_fill(payload[1], elapsed, regs->mtr_pir[profile], regs->mtr_pbs[profile]);
    uint32_t size = ((cir >> 24) & 1u) ? 256u * ctx->flen : 256u;
    uint32_t pre = 0;
    uint32_t color;
    int dst = (int)(regs->mtr_ctl & 0x7Fu);

    if ((cir >> 25) & 1u)
        pre = km_container_or_zero(ctx->phv, (int)((regs->mtr_ctl >> 8) & 0x7Fu)) & 3u;

    if (pre >= 2 || peak < size) {
        color = 2;
    } else if (pre == 1 || committed < size) {
        color = 1;
        peak -= size;
    } else {
        color = 0;
        committed -= size;
        peak -= size;
    }

    payload[0] = committed;
    payload[1] = peak;
    payload[2] = now;

    result->cont = dst < KM_CONTS ? dst : -1;
    result->value = color;
}

/* counter */

void km_cnt_update(const km_op_ctx *ctx, uint32_t *payload)
{
    uint64_t packets = (uint64_t)payload[0] | ((uint64_t)payload[1] << 32);
    uint64_t bytes = (uint64_t)payload[2] | ((uint64_t)payload[3] << 32);

    packets += 1;
    bytes += ctx->flen;
    payload[0] = (uint32_t)packets;
    payload[1] = (uint32_t)(packets >> 32);
    payload[2] = (uint32_t)bytes;
    payload[3] = (uint32_t)(bytes >> 32);
}
