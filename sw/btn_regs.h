#ifndef BTN_REGS_H
#define BTN_REGS_H

/* REGISTER ADDRESSES (byte offsets) */
#define BTN_REG_ID             0x0000u
#define BTN_REG_CTRL           0x0004u
#define BTN_REG_CT_WSEL        0x0008u
#define BTN_REG_COMMIT         0x000Cu
#define BTN_REG_COMMIT_STS     0x0010u
#define BTN_REG_ING_ABORT      0x0014u
#define BTN_REG_IRQ_STATUS     0x0018u
#define BTN_REG_IRQ_ENABLE     0x001Cu
#define BTN_REG_HDR_DROP0      0x0020u
#define BTN_REG_HDR_DROP1      0x0024u
#define BTN_REG_LEN_ERR0       0x0028u
#define BTN_REG_LEN_ERR1       0x002Cu
#define BTN_REG_CORE_PARK      0x0030u
#define BTN_REG_CORE_STS       0x0034u
#define BTN_REG_LBUF_OCC       0x0038u
#define BTN_REG_ROB_OCC        0x003Cu
#define BTN_REG_GOV_THR0       0x0040u
#define BTN_REG_GOV_THR1       0x0044u
#define BTN_REG_GOV_LIM0       0x0048u
#define BTN_REG_GOV_LIM1       0x004Cu
#define BTN_REG_GOV_STS        0x0050u
#define BTN_REG_DISP_WEIGHT    0x0054u
#define BTN_REG_RSV_LBUF       0x0058u
#define BTN_REG_RSV_CORE       0x005Cu
#define BTN_REG_RSV_ROB        0x0060u
#define BTN_REG_STAT_SNAP      0x0064u
#define BTN_REG_WIN_CFG        0x0068u
#define BTN_REG_WIN_MEAN0      0x006Cu
#define BTN_REG_WIN_MEAN1      0x0070u
#define BTN_REG_VERSION        0x0074u
#define BTN_REG_HARQ_FLUSH     0x0080u  /* btn_fh only */
#define BTN_REG_HARQ_VALID     0x0084u  /* btn_fh only */
#define BTN_REG_GOV_THR(s)     (BTN_REG_GOV_THR0 + (s) * 4u)
#define BTN_REG_GOV_LIM(s)     (BTN_REG_GOV_LIM0 + (s) * 4u)
#define BTN_REG_WIN_MEAN(s)    (BTN_REG_WIN_MEAN0 + (s) * 4u)

#define BTN_REG_CODE_BASE      0x0200u
#define BTN_REG_CODE_STRIDE    0x10u
#define BTN_REG_CODE_CFG(n)      (BTN_REG_CODE_BASE + (n) * BTN_REG_CODE_STRIDE + 0x0u)
#define BTN_REG_CODE_ORDER_LO(n) (BTN_REG_CODE_BASE + (n) * BTN_REG_CODE_STRIDE + 0x4u)
#define BTN_REG_CODE_ORDER_HI(n) (BTN_REG_CODE_BASE + (n) * BTN_REG_CODE_STRIDE + 0x8u)

#define BTN_REG_MCS_SHADOW_BASE 0x0400u
#define BTN_REG_MCS_ACTIVE_BASE 0x0500u
#define BTN_REG_MCS_SHADOW(s, e) (BTN_REG_MCS_SHADOW_BASE + (s) * 0x40u + (e) * 4u)
#define BTN_REG_MCS_ACTIVE(s, e) (BTN_REG_MCS_ACTIVE_BASE + (s) * 0x40u + (e) * 4u)

#define BTN_REG_STAT_BASE      0x1000u
#define BTN_REG_STAT(s, e, k) \
  (BTN_REG_STAT_BASE + (s) * 0x400u + (e) * 0x40u + (k) * 4u)

#define BTN_REG_CT_DATA_BASE   0x8000u
#define BTN_REG_CT_DATA(n, r, c) \
  (BTN_REG_CT_DATA_BASE + (n) * 0x1000u + (r) * 0x100u + (c) * 4u)

/* SIZES */
#define BTN_NUM_STREAMS   2u
#define BTN_MCS_ENTRIES   16u
#define BTN_NUM_BANKS     2u
#define BTN_NUM_COLS      40u
#define BTN_MIN_ROWS      4u
#define BTN_MAX_ROWS      10u
#define BTN_MAX_ROW_BLOCKS 32u
#define BTN_MAX_ITER      8u
#define BTN_BUF_SLOTS     16u
#define BTN_HARQ_PROCS    16u

/* ID */
#define BTN_ID_MAGIC_SHIFT   0u
#define BTN_ID_MAGIC_MASK    0x000000FFu
#define BTN_ID_MAGIC         0xB7u
#define BTN_ID_BUILD_SHIFT   8u
#define BTN_ID_BUILD_MASK    0x00000F00u
#define BTN_ID_BUILD_TRX     0u
#define BTN_ID_BUILD_RX2     1u
#define BTN_ID_BUILD_FH      2u
#define BTN_ID_Z_SHIFT       12u
#define BTN_ID_Z_MASK        0x000FF000u
#define BTN_ID_CORES_SHIFT   20u
#define BTN_ID_CORES_MASK    0x0FF00000u
#define BTN_ID_SLOTS_SHIFT   28u
#define BTN_ID_SLOTS_MASK    0xF0000000u

/* VERSION */
#define BTN_VERSION_MINOR_SHIFT 0u
#define BTN_VERSION_MINOR_MASK  0x000000FFu
#define BTN_VERSION_MAJOR_SHIFT 8u
#define BTN_VERSION_MAJOR_MASK  0x0000FF00u
#define BTN_VERSION_MAJOR       1u
#define BTN_VERSION_MINOR       0u

/* CTRL */
#define BTN_CTRL_ET_EN       0x00000001u

/* CT_WSEL */
#define BTN_CT_WSEL_MASK     0x00000003u
#define BTN_CT_WSEL_BANK0    0u
#define BTN_CT_WSEL_BANK1    1u
#define BTN_CT_WSEL_NONE     2u

/* COMMIT and COMMIT_STS */
#define BTN_COMMIT_STREAM(s)          (1u << (s))
#define BTN_COMMIT_STS_PENDING(s)     (1u << (s))
#define BTN_COMMIT_STS_OPEN(b)        (1u << (4u + (b)))
#define BTN_COMMIT_STS_ACTIVE(b)      (1u << (8u + (b)))
#define BTN_COMMIT_STS_REFERENCED(b)  (1u << (12u + (b)))

/* ING_ABORT */
#define BTN_ING_ABORT_STREAM(s)  (1u << (s))

/* IRQ_STATUS and IRQ_ENABLE */
#define BTN_IRQ_HDR_ERR(s)   (1u << (0u + (s)))
#define BTN_IRQ_LEN_ERR(s)   (1u << (2u + (s)))
#define BTN_IRQ_COMMIT(s)    (1u << (4u + (s)))
#define BTN_IRQ_WIN(s)       (1u << (6u + (s)))
#define BTN_IRQ_HARQ_MISS    (1u << 8u)  /* btn_fh only */
#define BTN_IRQ_ALL          0x000000FFu
#define BTN_IRQ_ALL_FH       0x000001FFu

/* CORE_PARK and CORE_STS */
#define BTN_CORE_PARK(c)         (1u << (c))
#define BTN_CORE_STS_PARKED(c)   (1u << (c))
#define BTN_CORE_STS_BUSY(c)     (1u << (16u + (c)))

/* LBUF_OCC */
#define BTN_LBUF_OCC_STREAM0_SHIFT  0u
#define BTN_LBUF_OCC_STREAM1_SHIFT  8u
#define BTN_LBUF_OCC_PEAK_SHIFT     16u
#define BTN_LBUF_OCC_FIELD_MASK     0x1Fu

/* ROB_OCC */
#define BTN_ROB_OCC_USED_SHIFT   0u
#define BTN_ROB_OCC_PEAK_SHIFT   16u
#define BTN_ROB_OCC_FIELD_MASK   0xFFu

/* GOV_THR0/1: threshold T_i of step i, 0 disables the step */
#define BTN_GOV_STEPS             4u
#define BTN_GOV_THR_SHIFT(i)      (8u * (i))
#define BTN_GOV_THR_FIELD_MASK    0x1Fu
#define BTN_GOV_THR_MAX           16u
#define BTN_GOV_THR_RESET         0x0F0D0B09u

/* GOV_LIM0/1: limit L_i of step i and the hysteresis in slots */
#define BTN_GOV_LIM_SHIFT(i)      (4u * (i))
#define BTN_GOV_LIM_FIELD_MASK    0xFu
#define BTN_GOV_LIM_MAX           8u
#define BTN_GOV_LIM_HYST_SHIFT    16u
#define BTN_GOV_LIM_HYST_MASK     0x000F0000u
#define BTN_GOV_LIM_RESET         0x00022346u

/* GOV_STS: current limit per stream */
#define BTN_GOV_STS_SHIFT(s)      (8u * (s))
#define BTN_GOV_STS_FIELD_MASK    0xFu
#define BTN_GOV_STS_RESET         0x00000808u

/* DISP_WEIGHT and the RSV_* reserves, one byte lane per stream */
#define BTN_STREAM_FIELD_SHIFT(s) (8u * (s))
#define BTN_DISP_WEIGHT_MASK      0xFu
#define BTN_DISP_WEIGHT_MIN       1u
#define BTN_DISP_WEIGHT_RESET     0x00000101u
#define BTN_RSV_LBUF_MASK         0x1Fu
#define BTN_RSV_LBUF_MAX          8u
#define BTN_RSV_LBUF_RESET        0x00000404u
#define BTN_RSV_CORE_MASK         0x3Fu
#define BTN_RSV_CORE_MAX(cores, slots) ((cores) * (slots) / 2u)
#define BTN_RSV_CORE_RESET        0x00000808u
#define BTN_RSV_ROB_MASK          0x7Fu
#define BTN_RSV_ROB_MAX(depth)    ((depth) / 2u)
#define BTN_RSV_ROB_RESET         0x00001010u

/* STAT_SNAP */
#define BTN_STAT_SNAP_TAKE        0x00000001u

/* WIN_CFG: LOG2N per stream, the window is 2^LOG2N frames */
#define BTN_WIN_CFG_SHIFT(s)      (8u * (s))
#define BTN_WIN_CFG_FIELD_MASK    0xFu
#define BTN_WIN_LOG2N_MAX         12u
#define BTN_WIN_CFG_RESET         0x00000606u

/* WIN_MEAN0/1: mean iterations with eight fraction bits, and windows completed */
#define BTN_WIN_MEAN_MASK         0x00000FFFu
#define BTN_WIN_MEAN_FRACTION_BITS 8u
#define BTN_WIN_MEAN_WINDOWS_SHIFT 16u
#define BTN_WIN_MEAN_WINDOWS_MASK 0xFFFF0000u

/* HARQ_FLUSH and HARQ_VALID: one bit per process */
#define BTN_HARQ_PROCESS(p)       (1u << (p))
#define BTN_HARQ_MASK             0x0000FFFFu

/* STAT counters, index k of BTN_REG_STAT(s, e, k) */
#define BTN_STAT_FRAMES           0u
#define BTN_STAT_PARITY_FAIL      1u
#define BTN_STAT_CORRECTED        2u
#define BTN_STAT_GOV_CUT          3u
#define BTN_STAT_BACKPRESSURE     4u
#define BTN_STAT_ITER(n)          (4u + (n))  /* n = 1 to 8 iterations */
#define BTN_STAT_COUNTERS         13u
#define BTN_STAT_COMBINED         13u  /* btn_fh, stream 0 only */
#define BTN_STAT_COMBINED_FAIL    14u
#define BTN_STAT_MISS             15u
#define BTN_STAT_FH_COUNTERS      16u

/* CODE[n] +0 */
#define BTN_CODE_ROWS_SHIFT     0u
#define BTN_CODE_ROWS_MASK      0x0000000Fu
#define BTN_CODE_OFFSET_SHIFT   4u
#define BTN_CODE_OFFSET_MASK    0x00000030u
#define BTN_CODE_VALID          0x80000000u

/* CODE[n] +4 and +8: four bits per layer */
#define BTN_CODE_LAYER_BITS     4u
#define BTN_CODE_ORDER_LO_LAYERS 8u

/* MCS_SHADOW and MCS_ACTIVE entries */
#define BTN_MCS_VALID            0x00000001u
#define BTN_MCS_BANK_SHIFT       1u
#define BTN_MCS_BANK_MASK        0x00000002u
#define BTN_MCS_CODE_SHIFT       2u
#define BTN_MCS_CODE_MASK        0x0000001Cu
#define BTN_MCS_PUNCT            0x00000020u
#define BTN_MCS_MAX_ITER_SHIFT   6u
#define BTN_MCS_MAX_ITER_MASK    0x000003C0u
#define BTN_MCS_SHORTEN_SHIFT    10u
#define BTN_MCS_SHORTEN_MASK     0x001FFC00u

#define BTN_MCS_ENTRY(valid, bank, code, punct, max_iter, shorten)      \
  ((((valid) ? 1u : 0u) << 0u) |                                       \
   (((bank) << BTN_MCS_BANK_SHIFT) & BTN_MCS_BANK_MASK) |              \
   (((code) << BTN_MCS_CODE_SHIFT) & BTN_MCS_CODE_MASK) |              \
   (((punct) ? 1u : 0u) << 5u) |                                       \
   (((max_iter) << BTN_MCS_MAX_ITER_SHIFT) & BTN_MCS_MAX_ITER_MASK) |  \
   (((shorten) << BTN_MCS_SHORTEN_SHIFT) & BTN_MCS_SHORTEN_MASK))

/* CT_DATA */
#define BTN_CT_DATA_SHIFT_MASK   0x0000007Fu
#define BTN_CT_DATA_NO_BLOCK     0x7Fu

#endif
