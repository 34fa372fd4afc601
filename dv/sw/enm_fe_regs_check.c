#include <stdint.h>
#include <stdio.h>

#include "enm_fe_regs.h"

struct expect {
  const char *name;
  uint64_t header;
  uint64_t spec;
};

#define ROW(macro, value) {#macro, (uint64_t)(macro), (uint64_t)(value)}

/* field of bits high:low */
#define FIELD(high, low) ((uint64_t)((((uint64_t)1 << ((high) - (low) + 1)) - 1) << (low)))
#define BIT(n) ((uint64_t)1 << (n))

static const struct expect table[] = {
    /* offsets */
    ROW(ENM_FE_REG_VERSION, 0x000),
    ROW(ENM_FE_REG_CTRL, 0x004),
    ROW(ENM_FE_REG_STATUS, 0x008),
    ROW(ENM_FE_REG_CARRIER, 0x00C),
    ROW(ENM_FE_REG_THRESHOLD, 0x010),
    ROW(ENM_FE_REG_DOPPLER_TOL, 0x014),
    ROW(ENM_FE_REG_REPLICA_LEN, 0x018),
    ROW(ENM_FE_REG_REPLICA_ADDR, 0x01C),
    ROW(ENM_FE_REG_REPLICA_DATA, 0x020),
    ROW(ENM_FE_REG_REPLICA_COUNT, 0x024),
    ROW(ENM_FE_REG_REPLICA_K, 0x028),
    ROW(ENM_FE_REG_CLUSTER_SPAN, 0x02C),
    ROW(ENM_FE_REG_REF_RATIO, 0x030),
    ROW(ENM_FE_REG_SAMPLE_COUNT, 0x034),
    ROW(ENM_FE_REG_FILL, 0x038),
    ROW(ENM_FE_REG_IRQ_STATUS, 0x03C),
    ROW(ENM_FE_REG_IRQ_ENABLE, 0x040),
    ROW(ENM_FE_REG_COUNTER_CLEAR, 0x044),
    ROW(ENM_FE_REG_SYNCS, 0x048),
    ROW(ENM_FE_REG_UNPAIRED, 0x04C),
    ROW(ENM_FE_REG_BUSY, 0x050),
    ROW(ENM_FE_REG_CUT, 0x054),
    ROW(ENM_FE_REG_OVERRUN, 0x058),
    ROW(ENM_FE_REG_FORMAT_D(0), 0x080),
    ROW(ENM_FE_REG_FORMAT_L(0), 0x084),
    ROW(ENM_FE_REG_FORMAT_N(0), 0x088),
    ROW(ENM_FE_REG_FORMAT_D(7), 0x0F0),
    ROW(ENM_FE_REG_FORMAT_L(7), 0x0F4),
    ROW(ENM_FE_REG_FORMAT_N(7), 0x0F8),
    ROW(ENM_FE_NUM_CLASSES, 8),

    /* reset values */
    ROW(ENM_FE_VERSION_VALUE, 0x00010001),
    ROW(ENM_FE_CARRIER_RESET, 0x40000000),
    ROW(ENM_FE_THRESHOLD_RESET, 1100),
    ROW(ENM_FE_DOPPLER_TOL_RESET, 4211),
    ROW(ENM_FE_REPLICA_LEN_RESET, 64),
    ROW(ENM_FE_REPLICA_K_RESET, 1024),
    ROW(ENM_FE_CLUSTER_SPAN_RESET, 480),
    ROW(ENM_FE_REF_RATIO_RESET, 26090),
    ROW(ENM_FE_FORMAT_D0_RESET, 4096),
    ROW(ENM_FE_FORMAT_L0_RESET, 64),
    ROW(ENM_FE_FORMAT_N0_RESET, 2944),

    /* fields */
    ROW(ENM_FE_CTRL_ENABLE, BIT(0)),
    ROW(ENM_FE_STATUS_ACTIVE, BIT(0)),
    ROW(ENM_FE_STATUS_QUEUE_SHIFT, 1),
    ROW(ENM_FE_STATUS_QUEUE_MASK, FIELD(2, 1)),
    ROW(ENM_FE_STATUS_HIST_SHIFT, 3),
    ROW(ENM_FE_STATUS_HIST_MASK, FIELD(6, 3)),
    ROW(ENM_FE_STATUS_BURST, BIT(7)),
    ROW(ENM_FE_FIELD16_MASK, FIELD(15, 0)),
    ROW(ENM_FE_THRESHOLD_SCALE, BIT(16)),
    ROW(ENM_FE_DOPPLER_TOL_SCALE, BIT(20)),
    ROW(ENM_FE_REF_RATIO_SCALE, BIT(16)),
    ROW(ENM_FE_CLUSTER_SPAN_MIN, 8),
    ROW(ENM_FE_REPLICA_LEN_MASK, FIELD(10, 0)),
    ROW(ENM_FE_REPLICA_LEN_MIN, 64),
    ROW(ENM_FE_REPLICA_LEN_MAX, 1024),
    ROW(ENM_FE_REPLICA_ADDR_MASK, FIELD(9, 0)),
    ROW(ENM_FE_REPLICA_I_SHIFT, 0),
    ROW(ENM_FE_REPLICA_I_MASK, FIELD(7, 0)),
    ROW(ENM_FE_REPLICA_Q_SHIFT, 8),
    ROW(ENM_FE_REPLICA_Q_MASK, FIELD(15, 8)),
    ROW(ENM_FE_REPLICA_COUNT_MASK, FIELD(10, 0)),
    ROW(ENM_FE_FILL_MASK, FIELD(13, 0)),
    ROW(ENM_FE_FILL_MAX, 8192),
    ROW(ENM_FE_IRQ_SYNC, BIT(0)),
    ROW(ENM_FE_IRQ_UNPAIRED, BIT(1)),
    ROW(ENM_FE_IRQ_BUSY, BIT(2)),
    ROW(ENM_FE_IRQ_CUT, BIT(3)),
    ROW(ENM_FE_IRQ_OVERRUN, BIT(4)),
    ROW(ENM_FE_IRQ_ALL, FIELD(4, 0)),
    ROW(ENM_FE_COUNTER_MASK, FIELD(15, 0)),
    ROW(ENM_FE_COUNTER_MAX, 0xFFFF),
    ROW(ENM_FE_FORMAT_D_MASK, FIELD(12, 0)),
    ROW(ENM_FE_FORMAT_D_MIN, 64),
    ROW(ENM_FE_FORMAT_D_MAX, 6144),
    ROW(ENM_FE_FORMAT_L_MASK, FIELD(15, 0)),
    ROW(ENM_FE_FORMAT_N_MASK, FIELD(15, 0)),
    ROW(ENM_FE_HEADER_BEATS, 8),
    ROW(ENM_FE_HEADER_MARKER, 0xF5),
    ROW(ENM_FE_TUSER_START, BIT(0)),
    ROW(ENM_FE_TUSER_ABORT, BIT(1)),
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

  /* the maxima and reset values fit their fields */
  {
    const struct {
      const char *name;
      uint64_t value;
      uint64_t mask;
    } ranges[] = {
        {"REPLICA_LEN max", ENM_FE_REPLICA_LEN_MAX, ENM_FE_REPLICA_LEN_MASK},
        {"FORMAT_D max", ENM_FE_FORMAT_D_MAX, ENM_FE_FORMAT_D_MASK},
        {"FILL max", ENM_FE_FILL_MAX, ENM_FE_FILL_MASK},
        {"THRESHOLD reset", ENM_FE_THRESHOLD_RESET, ENM_FE_FIELD16_MASK},
        {"DOPPLER_TOL reset", ENM_FE_DOPPLER_TOL_RESET, ENM_FE_FIELD16_MASK},
        {"CLUSTER_SPAN reset", ENM_FE_CLUSTER_SPAN_RESET, ENM_FE_FIELD16_MASK},
        {"FORMAT_N0 reset", ENM_FE_FORMAT_N0_RESET, ENM_FE_FORMAT_N_MASK},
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

  printf("front end register header: %u checks, %u errors\n", checks, errors);
  return errors ? 1 : 0;
}
