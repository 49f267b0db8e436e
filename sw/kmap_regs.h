#ifndef KMAP_REGS_H
#define KMAP_REGS_H

/* regions */
#define KMAP_RGN_GLOBAL          0x0000u
#define KMAP_RGN_PRS             0x1000u
#define KMAP_RGN_DEP             0x2000u
#define KMAP_RGN_STAGE(s)        (0x4000u + 0x1000u * (unsigned)(s))
#define KMAP_VIEW_ACTIVE         0x0800u

/* global registers */
#define KMAP_ID                  0x000u
#define KMAP_VERSION             0x004u
#define KMAP_STATUS              0x008u
#define KMAP_COMMIT              0x00Cu
#define KMAP_CMD                 0x010u
#define KMAP_PASS                0x018u
#define KMAP_ARB                 0x01Cu
#define KMAP_STAGING(n)          (0x040u + 4u * (unsigned)(n))
#define KMAP_RDATA(n)            (0x0C0u + 4u * (unsigned)(n))
#define KMAP_ERR_SBE             0x200u
#define KMAP_ERR_DBE             0x204u
#define KMAP_ERR_LOG             0x208u
#define KMAP_IRQ_STATUS          0x210u
#define KMAP_IRQ_ENABLE          0x214u
#define KMAP_PKT_IN              0x220u
#define KMAP_PKT_OUT             0x224u
#define KMAP_PKT_DROP            0x228u
#define KMAP_PKT_EGR             0x22Cu

#define KMAP_ID_VALUE            0x4B4D4150u
#define KMAP_N_STAGING           24u

/* program pass select and arbitration weights */
#define KMAP_PASS_INGRESS        0u
#define KMAP_PASS_EGRESS         1u
#define KMAP_ARB_WEIGHTS(ing, egr) (((unsigned)(ing) & 0xFu) | (((unsigned)(egr) & 0xFu) << 8))

/* status */
#define KMAP_STATUS_SWEEP_DONE      (1u << 0)
#define KMAP_STATUS_COMMIT_BUSY     (1u << 1)
#define KMAP_STATUS_EPOCH           (1u << 2)
#define KMAP_STATUS_CMD_BUSY        (1u << 3)
#define KMAP_STATUS_CMD_DONE        (1u << 4)
#define KMAP_STATUS_CMD_REFUSED     (1u << 5)
#define KMAP_STATUS_CMD_SBE         (1u << 6)
#define KMAP_STATUS_CMD_DBE         (1u << 7)
#define KMAP_STATUS_COMMIT_REFUSED  (1u << 8)
#define KMAP_STATUS_WRITE_REFUSED   (1u << 9)

/* indirect command */
#define KMAP_CMD_TGT_MEM         0u
#define KMAP_CMD_TGT_INSTR       1u
#define KMAP_CMD_TGT_TERN        2u
#define KMAP_CMD_TGT_PARSER      3u
#define KMAP_CMD_TGT_REG         4u
#define KMAP_CMD_TGT_METER       5u
#define KMAP_CMD_TGT_COUNT       6u
#define KMAP_CMD_OP_READ         0u
#define KMAP_CMD_OP_WRITE        1u
#define KMAP_CMD_OP_READ_RAW     2u
#define KMAP_CMD_OP_WRITE_RAW    3u
#define KMAP_CMD_WORD(tgt, op, view, stage, unit, index)                     \
  (((unsigned)(tgt) & 0x7u) | (((unsigned)(op) & 0x3u) << 3) |          \
   (((unsigned)(view) & 0x1u) << 5) | (((unsigned)(stage) & 0x7u) << 6) | \
   (((unsigned)(unit) & 0x7u) << 9) | (((unsigned)(index) & 0xFFFu) << 12))

/* interrupt status and enable */
#define KMAP_IRQ_DBE             (1u << 0)
#define KMAP_IRQ_SBE             (1u << 1)
#define KMAP_IRQ_COMMIT          (1u << 2)
#define KMAP_IRQ_CMD             (1u << 3)
#define KMAP_IRQ_REFUSED         (1u << 4)

/* error log */
#define KMAP_ERR_LOG_VALID       (1u << 0)
#define KMAP_ERR_LOG_OVERFLOW    (1u << 1)
#define KMAP_ERR_LOG_STAGE(v)    (((v) >> 2) & 0x7u)
#define KMAP_ERR_LOG_MEM(v)      (((v) >> 5) & 0xFu)
#define KMAP_ERR_LOG_ADDR(v)     (((v) >> 9) & 0x1FFu)

/* parser program */
#define KMAP_PRS_START           0x000u
#define KMAP_PRS_PACE            0x004u
#define KMAP_PRS_IPV4            0x008u
#define KMAP_PRS_HLEN(w)         (0x040u + 4u * (unsigned)(w))
#define KMAP_PRS_FMAP(c)         (0x100u + 4u * (unsigned)(c))

/* deparser program */
#define KMAP_DEP_CTRL            0x000u
#define KMAP_DEP_ORDER(w)        (0x040u + 4u * (unsigned)(w))
#define KMAP_DEP_DSC_PORT        0x080u
#define KMAP_DEP_DSC_MCAST       0x084u
#define KMAP_DEP_DSC_QUEUE       0x088u
#define KMAP_DEP_DSC_FLAGS       0x08Cu
#define KMAP_DEP_DSC_REASON      0x090u
#define KMAP_DEP_DSC_BRIDGE      0x094u

/* bits of the descriptor flags container */
#define KMAP_DFLAG_DROP          (1u << 0)
#define KMAP_DFLAG_MIRROR        (1u << 1)
#define KMAP_DFLAG_EGR           (1u << 2)

/* stage program */
#define KMAP_KX_XLANE(w)         (0x000u + 4u * (unsigned)(w))
#define KMAP_KX_HASH0            0x020u
#define KMAP_KX_SEED0            0x024u
#define KMAP_KX_HASH1            0x028u
#define KMAP_KX_SEED1            0x02Cu
#define KMAP_SEQ_CTRL            0x100u
#define KMAP_SEQ_GW_MODE         0x104u
#define KMAP_SEQ_GW0_SEL         0x108u
#define KMAP_SEQ_GW0_MASK        0x10Cu
#define KMAP_SEQ_GW0_CONST       0x110u
#define KMAP_SEQ_GW1_SEL         0x114u
#define KMAP_SEQ_GW1_MASK        0x118u
#define KMAP_SEQ_GW1_CONST       0x11Cu
#define KMAP_SEQ_DEF_CTL         0x120u
#define KMAP_SEQ_DEF_INSTR(w)    (0x140u + 4u * (unsigned)(w))
#define KMAP_SEQ_DEF_AD(w)       (0x180u + 4u * (unsigned)(w))
#define KMAP_EM_ROLES            0x200u
#define KMAP_EM_CTRL             0x204u
#define KMAP_ACT_CTL(i)          (0x300u + 4u * (unsigned)(i))
#define KMAP_KX_TLANE(w)         (0x010u + 4u * (unsigned)(w))
#define KMAP_SEQ_IDX             0x124u
#define KMAP_SEQ_SEL             0x128u
#define KMAP_TC_CTRL             0x400u
#define KMAP_SFU_PCTL(a, p)      (0x500u + 0x40u * (unsigned)(a) + 0x10u * (unsigned)(p))
#define KMAP_SFU_PEXP(a, p)      (0x504u + 0x40u * (unsigned)(a) + 0x10u * (unsigned)(p))
#define KMAP_SFU_PK(a, p)        (0x508u + 0x40u * (unsigned)(a) + 0x10u * (unsigned)(p))
#define KMAP_MTR_CIR(p)          (0x600u + 0x10u * (unsigned)(p))
#define KMAP_MTR_PIR(p)          (0x604u + 0x10u * (unsigned)(p))
#define KMAP_MTR_CBS(p)          (0x608u + 0x10u * (unsigned)(p))
#define KMAP_MTR_PBS(p)          (0x60Cu + 0x10u * (unsigned)(p))
#define KMAP_MTR_CTL             0x680u
#define KMAP_PWR_SLOTS           0x700u
#define KMAP_PWR_XLOOK           0x704u
#define KMAP_PWR_TLOOK           0x708u
#define KMAP_PWR_RMW             0x70Cu
#define KMAP_PWR_MEMEN           0x710u
#define KMAP_PWR_OPEN(b)         (0x720u + 4u * (unsigned)(b))

/* action control word, ACT_CTL and SEQ_DEF_CTL */
#define KMAP_CTL_NTBL(n)         ((unsigned)(n) & 0xFu)
#define KMAP_CTL_AD_EN           (1u << 4)
#define KMAP_CTL_SFU_EN(a)       (1u << (5 + (unsigned)(a)))
#define KMAP_CTL_SFU_SRC(a, src) (((unsigned)(src) & 0x3u) << (7 + 2 * (unsigned)(a)))
#define KMAP_CTL_MTR_EN          (1u << 11)
#define KMAP_CTL_MTR_SRC(src)    (((unsigned)(src) & 0x3u) << 12)
#define KMAP_CTL_CNT_EN          (1u << 14)
#define KMAP_CTL_CNT_SRC(src)    (((unsigned)(src) & 0x3u) << 15)
#define KMAP_CTL_SFU_PROG(a, p)  (((unsigned)(p) & 0x3u) << (17 + 2 * (unsigned)(a)))
#define KMAP_CTL_HASH_OP         (1u << 21)
#define KMAP_SRC_IMM             0u
#define KMAP_SRC_HASH            1u
#define KMAP_SRC_CONT            2u
#define KMAP_SRC_ZERO            3u

#define KMAP_SEQ_CTRL_BYPASS     (1u << 0)
#define KMAP_SEQ_CTRL_XEN        (1u << 1)
#define KMAP_SEQ_CTRL_TEN        (1u << 2)
#define KMAP_SEQ_CTRL_TFIRST     (1u << 3)

/* entry immediates [47:40]: selector group exponent and bucket source */
#define KMAP_IMM_SEL_K(k)        ((unsigned)(k) & 0xFu)
#define KMAP_IMM_SEL_SRC(src)    (((unsigned)(src) & 0x3u) << 4)
#define KMAP_SEL_NONE            0u
#define KMAP_SEL_HASH0           1u
#define KMAP_SEL_HASH1           2u
#define KMAP_SEL_CONT            3u

/* memory unit roles */
#define KMAP_ROLE_NONE           0u
#define KMAP_ROLE_WAY(w)         (1u + (unsigned)(w))
#define KMAP_ROLE_XAD            5u
#define KMAP_ROLE_TAD            6u
#define KMAP_ROLE_REG(a)         (7u + (unsigned)(a))
#define KMAP_ROLE_METER          9u
#define KMAP_ROLE_COUNT          10u

/* drop reasons */
#define KMAP_RSN_RUNT            0x01u
#define KMAP_RSN_DEPTH           0x02u
#define KMAP_RSN_NOMATCH         0x03u
#define KMAP_RSN_GAP             0x04u
#define KMAP_RSN_OVERSIZE        0x05u
#define KMAP_RSN_PROGRAM         0x10u

#endif
