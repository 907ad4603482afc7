/* Tangelo-MIMO detector register map. */
#ifndef TGL_REGS_H
#define TGL_REGS_H

#include <stdint.h>

/* OFFSETS */
#define TGL_ID            0x000u
#define TGL_BUILD         0x004u
#define TGL_CTRL          0x008u
#define TGL_STATUS        0x00Cu
#define TGL_ERROR         0x010u
#define TGL_EVENT         0x014u
#define TGL_IRQ_ERR_EN    0x018u
#define TGL_IRQ_EVT_EN    0x01Cu
#define TGL_JOB_PRB       0x020u
#define TGL_JOB_CFG       0x024u
#define TGL_JOB_LLL       0x028u
#define TGL_JOB_WIN       0x02Cu
#define TGL_JOB_TAG       0x030u
#define TGL_JOB_PUSH      0x034u
#define TGL_JOB_LAST      0x038u
#define TGL_CNT_RE_IN     0x040u
#define TGL_CNT_RE_OUT    0x044u
#define TGL_CNT_MATRIX    0x048u
#define TGL_CNT_JOB_DONE  0x04Cu
#define TGL_CNT_LLL_CAP   0x050u
#define TGL_CTX_ADDR      0x060u
#define TGL_CTX_DATA      0x064u
#define TGL_CTX_STATE     0x068u

#define TGL_ID_VALUE      0x54474C4Du

/* BUILD */
#define TGL_BUILD_LR              (1u << 0)
#define TGL_BUILD_ITER            (1u << 1)
#define TGL_BUILD_PRBS_SHIFT      16
#define TGL_BUILD_PRBS_MASK       (0xFFFFu << TGL_BUILD_PRBS_SHIFT)

/* CTRL */
#define TGL_CTRL_SOFT_RESET       (1u << 0)
#define TGL_CTRL_RESTART          (1u << 1)

/* STATUS */
#define TGL_STATUS_PHASE_SHIFT    0
#define TGL_STATUS_PHASE_MASK     (0x3u << TGL_STATUS_PHASE_SHIFT)
#define TGL_PHASE_RUN             0u
#define TGL_PHASE_DRAIN           1u
#define TGL_PHASE_RESET           2u
#define TGL_PHASE_FLUSH           3u
#define TGL_STATUS_EMPTY          (1u << 2)
#define TGL_STATUS_FULL           (1u << 3)
#define TGL_STATUS_WAIT_SHIFT     4
#define TGL_STATUS_WAIT_MASK      (0x7u << TGL_STATUS_WAIT_SHIFT)
#define TGL_WAIT_NONE             0u
#define TGL_WAIT_S_CH             1u
#define TGL_WAIT_S_RE             2u
#define TGL_WAIT_S_APR            3u
#define TGL_WAIT_CTX              4u
#define TGL_WAIT_M_LLR            5u
#define TGL_STATUS_COUNT_SHIFT    16
#define TGL_STATUS_COUNT_MASK     (0x3FFu << TGL_STATUS_COUNT_SHIFT)

/* ERROR */
#define TGL_ERR_DESC_INVALID      (1u << 0)
#define TGL_ERR_TABLE_FULL        (1u << 1)
#define TGL_ERR_PUSH_BLOCKED      (1u << 2)
#define TGL_ERR_RE_EARLY_LAST     (1u << 3)
#define TGL_ERR_RE_LATE_LAST      (1u << 4)
#define TGL_ERR_CH_EARLY_LAST     (1u << 5)
#define TGL_ERR_CH_LATE_LAST      (1u << 6)
#define TGL_ERR_APR_EARLY_LAST    (1u << 7)
#define TGL_ERR_APR_LATE_LAST     (1u << 8)
#define TGL_ERR_LLL_CAP           (1u << 9)
#define TGL_ERR_LLL_OVERFLOW      (1u << 10)
#define TGL_ERR_LLL_DEGENERATE    (1u << 11)

/* EVENT */
#define TGL_EVT_JOB_DONE          (1u << 0)

/* JOB_PRB */
#define TGL_JOB_PRB_FIRST_SHIFT   0
#define TGL_JOB_PRB_FIRST_MASK    (0x1FFu << TGL_JOB_PRB_FIRST_SHIFT)
#define TGL_JOB_PRB_COUNT_SHIFT   16
#define TGL_JOB_PRB_COUNT_MASK    (0x1FFu << TGL_JOB_PRB_COUNT_SHIFT)

/* JOB_CFG */
#define TGL_JOB_CFG_LAYERS_SHIFT  0
#define TGL_JOB_CFG_LAYERS_MASK   (0xFu << TGL_JOB_CFG_LAYERS_SHIFT)
#define TGL_JOB_CFG_PORTS_SHIFT   4
#define TGL_JOB_CFG_PORTS_MASK    (0x1Fu << TGL_JOB_CFG_PORTS_SHIFT)
#define TGL_JOB_CFG_MOD_SHIFT     12
#define TGL_JOB_CFG_MOD_MASK      (0x3u << TGL_JOB_CFG_MOD_SHIFT)
#define TGL_JOB_CFG_K_SHIFT       16
#define TGL_JOB_CFG_K_MASK        (0xFu << TGL_JOB_CFG_K_SHIFT)
#define TGL_JOB_CFG_PASS_SHIFT    20
#define TGL_JOB_CFG_PASS_MASK     (0x3u << TGL_JOB_CFG_PASS_SHIFT)
#define TGL_JOB_CFG_BANK_SHIFT    24
#define TGL_JOB_CFG_BANK_MASK     (0x1u << TGL_JOB_CFG_BANK_SHIFT)
#define TGL_JOB_CFG_SYMBOLS_SHIFT 28
#define TGL_JOB_CFG_SYMBOLS_MASK  (0xFu << TGL_JOB_CFG_SYMBOLS_SHIFT)

#define TGL_MOD_QPSK              0u
#define TGL_MOD_QAM16             1u
#define TGL_MOD_QAM64             2u
#define TGL_MOD_QAM256            3u
#define TGL_PASS_DETECT           0u
#define TGL_PASS_STORE            1u
#define TGL_PASS_RESCORE          2u

/* JOB_LLL, JOB_WIN, JOB_TAG, JOB_LAST */
#define TGL_JOB_LLL_CAP_MASK      0xFFu
#define TGL_JOB_LLL_CAP_DEFAULT   16u
#define TGL_JOB_WIN_BASE_MASK     0x7FFu
#define TGL_JOB_TAG_MASK          0xFFu
#define TGL_JOB_LAST_SLOT_MASK    0x1FFu
#define TGL_JOB_LAST_VALID        (1u << 31)

/* CTX_ADDR */
#define TGL_CTX_ADDR_PRB_SHIFT    0
#define TGL_CTX_ADDR_PRB_MASK     (0x1FFu << TGL_CTX_ADDR_PRB_SHIFT)
#define TGL_CTX_ADDR_BANK_SHIFT   9
#define TGL_CTX_ADDR_BANK_MASK    (0x1u << TGL_CTX_ADDR_BANK_SHIFT)
#define TGL_CTX_ADDR_FIELD_SHIFT  12
#define TGL_CTX_ADDR_FIELD_MASK   (0xFu << TGL_CTX_ADDR_FIELD_SHIFT)
#define TGL_CTX_ADDR_WORD_SHIFT   16
#define TGL_CTX_ADDR_WORD_MASK    (0xFFFu << TGL_CTX_ADDR_WORD_SHIFT)
#define TGL_CTX_FIELD_QH          0u
#define TGL_CTX_FIELD_TREE        1u
#define TGL_CTX_FIELD_LLR         2u
#define TGL_CTX_FIELD_ROT         3u
#define TGL_CTX_FIELD_TINV        4u
#define TGL_CTX_FIELD_STATUS      5u
#define TGL_CTX_FIELD_STATE       15u

/* CTX_DATA, field 5 */
#define TGL_CTX_STATUS_SWAPS_MASK 0xFFu
#define TGL_CTX_STATUS_CAP        (1u << 8)
#define TGL_CTX_STATUS_OVERFLOW   (1u << 9)
#define TGL_CTX_STATUS_DEGENERATE (1u << 10)

/* CTX_STATE */
#define TGL_CTX_STATE_MASK        0x3u
#define TGL_CTX_FREE              0u
#define TGL_CTX_BUSY              1u
#define TGL_CTX_READY             2u
#define TGL_CTX_OWNER_SHIFT       16
#define TGL_CTX_OWNER_MASK        (0x1FFu << TGL_CTX_OWNER_SHIFT)

static inline uint32_t tgl_job_cfg(uint32_t layers, uint32_t ports, uint32_t modulation, uint32_t k,
                                   uint32_t pass, uint32_t bank, uint32_t symbols)
{
    return (layers << TGL_JOB_CFG_LAYERS_SHIFT) | (ports << TGL_JOB_CFG_PORTS_SHIFT) |
           (modulation << TGL_JOB_CFG_MOD_SHIFT) | (k << TGL_JOB_CFG_K_SHIFT) |
           (pass << TGL_JOB_CFG_PASS_SHIFT) | (bank << TGL_JOB_CFG_BANK_SHIFT) |
           (symbols << TGL_JOB_CFG_SYMBOLS_SHIFT);
}

#endif
