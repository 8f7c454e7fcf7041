/* Exuma-RTU register map, as seen on the APB4 slave. */
#ifndef XRT_REGS_H
#define XRT_REGS_H

#define XRT_CTRL                0x000u
#define XRT_CTRL_ENABLE         (1u << 0)
#define XRT_CTRL_INVALIDATE     (1u << 1)

#define XRT_STATUS              0x004u
#define XRT_STATUS_IDLE         (1u << 0)
#define XRT_STATUS_BIN_SHIFT    4
#define XRT_STATUS_BIN_MASK     (0x3FFu << XRT_STATUS_BIN_SHIFT) /* claimed bin buffer entries */
#define XRT_STATUS_SLOTS_SHIFT  16
#define XRT_STATUS_SLOTS_MASK   (0x1FFu << XRT_STATUS_SLOTS_SHIFT)

#define XRT_VERSION             0x008u
#define XRT_VERSION_VALUE       0x00010004u /* release 1.4 */

#define XRT_WINDOW_BASE_LO      0x010u
#define XRT_WINDOW_BASE_HI      0x014u
#define XRT_WINDOW_LIMIT_LO     0x018u
#define XRT_WINDOW_LIMIT_HI     0x01Cu
#define XRT_SPILL_BASE_LO       0x020u
#define XRT_SPILL_BASE_HI       0x024u
#define XRT_VISIT_LIMIT         0x028u

#define XRT_IRQ_ENABLE          0x030u
#define XRT_IRQ_STATUS          0x034u
#define XRT_IRQ_LOG             (1u << 0)

/* Saturating event counters, one per status code 2 to 16 */
#define XRT_ERR_COUNT_TIME      0x090u
#define XRT_ERR_COUNT(code) \
    ((code) == XRT_ST_BAD_TIME ? XRT_ERR_COUNT_TIME : 0x040u + 4u * (code))

#define XRT_LOG_STATUS          0x080u
#define XRT_LOG_ENTRIES_MASK    0x3Fu
#define XRT_LOG_DROPPED_SHIFT   16
#define XRT_LOG_HEAD0           0x084u
#define XRT_LOG_HEAD0_VALID     (1u << 31)
#define XRT_LOG_HEAD0_CODE(w)   (((w) >> 24) & 0x1Fu)
#define XRT_LOG_HEAD0_SLOT(w)   (((w) >> 16) & 0xFFu)
#define XRT_LOG_HEAD0_TAG(w)    ((w) & 0xFFFFu)
#define XRT_LOG_HEAD1           0x088u /* reading pops the head entry */

/* Ray coherence binning, writable at any time */
#define XRT_BIN_CTRL            0x0A0u
#define XRT_BIN_MODE_SHIFT      0
#define XRT_BIN_MODE_MASK       (0x3u << XRT_BIN_MODE_SHIFT)
#define XRT_BIN_MODE_OFF        0u
#define XRT_BIN_MODE_CELL       1u
#define XRT_BIN_MODE_CELL_OCTANT 2u
#define XRT_BIN_CELL_EXP_SHIFT  8
#define XRT_BIN_CELL_EXP_MASK   (0xFFu << XRT_BIN_CELL_EXP_SHIFT) /* signed */
#define XRT_BIN_CELL_EXP(w)     ((int)((((w) >> XRT_BIN_CELL_EXP_SHIFT) & 0xFFu) ^ 0x80u) - 128)
#define XRT_BIN_SKIP            0x0A4u
#define XRT_BIN_SKIP_MASK       0xFu
/* Reset values, the same as those of the RTL package */
#define XRT_BIN_CTRL_RESET      0x00000401u /* MODE = CELL, CELL_EXP = 4 */
#define XRT_BIN_SKIP_RESET      0xFu

#define XRT_PERF_CYCLES         0x0C0u
#define XRT_PERF_RAYS_ACCEPTED  0x0C4u
#define XRT_PERF_RAYS_RETIRED   0x0C8u
#define XRT_PERF_VISITS_BOX     0x0CCu
#define XRT_PERF_VISITS_TRI     0x0D0u
#define XRT_PERF_VISITS_XFORM   0x0D4u
#define XRT_PERF_CACHE_HITS     0x0D8u
#define XRT_PERF_CACHE_MISSES   0x0DCu
#define XRT_PERF_BIN_RAYS       0x0E0u /* rays written into the bin buffer */
#define XRT_PERF_BIN_TURNS      0x0E4u

/* Status codes of responses and log entries */
enum xrt_status {
    XRT_ST_HIT = 0,
    XRT_ST_MISS = 1,
    XRT_ST_BAD_ORIGIN = 2,
    XRT_ST_BAD_DIRECTION = 3,
    XRT_ST_ZERO_DIRECTION = 4,
    XRT_ST_BAD_INTERVAL = 5,
    XRT_ST_BAD_FLAGS = 6,
    XRT_ST_MASK_ZERO = 7,
    XRT_ST_VISIT_LIMIT = 8,
    XRT_ST_WINDOW = 9,
    XRT_ST_NESTED_INSTANCE = 10,
    XRT_ST_AXI_READ = 11,
    XRT_ST_AXI_WRITE = 12,
    XRT_ST_STACK_OVERFLOW = 13,
    XRT_ST_BAD_MATRIX = 14,
    XRT_ST_BAD_RESUME = 15,
    XRT_ST_BAD_TIME = 16
};

#endif
