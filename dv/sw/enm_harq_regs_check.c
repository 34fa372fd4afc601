#include <stdio.h>
#include <stdint.h>

#include "enm_harq_regs.h"

struct expect {
  const char *name;
  uint64_t header;
  uint64_t spec;
};

#define ROW(macro, value) {#macro, (uint64_t)(macro), (uint64_t)(value)}

/* field of bits high:low */
#define FIELD(high, low) ((uint64_t)((((uint64_t)1 << ((high) - (low) + 1)) - 1) << (low)))

static const struct expect table[] = {
    /* offsets */
    ROW(ENM_REG_VERSION, 0x000),
    ROW(ENM_REG_MAX_TX, 0x008),
    ROW(ENM_REG_LIFETIME, 0x00C),
    ROW(ENM_REG_TICK_DIV, 0x010),
    ROW(ENM_REG_SHARE, 0x014),
    ROW(ENM_REG_IRQ_STATUS, 0x018),
    ROW(ENM_REG_IRQ_ENABLE, 0x01C),
    ROW(ENM_REG_POOL, 0x020),
    ROW(ENM_REG_MALFORMED, 0x024),
    ROW(ENM_REG_TX_ERROR, 0x028),
    ROW(ENM_REG_NOTICE_LOST, 0x02C),
    ROW(ENM_REG_COUNTER_CLEAR, 0x030),
    ROW(ENM_REG_FLUSH, 0x034),
    ROW(ENM_REG_LINK_COUNTER_BASE, 0x100),
    ROW(ENM_REG_LINK_COUNTER_STRIDE, 0x040),

    /* reset values */
    ROW(ENM_VERSION_VALUE, 0x00010001),
    ROW(ENM_MAX_TX_RESET, 5),
    ROW(ENM_LIFETIME_RESET, 30000),
    ROW(ENM_TICK_DIV_RESET, 96000),
    ROW(ENM_SHARE_RESET, 2),
    ROW(ENM_IRQ_STATUS_RESET, 0),
    ROW(ENM_IRQ_ENABLE_RESET, 0),
    ROW(ENM_POOL_RESET, 0),
    ROW(ENM_FLUSH_RESET, 0),

    /* fields and ranges */
    ROW(ENM_VERSION_MINOR_SHIFT, 0),
    ROW(ENM_VERSION_MINOR_MASK, FIELD(15, 0)),
    ROW(ENM_VERSION_MAJOR_SHIFT, 16),
    ROW(ENM_VERSION_MAJOR_MASK, FIELD(31, 16)),
    ROW(ENM_MAX_TX_SHIFT, 0),
    ROW(ENM_MAX_TX_MASK, FIELD(3, 0)),
    ROW(ENM_MAX_TX_MIN, 1),
    ROW(ENM_MAX_TX_MAX, 15),
    ROW(ENM_LIFETIME_SHIFT, 0),
    ROW(ENM_LIFETIME_MASK, FIELD(15, 0)),
    ROW(ENM_LIFETIME_MIN, 1),
    ROW(ENM_LIFETIME_MAX, 65535),
    ROW(ENM_TICK_DIV_SHIFT, 0),
    ROW(ENM_TICK_DIV_MASK, FIELD(23, 0)),
    ROW(ENM_TICK_DIV_MIN, 1),
    ROW(ENM_TICK_DIV_MAX, 16777215),
    ROW(ENM_SHARE_SHIFT, 0),
    ROW(ENM_SHARE_MASK, FIELD(5, 0)),
    ROW(ENM_SHARE_MAX, 32),
    ROW(ENM_POOL_USED_SHIFT, 0),
    ROW(ENM_POOL_USED_MASK, FIELD(5, 0)),
    ROW(ENM_POOL_HIGH_SHIFT, 8),
    ROW(ENM_POOL_HIGH_MASK, FIELD(13, 8)),
    ROW(ENM_COUNTER_MASK, FIELD(15, 0)),
    ROW(ENM_COUNTER_MAX, 0xFFFF),
    ROW(ENM_COUNTER_CLEAR_GO, FIELD(0, 0)),
    ROW(ENM_FLUSH_LINK_SHIFT, 0),
    ROW(ENM_FLUSH_LINK_MASK, FIELD(2, 0)),
    ROW(ENM_FLUSH_GO_SHIFT, 8),
    ROW(ENM_FLUSH_GO, FIELD(8, 8)),
    ROW(ENM_FLUSH_BUSY, FIELD(8, 8)),

    /* interrupt causes */
    ROW(ENM_IRQ_MALFORMED_BIT, 0),
    ROW(ENM_IRQ_TX_ERROR_BIT, 1),
    ROW(ENM_IRQ_TIMEOUT_BIT, 2),
    ROW(ENM_IRQ_FAIL_BIT, 3),
    ROW(ENM_IRQ_BUSY_BIT, 4),
    ROW(ENM_IRQ_LATE_BIT, 5),
    ROW(ENM_IRQ_NOTICE_LOST_BIT, 6),
    ROW(ENM_IRQ_DELIVERED_BIT, 7),
    ROW(ENM_IRQ_MALFORMED, FIELD(0, 0)),
    ROW(ENM_IRQ_TX_ERROR, FIELD(1, 1)),
    ROW(ENM_IRQ_TIMEOUT, FIELD(2, 2)),
    ROW(ENM_IRQ_FAIL, FIELD(3, 3)),
    ROW(ENM_IRQ_BUSY, FIELD(4, 4)),
    ROW(ENM_IRQ_LATE, FIELD(5, 5)),
    ROW(ENM_IRQ_NOTICE_LOST, FIELD(6, 6)),
    ROW(ENM_IRQ_DELIVERED, FIELD(7, 7)),
    ROW(ENM_IRQ_ALL, FIELD(7, 0)),

    /* per-link counters */
    ROW(ENM_NUM_LINKS, 8),
    ROW(ENM_NUM_LINK_COUNTERS, 13),
    ROW(ENM_CNT_DELIVERED, 0),
    ROW(ENM_CNT_FAILED, 1),
    ROW(ENM_CNT_TIMEOUT, 2),
    ROW(ENM_CNT_NACK, 3),
    ROW(ENM_CNT_LATE, 4),
    ROW(ENM_CNT_DUP, 5),
    ROW(ENM_CNT_BUSY, 6),
    ROW(ENM_CNT_ERASED, 7),
    ROW(ENM_CNT_ABANDONED, 8),
    ROW(ENM_CNT_RANK1, 9),
    ROW(ENM_CNT_RANK2, 10),
    ROW(ENM_CNT_RANK3, 11),
    ROW(ENM_CNT_RANK4, 12),
};

int main(void) {
  unsigned errors = 0;
  unsigned checks = 0;

  for (size_t i = 0; i < sizeof table / sizeof table[0]; i++) {
    checks++;
    if (table[i].header != table[i].spec) {
      printf("%s is 0x%llx, the register map gives 0x%llx\n", table[i].name,
             (unsigned long long)table[i].header, (unsigned long long)table[i].spec);
      errors++;
    }
  }

  /* every counter address, indices 13 to 15 included */
  for (unsigned link = 0; link < 8; link++) {
    for (unsigned index = 0; index < 16; index++) {
      uint64_t address = (uint64_t)ENM_REG_LINK_COUNTER(link, index);
      checks++;
      if (address != 0x100u + 0x40u * link + 4u * index) {
        printf("ENM_REG_LINK_COUNTER(%u, %u) is 0x%llx\n", link, index,
               (unsigned long long)address);
        errors++;
      }
    }
  }

  /* the masks sit at their shifts */
  {
    const struct {
      const char *name;
      uint64_t mask;
      uint64_t shift;
    } fields[] = {
        {"VERSION minor", ENM_VERSION_MINOR_MASK, ENM_VERSION_MINOR_SHIFT},
        {"VERSION major", ENM_VERSION_MAJOR_MASK, ENM_VERSION_MAJOR_SHIFT},
        {"MAX_TX", ENM_MAX_TX_MASK, ENM_MAX_TX_SHIFT},
        {"LIFETIME", ENM_LIFETIME_MASK, ENM_LIFETIME_SHIFT},
        {"TICK_DIV", ENM_TICK_DIV_MASK, ENM_TICK_DIV_SHIFT},
        {"SHARE", ENM_SHARE_MASK, ENM_SHARE_SHIFT},
        {"POOL used", ENM_POOL_USED_MASK, ENM_POOL_USED_SHIFT},
        {"POOL high", ENM_POOL_HIGH_MASK, ENM_POOL_HIGH_SHIFT},
        {"FLUSH link", ENM_FLUSH_LINK_MASK, ENM_FLUSH_LINK_SHIFT},
        {"FLUSH go", ENM_FLUSH_GO, ENM_FLUSH_GO_SHIFT},
    };
    for (size_t i = 0; i < sizeof fields / sizeof fields[0]; i++) {
      checks++;
      if (fields[i].mask == 0 || ((fields[i].mask >> fields[i].shift) & 1u) == 0 ||
          (fields[i].mask & ((1ull << fields[i].shift) - 1u)) != 0) {
        printf("%s mask 0x%llx does not start at bit %llu\n", fields[i].name,
               (unsigned long long)fields[i].mask, (unsigned long long)fields[i].shift);
        errors++;
      }
    }
  }

  /* the maxima fit their fields */
  {
    const struct {
      const char *name;
      uint64_t max;
      uint64_t field;
    } ranges[] = {
        {"MAX_TX", ENM_MAX_TX_MAX, ENM_MAX_TX_MASK >> ENM_MAX_TX_SHIFT},
        {"LIFETIME", ENM_LIFETIME_MAX, ENM_LIFETIME_MASK >> ENM_LIFETIME_SHIFT},
        {"TICK_DIV", ENM_TICK_DIV_MAX, ENM_TICK_DIV_MASK >> ENM_TICK_DIV_SHIFT},
        {"SHARE", ENM_SHARE_MAX, ENM_SHARE_MASK >> ENM_SHARE_SHIFT},
    };
    for (size_t i = 0; i < sizeof ranges / sizeof ranges[0]; i++) {
      checks++;
      if (ranges[i].max > ranges[i].field) {
        printf("%s maximum %llu does not fit its field\n", ranges[i].name,
               (unsigned long long)ranges[i].max);
        errors++;
      }
    }
  }

  printf("register header: %u checks, %u errors\n", checks, errors);
  return errors ? 1 : 0;
}
