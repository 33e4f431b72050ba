/* Ningbo-GFB registers */
#ifndef NGB_REGS_H
#define NGB_REGS_H

#include <stdint.h>

/* Register value */
typedef uint32_t ngb_reg_t;

/* Register offsets and access, S for shadowed at START */
#define NGB_ID                0x000u /* RO */
#define NGB_CTRL              0x004u /* WO, reads 0 */
#define NGB_STATUS            0x008u /* RO */
#define NGB_IRQ_STATUS        0x00Cu /* W1C */
#define NGB_IRQ_ENABLE        0x010u /* RW */
#define NGB_KVALID            0x014u /* RW */
#define NGB_ERR_CAUSE         0x018u /* RO, any write clears the log */
#define NGB_ERR_ADDR          0x01Cu /* RO */
#define NGB_WIDTH             0x020u /* RW, S */
#define NGB_HEIGHT            0x024u /* RW, S */
#define NGB_VAR_THRESHOLD     0x028u /* RW, S */
#define NGB_COH_THRESHOLD     0x02Cu /* RW, S */
#define NGB_TARGET_DEV        0x030u /* RW, S */
#define NGB_DEFAULT_FREQ      0x034u /* RW, S */
#define NGB_OUT_SHIFT         0x038u /* RW, S */
#define NGB_OUT_OFFSET        0x03Cu /* RW, S */
#define NGB_FILL_VALUE        0x040u /* RW, S */
#define NGB_FRAME_BASE        0x044u /* RW, S, memory-attached build */
#define NGB_IMAGE_BASE        0x048u /* RW, S */
#define NGB_MAP_BASE          0x04Cu /* RW, S */
#define NGB_KERNEL_BASE       0x050u /* RW, memory-attached build */
#define NGB_MODE              0x054u /* RW, S */
#define NGB_ODD_BASE          0x058u /* RW, S */
#define NGB_ODD_SHIFT         0x05Cu /* RW, S */
#define NGB_ODD_KERNEL_BASE   0x060u /* RW, memory-attached build */
#define NGB_THIN_CTRL         0x064u /* RW, S */
#define NGB_BIN_BASE          0x068u /* RW, S */
#define NGB_SKEL_BASE         0x06Cu /* RW, S */
#define NGB_THIN_STATUS       0x070u /* RO */

/* APB byte address width, both kernel windows included */
#define NGB_APB_ADDR_WIDTH    15

/* Identification value, "NGB3", the low byte the revision */
#define NGB_ID_VALUE          0x4E474233u

/* CTRL commands, write exactly one */
#define NGB_CTRL_START        (1u << 0)
#define NGB_CTRL_ABORT        (1u << 1)
#define NGB_CTRL_KLOAD        (1u << 2)
#define NGB_CTRL_KLOAD_ODD    (1u << 3)

/* STATUS fields */
#define NGB_STATUS_BUSY       (1u << 0)
#define NGB_STATUS_KLOAD_BUSY (1u << 1)
#define NGB_STATUS_KVALID     (1u << 2)
#define NGB_STATUS_STOPPED    (1u << 3)
#define NGB_STATUS_PHASE_SHIFT 4
#define NGB_STATUS_PHASE_MASK (0xFu << NGB_STATUS_PHASE_SHIFT)
#define NGB_STATUS_KVALID_ODD (1u << 8)

/* Phase codes in STATUS.PHASE */
#define NGB_PHASE_IDLE        0u
#define NGB_PHASE_CHECK       1u
#define NGB_PHASE_FILL        2u
#define NGB_PHASE_PASS1       3u
#define NGB_PHASE_FIELD       4u
#define NGB_PHASE_PASS2       5u
#define NGB_PHASE_FILLIN      6u
#define NGB_PHASE_PASS3       7u
#define NGB_PHASE_DRAIN       8u
#define NGB_PHASE_ABORT       9u
#define NGB_PHASE_KLOAD       10u
#define NGB_PHASE_PASS4       11u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define NGB_IRQ_DONE          (1u << 0)
#define NGB_IRQ_ERROR         (1u << 1)
#define NGB_IRQ_ABORTED       (1u << 2)
#define NGB_IRQ_KLOAD_DONE    (1u << 3)
#define NGB_IRQ_MASK          0xFu

/* KVALID fields, one per kernel set */
#define NGB_KVALID_EVEN       (1u << 0)
#define NGB_KVALID_ODD        (1u << 1)
#define NGB_KVALID_VALID      NGB_KVALID_EVEN /* name of the even bit before the odd set */

/* MODE fields */
#define NGB_MODE_BLEND        (1u << 0)
#define NGB_MODE_QUAD         (1u << 1)
#define NGB_MODE_THIN         (1u << 2)

/* THIN_CTRL fields */
#define NGB_THIN_CTRL_THRESHOLD_SHIFT 0
#define NGB_THIN_CTRL_THRESHOLD_MASK  0x000000FFu
#define NGB_THIN_CTRL_POLARITY        (1u << 8)
#define NGB_THIN_CTRL_MAX_ITER_SHIFT  16
#define NGB_THIN_CTRL_MAX_ITER_MASK   0x000F0000u
#define NGB_THIN_MAX_ITERATIONS       15u

/* THIN_STATUS fields */
#define NGB_THIN_STATUS_ITERATIONS_SHIFT 0
#define NGB_THIN_STATUS_ITERATIONS_MASK  0x0000000Fu
#define NGB_THIN_STATUS_CONVERGED        (1u << 8)

/* ERR_CAUSE fields */
#define NGB_ERR_CAUSE_SHIFT   0
#define NGB_ERR_CAUSE_MASK    (0xFu << NGB_ERR_CAUSE_SHIFT)
#define NGB_ERR_OVERFLOW      (1u << 8)

/* Error causes */
#define NGB_CAUSE_NONE        0u
#define NGB_CAUSE_SIZE        1u
#define NGB_CAUSE_ALIGN       2u
#define NGB_CAUSE_KERNELS     3u
#define NGB_CAUSE_READ        4u
#define NGB_CAUSE_KERNEL_READ 5u
#define NGB_CAUSE_WRITE       6u
#define NGB_CAUSE_FRAME       7u
#define NGB_CAUSE_PROTOCOL    8u

/* Job register field masks */
#define NGB_WIDTH_MASK         0x1FFu
#define NGB_HEIGHT_MASK        0x1FFu
#define NGB_VAR_THRESHOLD_MASK 0xFFFFu
#define NGB_COH_THRESHOLD_MASK 0xFFu
#define NGB_TARGET_DEV_MASK    0xFFu
#define NGB_DEFAULT_FREQ_MASK  0x7u
#define NGB_OUT_SHIFT_MASK     0x1Fu
#define NGB_ODD_SHIFT_MASK     0x1Fu
#define NGB_OUT_OFFSET_MASK    0xFFu
#define NGB_FILL_VALUE_MASK    0xFFu
#define NGB_BASE_ALIGN_MASK    0x7u

/* Cycle counters, read-only */
#define NGB_CYCLES_JOB        0x080u
#define NGB_CYCLES_FILL       0x084u
#define NGB_CYCLES_PASS1      0x088u
#define NGB_CYCLES_FIELD      0x08Cu
#define NGB_CYCLES_PASS2      0x090u
#define NGB_CYCLES_FILLIN     0x094u
#define NGB_CYCLES_PASS3      0x098u
#define NGB_CYCLES_DRAIN      0x09Cu

/* Pass 3 cycles spent waiting for a coefficient load, read-only, 0 in plain mode */
#define NGB_LOAD_WAITS        0x0A0u

/* Pass 4 cycles, read-only */
#define NGB_CYCLES_PASS4      0x0A4u

/* Clock-enable counters, read-only, one per unit. Units 0 to 9 come first, then
   the gabor gates, then the thinning unit, which the macro also finds. */
#define NGB_ENABLES(unit)     ((unit) == NGB_UNIT_THIN ? NGB_ENABLES_THIN : 0x0C0u + 4u * (unit))
#define NGB_UNIT_FILL         0u
#define NGB_UNIT_FBUF         1u
#define NGB_UNIT_GRAD         2u
#define NGB_UNIT_ORIENT       3u
#define NGB_UNIT_SEGM         4u
#define NGB_UNIT_FREQ         5u
#define NGB_UNIT_KBANK        6u
#define NGB_UNIT_GABOR        7u
#define NGB_UNIT_WDMA         8u
#define NGB_UNIT_BMAP         9u
#define NGB_UNIT_THIN         10u
#define NGB_ENABLES_TREE      0x0E8u
#define NGB_ENABLES_NORM      0x0ECu
#define NGB_ENABLES_THIN      0x0F0u

/* Kernel windows, sensor-attached build only, one per kernel set */
#define NGB_KWINDOW_BASE      0x2000u
#define NGB_KWINDOW_ODD_BASE  0x4000u
#define NGB_KWINDOW_BYTES     6400u
#define NGB_KWINDOW_WORD(q, w) (NGB_KWINDOW_BASE + 16u * (10u * (q) + (w)))
#define NGB_KWINDOW_ODD_WORD(q, w) (NGB_KWINDOW_ODD_BASE + 16u * (10u * (q) + (w)))
#define NGB_KERNEL_COUNT      40u
#define NGB_KERNEL_WORDS      10u

#endif
