#include <stdint.h>
#include <stdio.h>

#include "enm_bf_regs.h"

struct expect {
  const char *name;
  uint64_t header;
  uint64_t spec;
};

#define ROW(macro, value) {#macro, (uint64_t)(macro), (uint64_t)(value)}

/* field of bits high:low */
#define FIELD(high, low) ((uint64_t)((((uint64_t)1 << ((high) - (low) + 1)) - 1) << (low)))
#define BIT(n) ((uint64_t)1 << (n))

/* offsets that must hold at compile time */
_Static_assert(ENM_BF_REG_VERSION == 0x000u, "VERSION offset");
_Static_assert(ENM_BF_REG_CLIPS == 0x03Cu, "CLIPS offset");
_Static_assert(ENM_BF_REG_METER_BEAM(7) == 0x15Cu, "last METER_BEAM offset");
_Static_assert(ENM_BF_REG_STEER(7, 15) == 0x5FCu, "last STEER offset");
_Static_assert(ENM_BF_REG_METER_CHAN(ENM_BF_NUM_CHANNELS) == ENM_BF_REG_METER_BEAM(0),
               "beam results follow the channel results");
_Static_assert((ENM_BF_IRQ_ALL & ~0x3Fu) == 0, "six causes");

static const struct expect table[] = {
    /* offsets */
    ROW(ENM_BF_REG_VERSION, 0x000),
    ROW(ENM_BF_REG_CTRL, 0x004),
    ROW(ENM_BF_REG_COMMIT, 0x008),
    ROW(ENM_BF_REG_STATUS, 0x00C),
    ROW(ENM_BF_REG_BEAM_MASK, 0x010),
    ROW(ENM_BF_REG_CHAN_MASK, 0x014),
    ROW(ENM_BF_REG_METER_WINDOW, 0x018),
    ROW(ENM_BF_REG_METER_SEQ, 0x01C),
    ROW(ENM_BF_REG_IRQ_STATUS, 0x020),
    ROW(ENM_BF_REG_IRQ_ENABLE, 0x024),
    ROW(ENM_BF_REG_COUNTER_CLEAR, 0x028),
    ROW(ENM_BF_REG_OVERRUNS, 0x030),
    ROW(ENM_BF_REG_FRAME_ERRS, 0x034),
    ROW(ENM_BF_REG_DROPS, 0x038),
    ROW(ENM_BF_REG_CLIPS, 0x03C),
    ROW(ENM_BF_REG_METER_CHAN_BASE, 0x100),
    ROW(ENM_BF_REG_METER_CHAN(0), 0x100),
    ROW(ENM_BF_REG_METER_CHAN(1), 0x104),
    ROW(ENM_BF_REG_METER_CHAN(15), 0x13C),
    ROW(ENM_BF_REG_METER_BEAM_BASE, 0x140),
    ROW(ENM_BF_REG_METER_BEAM(0), 0x140),
    ROW(ENM_BF_REG_METER_BEAM(3), 0x14C),
    ROW(ENM_BF_REG_METER_BEAM(7), 0x15C),
    ROW(ENM_BF_REG_STEER_BASE, 0x400),
    ROW(ENM_BF_REG_STEER(0, 0), 0x400),
    ROW(ENM_BF_REG_STEER(0, 1), 0x404),
    ROW(ENM_BF_REG_STEER(0, 15), 0x43C),
    ROW(ENM_BF_REG_STEER(1, 0), 0x440),
    ROW(ENM_BF_REG_STEER(5, 9), 0x400 + 4 * (16 * 5 + 9)),
    ROW(ENM_BF_REG_STEER(7, 15), 0x5FC),
    ROW(ENM_BF_NUM_CHANNELS, 16),
    ROW(ENM_BF_NUM_BEAMS, 8),

    /* reset values */
    ROW(ENM_BF_VERSION_VALUE, 0x00000100),
    ROW(ENM_BF_BEAM_MASK_RESET, 0xFF),
    ROW(ENM_BF_CHAN_MASK_RESET, 0xFFFF),
    ROW(ENM_BF_METER_WINDOW_RESET, 10),
    ROW(ENM_BF_STEER_RESET, 0x08000000),

    /* fields */
    ROW(ENM_BF_VERSION_MAJOR_SHIFT, 16),
    ROW(ENM_BF_VERSION_MAJOR_MASK, FIELD(31, 16)),
    ROW(ENM_BF_VERSION_MINOR_MASK, FIELD(15, 0)),
    ROW(ENM_BF_CTRL_ENABLE, BIT(0)),
    ROW(ENM_BF_COMMIT_REQUEST, BIT(0)),
    ROW(ENM_BF_STATUS_PENDING, BIT(0)),
    ROW(ENM_BF_STATUS_BANK_VALID, BIT(1)),
    ROW(ENM_BF_STATUS_DRAINING, BIT(2)),
    ROW(ENM_BF_BEAM_MASK_MASK, FIELD(7, 0)),
    ROW(ENM_BF_CHAN_MASK_MASK, FIELD(15, 0)),
    ROW(ENM_BF_METER_WINDOW_MASK, FIELD(4, 0)),
    ROW(ENM_BF_METER_WINDOW_MIN, 4),
    ROW(ENM_BF_METER_WINDOW_MAX, 16),
    ROW(ENM_BF_METER_SEQ_MASK, FIELD(15, 0)),
    ROW(ENM_BF_METER_RESULT_MASK, FIELD(30, 0)),
    ROW(ENM_BF_IRQ_OVERRUN, BIT(0)),
    ROW(ENM_BF_IRQ_FRAME_ERR, BIT(1)),
    ROW(ENM_BF_IRQ_DROP, BIT(2)),
    ROW(ENM_BF_IRQ_CLIP, BIT(3)),
    ROW(ENM_BF_IRQ_COMMIT_DONE, BIT(4)),
    ROW(ENM_BF_IRQ_METER_READY, BIT(5)),
    ROW(ENM_BF_IRQ_ALL, FIELD(5, 0)),
    ROW(ENM_BF_CLEAR_OVERRUNS, BIT(0)),
    ROW(ENM_BF_CLEAR_FRAME_ERRS, BIT(1)),
    ROW(ENM_BF_CLEAR_DROPS, BIT(2)),
    ROW(ENM_BF_CLEAR_CLIPS, BIT(3)),
    ROW(ENM_BF_CLEAR_ALL, FIELD(3, 0)),
    ROW(ENM_BF_COUNTER_MASK, FIELD(15, 0)),
    ROW(ENM_BF_COUNTER_MAX, 0xFFFF),
    ROW(ENM_BF_STEER_DELAY_SHIFT, 0),
    ROW(ENM_BF_STEER_DELAY_MASK, FIELD(15, 0)),
    ROW(ENM_BF_STEER_DELAY_MAX, 49152),
    ROW(ENM_BF_STEER_DELAY_SCALE, 256),
    ROW(ENM_BF_STEER_WEIGHT_SHIFT, 16),
    ROW(ENM_BF_STEER_WEIGHT_MASK, FIELD(31, 16)),
    ROW(ENM_BF_STEER_WEIGHT_SCALE, BIT(15)),
    ROW(ENM_BF_STEER_ENTRY(0, 0x0800), 0x08000000),
    ROW(ENM_BF_STEER_ENTRY(49152, 0x7FFF), 0x7FFFC000),
    ROW(ENM_BF_STEER_ENTRY(1, 0xFFFF), 0xFFFF0001),
    ROW(ENM_BF_TDEST_MASK, FIELD(2, 0)),
};

int main(void) {
  unsigned checks = 0;
  unsigned errors = 0;

  for (size_t i = 0; i < sizeof table / sizeof table[0]; i++) {
    checks++;
    if (table[i].header != table[i].spec) {
      printf("%s is 0x%llx, the register map gives 0x%llx\n", table[i].name,
             (unsigned long long)table[i].header, (unsigned long long)table[i].spec);
      errors++;
    }
  }

  /* every pair of STEER has its own word, in the order beam then channel */
  for (unsigned b = 0; b < ENM_BF_NUM_BEAMS; b++) {
    for (unsigned c = 0; c < ENM_BF_NUM_CHANNELS; c++) {
      checks++;
      if (ENM_BF_REG_STEER(b, c) != 0x400u + 4u * (16u * b + c)) {
        printf("STEER(%u, %u) is 0x%x\n", b, c, (unsigned)ENM_BF_REG_STEER(b, c));
        errors++;
      }
    }
  }

  /* the limits and reset values fit their fields */
  {
    const struct {
      const char *name;
      uint64_t value;
      uint64_t mask;
    } ranges[] = {
        {"METER_WINDOW max", ENM_BF_METER_WINDOW_MAX, ENM_BF_METER_WINDOW_MASK},
        {"METER_WINDOW reset", ENM_BF_METER_WINDOW_RESET, ENM_BF_METER_WINDOW_MASK},
        {"BEAM_MASK reset", ENM_BF_BEAM_MASK_RESET, ENM_BF_BEAM_MASK_MASK},
        {"CHAN_MASK reset", ENM_BF_CHAN_MASK_RESET, ENM_BF_CHAN_MASK_MASK},
        {"STEER delay max", ENM_BF_STEER_DELAY_MAX, ENM_BF_STEER_DELAY_MASK},
        {"STEER reset", ENM_BF_STEER_RESET, ENM_BF_STEER_DELAY_MASK | ENM_BF_STEER_WEIGHT_MASK},
        {"counter max", ENM_BF_COUNTER_MAX, ENM_BF_COUNTER_MASK},
    };
    for (size_t i = 0; i < sizeof ranges / sizeof ranges[0]; i++) {
      checks++;
      if ((ranges[i].value & ~ranges[i].mask) != 0) {
        printf("%s 0x%llx does not fit its field\n", ranges[i].name,
               (unsigned long long)ranges[i].value);
        errors++;
      }
    }
  }

  /* the window reset lies in its range */
  checks++;
  if (ENM_BF_METER_WINDOW_RESET < ENM_BF_METER_WINDOW_MIN ||
      ENM_BF_METER_WINDOW_RESET > ENM_BF_METER_WINDOW_MAX) {
    printf("METER_WINDOW reset %u is outside its range\n", ENM_BF_METER_WINDOW_RESET);
    errors++;
  }

  printf("beamformer register header: %u checks, %u errors\n", checks, errors);
  return errors ? 1 : 0;
}
