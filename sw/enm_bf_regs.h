#ifndef ENM_BF_REGS_H
#define ENM_BF_REGS_H

#include <stdint.h>

/* register offsets */
#define ENM_BF_REG_VERSION          0x000u
#define ENM_BF_REG_CTRL             0x004u
#define ENM_BF_REG_COMMIT           0x008u
#define ENM_BF_REG_STATUS           0x00Cu
#define ENM_BF_REG_BEAM_MASK        0x010u
#define ENM_BF_REG_CHAN_MASK        0x014u
#define ENM_BF_REG_METER_WINDOW     0x018u
#define ENM_BF_REG_METER_SEQ        0x01Cu
#define ENM_BF_REG_IRQ_STATUS       0x020u
#define ENM_BF_REG_IRQ_ENABLE       0x024u
#define ENM_BF_REG_COUNTER_CLEAR    0x028u
#define ENM_BF_REG_OVERRUNS         0x030u
#define ENM_BF_REG_FRAME_ERRS       0x034u
#define ENM_BF_REG_DROPS            0x038u
#define ENM_BF_REG_CLIPS            0x03Cu
#define ENM_BF_REG_METER_CHAN_BASE  0x100u
#define ENM_BF_REG_METER_CHAN(c)    (ENM_BF_REG_METER_CHAN_BASE + 0x004u * (c))
#define ENM_BF_REG_METER_BEAM_BASE  0x140u
#define ENM_BF_REG_METER_BEAM(b)    (ENM_BF_REG_METER_BEAM_BASE + 0x004u * (b))
#define ENM_BF_REG_STEER_BASE       0x400u
#define ENM_BF_REG_STEER(b, c)      (ENM_BF_REG_STEER_BASE + 0x004u * (16u * (b) + (c)))

/* array */
#define ENM_BF_NUM_CHANNELS         16u
#define ENM_BF_NUM_BEAMS            8u

/* reset values */
#define ENM_BF_VERSION_VALUE        0x00000100u
#define ENM_BF_BEAM_MASK_RESET      0x000000FFu
#define ENM_BF_CHAN_MASK_RESET      0x0000FFFFu
#define ENM_BF_METER_WINDOW_RESET   10u
#define ENM_BF_STEER_RESET          0x08000000u

/* VERSION */
#define ENM_BF_VERSION_MAJOR_SHIFT  16u
#define ENM_BF_VERSION_MAJOR_MASK   0xFFFF0000u
#define ENM_BF_VERSION_MINOR_MASK   0x0000FFFFu

/* CTRL, COMMIT */
#define ENM_BF_CTRL_ENABLE          0x00000001u
#define ENM_BF_COMMIT_REQUEST       0x00000001u

/* STATUS */
#define ENM_BF_STATUS_PENDING       0x00000001u
#define ENM_BF_STATUS_BANK_VALID    0x00000002u
#define ENM_BF_STATUS_DRAINING      0x00000004u

/* BEAM_MASK, CHAN_MASK */
#define ENM_BF_BEAM_MASK_MASK       0x000000FFu
#define ENM_BF_CHAN_MASK_MASK       0x0000FFFFu

/* METER_WINDOW, METER_SEQ, METER_CHAN, METER_BEAM */
#define ENM_BF_METER_WINDOW_MASK    0x0000001Fu
#define ENM_BF_METER_WINDOW_MIN     4u
#define ENM_BF_METER_WINDOW_MAX     16u
#define ENM_BF_METER_SEQ_MASK       0x0000FFFFu
#define ENM_BF_METER_RESULT_MASK    0x7FFFFFFFu

/* IRQ_STATUS and IRQ_ENABLE causes */
#define ENM_BF_IRQ_OVERRUN          0x00000001u
#define ENM_BF_IRQ_FRAME_ERR        0x00000002u
#define ENM_BF_IRQ_DROP             0x00000004u
#define ENM_BF_IRQ_CLIP             0x00000008u
#define ENM_BF_IRQ_COMMIT_DONE      0x00000010u
#define ENM_BF_IRQ_METER_READY      0x00000020u
#define ENM_BF_IRQ_ALL              0x0000003Fu

/* COUNTER_CLEAR bits, one per counter */
#define ENM_BF_CLEAR_OVERRUNS       0x00000001u
#define ENM_BF_CLEAR_FRAME_ERRS     0x00000002u
#define ENM_BF_CLEAR_DROPS          0x00000004u
#define ENM_BF_CLEAR_CLIPS          0x00000008u
#define ENM_BF_CLEAR_ALL            0x0000000Fu

/* counters */
#define ENM_BF_COUNTER_MASK         0x0000FFFFu
#define ENM_BF_COUNTER_MAX          0xFFFFu

/* STEER: delay in 1/256 sample, weight Q1.15 */
#define ENM_BF_STEER_DELAY_SHIFT    0u
#define ENM_BF_STEER_DELAY_MASK     0x0000FFFFu
#define ENM_BF_STEER_DELAY_MAX      49152u
#define ENM_BF_STEER_DELAY_SCALE    256u
#define ENM_BF_STEER_WEIGHT_SHIFT   16u
#define ENM_BF_STEER_WEIGHT_MASK    0xFFFF0000u
#define ENM_BF_STEER_WEIGHT_SCALE   32768u
#define ENM_BF_STEER_ENTRY(delay, weight) \
  ((((uint32_t)(weight) << ENM_BF_STEER_WEIGHT_SHIFT) & ENM_BF_STEER_WEIGHT_MASK) | \
   ((uint32_t)(delay) & ENM_BF_STEER_DELAY_MASK))

/* output stream */
#define ENM_BF_TDEST_MASK           0x7u

#endif
