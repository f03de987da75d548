/* Chindwin-NPU register map */

#ifndef CHW_REGS_H
#define CHW_REGS_H

#include <stdint.h>

/* Register offsets */
#define CHW_ID                 0x000u
#define CHW_CAPS               0x004u
#define CHW_CTRL               0x008u
#define CHW_STATUS             0x00Cu
#define CHW_IRQ_STATUS         0x010u
#define CHW_IRQ_ENABLE         0x014u
#define CHW_JOB_ADDR_LO        0x020u
#define CHW_JOB_ADDR_HI        0x024u
#define CHW_JOB_PUSH           0x028u
#define CHW_CPL_STATUS         0x030u
#define CHW_CPL_INDEX          0x034u
#define CHW_CPL_ADDR_LO        0x038u
#define CHW_CPL_ADDR_HI        0x03Cu
#define CHW_CPL_POP            0x040u
#define CHW_MODE_FLOOR         0x050u
#define CHW_ALERT_MODE         0x054u
#define CHW_ALERT_HOLDOFF      0x058u
#define CHW_FAULT_INFO         0x060u
#define CHW_FAULT_TILE         0x064u
#define CHW_FAULT_POP          0x068u
#define CHW_FAULT_PASS         0x06Cu
#define CHW_CNT_ECC_CORR       0x080u
#define CHW_CNT_ECC_UNCORR     0x084u
#define CHW_CNT_MISMATCH       0x088u
#define CHW_CNT_VOTE_CORR      0x08Cu
#define CHW_CNT_REPLAY         0x090u
#define CHW_CNT_ESCALATE       0x094u
#define CHW_CNT_UNCORR_TILE    0x098u
#define CHW_CNT_SELFTEST_FAIL  0x09Cu
#define CHW_CNT_QUEUE_REFUSED  0x0A0u
#define CHW_CNT_FAULT_DROPPED  0x0A4u
#define CHW_CNT_REPAIR         0x0A8u
#define CHW_CNT_MAP_CORR       0x0ACu
#define CHW_ECC_ADDR           0x0B0u
#define CHW_AXI_ATTR           0x0C0u
#define CHW_PERF_JOB_CYCLES    0x0D0u
#define CHW_PERF_LAYER_CYCLES  0x0D4u
#define CHW_SELFTEST_CTRL      0x0E0u
#define CHW_SELFTEST_INTERVAL  0x0E4u
#define CHW_SELFTEST_STATUS    0x0E8u
#define CHW_SELFTEST_SIG       0x0ECu
#define CHW_SCRUB_INTERVAL     0x0F0u
#define CHW_SCRUB_INTERVAL_ALERT 0x0F4u
#define CHW_SCRUB_SWEEPS       0x0F8u
#define CHW_FAULT_WINDOW       0x100u
#define CHW_FAULT_THRESHOLD    0x104u
#define CHW_REPAIR_CTRL        0x110u
#define CHW_REPAIR_STATUS      0x114u
#define CHW_REPAIR_FAIL_MAP    0x118u

#define CHW_ID_VALUE           0x43485731u

/* CAPS fields */
#define CHW_CAPS_DIM_MASK      0x000000FFu
#define CHW_CAPS_TRIPLE        (1u << 8)
#define CHW_CAPS_INT4          (1u << 9)
#define CHW_CAPS_DEPTHWISE     (1u << 10)
#define CHW_CAPS_SPARE_PAIR    (1u << 11)
#define CHW_CAPS_HOLD_SHIFT    16
#define CHW_CAPS_QUEUE_SHIFT   20

/* CTRL fields */
#define CHW_CTRL_ENABLE        (1u << 0)
#define CHW_CTRL_STOP          (1u << 1)
#define CHW_CTRL_LAYER_REPLAY  (1u << 2)
#define CHW_CTRL_RESUME        (1u << 8)
#define CHW_CTRL_FLUSH         (1u << 9)

/* STATUS fields */
#define CHW_STATUS_IDLE        (1u << 0)
#define CHW_STATUS_HALTED      (1u << 1)
#define CHW_STATUS_INIT_DONE   (1u << 2)
#define CHW_STATUS_RAD_ALERT   (1u << 3)
#define CHW_STATUS_MODE_SHIFT  4
#define CHW_STATUS_MODE_MASK   (3u << 4)
#define CHW_STATUS_BUSY        (1u << 6)
#define CHW_STATUS_JOBQ_SHIFT  8
#define CHW_STATUS_CPLQ_SHIFT  12
#define CHW_STATUS_FLTQ_SHIFT  16
#define CHW_STATUS_MSTATE_SHIFT 20
#define CHW_STATUS_MSTATE_MASK (7u << 20)
#define CHW_STATUS_SELFTEST_BUSY (1u << 23)

/* STATUS.MODE_STATE values */
#define CHW_MSTATE_RUN         0u
#define CHW_MSTATE_QUIESCE     1u
#define CHW_MSTATE_DRAIN       2u
#define CHW_MSTATE_REGROUP     3u
#define CHW_MSTATE_RESUME      4u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define CHW_IRQ_JOB_DONE       (1u << 0)
#define CHW_IRQ_JOB_ABORT      (1u << 1)
#define CHW_IRQ_FAULT          (1u << 2)
#define CHW_IRQ_ECC_CORR       (1u << 3)
#define CHW_IRQ_ECC_UNCORR     (1u << 4)
#define CHW_IRQ_QUEUE_REFUSED  (1u << 5)
#define CHW_IRQ_REPAIR_DONE    (1u << 6)
#define CHW_IRQ_REPAIR_FAIL    (1u << 7)

/* JOB_PUSH fields */
#define CHW_JOB_PUSH_VALUE(count, id) (((uint32_t)(count) & 0xFFFFu) | (((uint32_t)(id) & 0xFFu) << 16))

/* CPL_STATUS fields */
#define CHW_CPL_VALID          (1u << 31)
#define CHW_CPL_ID(v)          (((v) >> 16) & 0xFFu)
#define CHW_CPL_CODE(v)        ((v) & 0xFu)

/* Completion status codes */
#define CHW_CPL_OK             0u
#define CHW_CPL_BUS_ERROR      1u
#define CHW_CPL_POISON         2u
#define CHW_CPL_DESC_ERROR     3u
#define CHW_CPL_MISMATCH       4u
#define CHW_CPL_SELFTEST       5u
#define CHW_CPL_RANGE_ERROR    6u
#define CHW_CPL_MAP_ERROR      7u

/* Modes */
#define CHW_MODE_PERF          0u
#define CHW_MODE_DUAL          1u
#define CHW_MODE_TRIPLE        2u

/* FAULT_INFO fields */
#define CHW_FAULT_VALID        (1u << 31)
#define CHW_FAULT_MODE(v)      (((v) >> 16) & 0x3u)
#define CHW_FAULT_EXTRA(v)     (((v) >> 10) & 0x3Fu)
#define CHW_FAULT_COL(v)       (((v) >> 5) & 0x1Fu)
#define CHW_FAULT_ROW(v)       ((v) & 0x1Fu)

/* SELFTEST_CTRL and SELFTEST_STATUS fields */
#define CHW_SELFTEST_START     (1u << 0)
#define CHW_SELFTEST_PERIODIC  (1u << 1)
#define CHW_SELFTEST_DONE      (1u << 0)
#define CHW_SELFTEST_FAIL      (1u << 1)
#define CHW_SELFTEST_RUNNING   (1u << 2)
#define CHW_SELFTEST_TIMEOUT   (1u << 3)
#define CHW_SELFTEST_SUBPASS(v) (((v) >> 4) & 0x7u)
#define CHW_SELFTEST_ABANDONED (1u << 7)
#define CHW_SELFTEST_PASSES(v) (((v) >> 8) & 0xFFu)

/* FAULT_PASS fields, zero in a record of a job tile */
#define CHW_FAULT_PASS_LAST_JOB(v)   ((v) & 0xFFu)
#define CHW_FAULT_PASS_LAST_JOB_VALID (1u << 8)
#define CHW_FAULT_PASS_PAIR(v)       (((v) >> 16) & 0x1Fu)
#define CHW_FAULT_PASS_PAIR_VALID    (1u << 21)

/* REPAIR_CTRL fields */
#define CHW_REPAIR_AUTO        (1u << 0)
#define CHW_REPAIR_MAP_SKIP    (1u << 1)
#define CHW_REPAIR_MAP_PAIR(p) (((uint32_t)(p) & 0x1Fu) << 8)
#define CHW_REPAIR_MAP_WRITE   (1u << 16)
#define CHW_REPAIR_CLEAR       (1u << 17)

/* REPAIR_STATUS fields */
#define CHW_REPAIR_IN_USE      (1u << 0)
#define CHW_REPAIR_SOURCE(v)   (((v) >> 1) & 0x3u)
#define CHW_REPAIR_PENDING     (1u << 3)
#define CHW_REPAIR_CONFIRMING  (1u << 4)
#define CHW_REPAIR_SPARE_BAD   (1u << 5)
#define CHW_REPAIR_FAILED      (1u << 6)
#define CHW_REPAIR_DROPPED     (1u << 7)
#define CHW_REPAIR_PAIR(v)     (((v) >> 8) & 0x1Fu)
#define CHW_REPAIR_PENDING_SKIP (1u << 13)
#define CHW_REPAIR_PENDING_SOURCE(v) (((v) >> 14) & 0x3u)
#define CHW_REPAIR_PENDING_PAIR(v) (((v) >> 16) & 0x1Fu)
#define CHW_REPAIR_TRIAL_PAIR(v) (((v) >> 24) & 0x1Fu)
#define CHW_REPAIR_TRIAL_RAN   (1u << 29)
#define CHW_REPAIR_MAP_ERROR   (1u << 30)

/* REPAIR_STATUS.SOURCE and PENDING_SOURCE values */
#define CHW_REPAIR_SRC_NONE    0u
#define CHW_REPAIR_SRC_AUTO    1u
#define CHW_REPAIR_SRC_SW      2u
#define CHW_REPAIR_SRC_RELOAD  3u

/* REPAIR_FAIL_MAP fields */
#define CHW_REPAIR_FAIL_PAIRS(v) ((v) & 0x1FFFFu)
#define CHW_REPAIR_TRIAL_FAIL  (1u << 31)

/* Fault record layer id of a failed self-test */
#define CHW_SELFTEST_LAYER_ID  0xFFFFu

/* FAULT_THRESHOLD fields */
#define CHW_FAULT_THRESHOLD_VALUE(dual, triple) \
  (((uint32_t)(dual) & 0xFFu) | (((uint32_t)(triple) & 0xFFu) << 8))

/* Descriptor opcodes and word 0 fields */
#define CHW_OP_LOAD            1u
#define CHW_OP_STORE           2u
#define CHW_OP_CONV            3u
#define CHW_OP_DWCONV          4u
#define CHW_DESC_WAIT          (1u << 4)
#define CHW_DESC_MIN_MODE(m)   (((uint32_t)(m) & 0x3u) << 5)
#define CHW_DESC_INT4          (1u << 7)
#define CHW_DESC_LAYER_ID(id)  (((uint32_t)(id) & 0xFFFFu) << 16)

/* Transfer descriptor */
struct chw_xfer_desc {
  uint32_t word0;
  uint32_t mem_addr_lo;
  uint32_t mem_addr_hi;
  uint32_t spad_addr;
  uint32_t run_bytes;
  uint32_t counts;        /* COUNT1 [15:0], COUNT2 [31:16] */
  uint32_t mem_stride1;
  uint32_t mem_stride2;
  uint32_t spad_stride1;
  uint32_t spad_stride2;
  uint32_t reserved[6];
};

/* Compute descriptor */
struct chw_conv_desc {
  uint32_t word0;
  uint32_t in_base;
  uint32_t in_dims;       /* IN_H [9:0], IN_W [25:16] */
  uint32_t in_row_pitch;
  uint32_t in_pitch_cin;  /* IN_PITCH [15:0], C_IN [27:16] */
  uint32_t kernel;        /* KH, KW, STRIDE2, pads, PAD_VALUE */
  uint32_t out_dims;      /* OUT_H [9:0], OUT_W [25:16] */
  uint32_t c_out;
  uint32_t wgt_base;
  uint32_t wgt_pitch;
  uint32_t out_base;
  uint32_t out_pitch;
  uint32_t out_row_pitch;
  uint32_t param_base;
  uint32_t post;          /* OUT_ZP, CLAMP_LO, CLAMP_HI, OUT_FMT, POOL, POOL3, POOL_STRIDE2, RES_EN */
  uint32_t reserved;
};

/* Kernel word fields */
#define CHW_KERNEL(kh, kw, stride2, pt, pb, pl, pr, pad) \
  (((uint32_t)(kh) & 7u) | (((uint32_t)(kw) & 7u) << 3) | (((uint32_t)(stride2) & 1u) << 6) | \
   (((uint32_t)(pt) & 3u) << 8) | (((uint32_t)(pb) & 3u) << 10) | (((uint32_t)(pl) & 3u) << 12) | \
   (((uint32_t)(pr) & 3u) << 14) | (((uint32_t)(pad) & 0xFFu) << 16))

/* Post word fields */
#define CHW_FMT_INT8           0u
#define CHW_FMT_INT4           1u
#define CHW_FMT_INT32          2u
#define CHW_POOL_NONE          0u
#define CHW_POOL_MAX           1u
#define CHW_POOL_AVG           2u
#define CHW_POST(zp, lo, hi, fmt, pool, pool3, pool_s2, res_en) \
  (((uint32_t)(zp) & 0xFFu) | (((uint32_t)(lo) & 0xFFu) << 8) | (((uint32_t)(hi) & 0xFFu) << 16) | \
   (((uint32_t)(fmt) & 3u) << 24) | (((uint32_t)(pool) & 3u) << 26) | (((uint32_t)(pool3) & 1u) << 28) | \
   (((uint32_t)(pool_s2) & 1u) << 29) | (((uint32_t)(res_en) & 1u) << 30))

#endif
