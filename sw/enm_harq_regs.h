#ifndef ENM_HARQ_REGS_H
#define ENM_HARQ_REGS_H

/* register offsets */
#define ENM_REG_VERSION        0x000u
#define ENM_REG_MAX_TX         0x008u
#define ENM_REG_LIFETIME       0x00Cu
#define ENM_REG_TICK_DIV       0x010u
#define ENM_REG_SHARE          0x014u
#define ENM_REG_IRQ_STATUS     0x018u
#define ENM_REG_IRQ_ENABLE     0x01Cu
#define ENM_REG_POOL           0x020u
#define ENM_REG_MALFORMED      0x024u
#define ENM_REG_TX_ERROR       0x028u
#define ENM_REG_NOTICE_LOST    0x02Cu
#define ENM_REG_COUNTER_CLEAR  0x030u
#define ENM_REG_FLUSH          0x034u
#define ENM_REG_LINK_COUNTER_BASE   0x100u
#define ENM_REG_LINK_COUNTER_STRIDE 0x040u
#define ENM_REG_LINK_COUNTER(link, index) \
  (ENM_REG_LINK_COUNTER_BASE + ENM_REG_LINK_COUNTER_STRIDE * (link) + 4u * (index))

/* reset values */
#define ENM_VERSION_VALUE      0x00010001u
#define ENM_MAX_TX_RESET       5u
#define ENM_LIFETIME_RESET     30000u
#define ENM_TICK_DIV_RESET     96000u
#define ENM_SHARE_RESET        2u
#define ENM_IRQ_STATUS_RESET   0u
#define ENM_IRQ_ENABLE_RESET   0u
#define ENM_POOL_RESET         0u
#define ENM_FLUSH_RESET        0u

/* VERSION */
#define ENM_VERSION_MINOR_SHIFT 0u
#define ENM_VERSION_MINOR_MASK  0x0000FFFFu
#define ENM_VERSION_MAJOR_SHIFT 16u
#define ENM_VERSION_MAJOR_MASK  0xFFFF0000u

/* MAX_TX, 1 to 15 */
#define ENM_MAX_TX_SHIFT       0u
#define ENM_MAX_TX_MASK        0x0000000Fu
#define ENM_MAX_TX_MIN         1u
#define ENM_MAX_TX_MAX         15u

/* LIFETIME in ticks, 1 to 65535 */
#define ENM_LIFETIME_SHIFT     0u
#define ENM_LIFETIME_MASK      0x0000FFFFu
#define ENM_LIFETIME_MIN       1u
#define ENM_LIFETIME_MAX       65535u

/* TICK_DIV in cycles, 1 to 16777215 */
#define ENM_TICK_DIV_SHIFT     0u
#define ENM_TICK_DIV_MASK      0x00FFFFFFu
#define ENM_TICK_DIV_MIN       1u
#define ENM_TICK_DIV_MAX       16777215u

/* SHARE in buffers, 0 to 32 */
#define ENM_SHARE_SHIFT        0u
#define ENM_SHARE_MASK         0x0000003Fu
#define ENM_SHARE_MAX          32u

/* POOL */
#define ENM_POOL_USED_SHIFT    0u
#define ENM_POOL_USED_MASK     0x0000003Fu
#define ENM_POOL_HIGH_SHIFT    8u
#define ENM_POOL_HIGH_MASK     0x00003F00u

/* MALFORMED, TX_ERROR and NOTICE_LOST */
#define ENM_COUNTER_MASK       0x0000FFFFu
#define ENM_COUNTER_MAX        0xFFFFu

/* COUNTER_CLEAR */
#define ENM_COUNTER_CLEAR_GO   0x00000001u

/* FLUSH */
#define ENM_FLUSH_LINK_SHIFT   0u
#define ENM_FLUSH_LINK_MASK    0x00000007u
#define ENM_FLUSH_GO_SHIFT     8u
#define ENM_FLUSH_GO           0x00000100u
#define ENM_FLUSH_BUSY         0x00000100u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define ENM_IRQ_MALFORMED_BIT    0u
#define ENM_IRQ_TX_ERROR_BIT     1u
#define ENM_IRQ_TIMEOUT_BIT      2u
#define ENM_IRQ_FAIL_BIT         3u
#define ENM_IRQ_BUSY_BIT         4u
#define ENM_IRQ_LATE_BIT         5u
#define ENM_IRQ_NOTICE_LOST_BIT  6u
#define ENM_IRQ_DELIVERED_BIT    7u

#define ENM_IRQ_MALFORMED      (1u << ENM_IRQ_MALFORMED_BIT)
#define ENM_IRQ_TX_ERROR       (1u << ENM_IRQ_TX_ERROR_BIT)
#define ENM_IRQ_TIMEOUT        (1u << ENM_IRQ_TIMEOUT_BIT)
#define ENM_IRQ_FAIL           (1u << ENM_IRQ_FAIL_BIT)
#define ENM_IRQ_BUSY           (1u << ENM_IRQ_BUSY_BIT)
#define ENM_IRQ_LATE           (1u << ENM_IRQ_LATE_BIT)
#define ENM_IRQ_NOTICE_LOST    (1u << ENM_IRQ_NOTICE_LOST_BIT)
#define ENM_IRQ_DELIVERED      (1u << ENM_IRQ_DELIVERED_BIT)
#define ENM_IRQ_ALL            0x000000FFu

/* per-link counters */
#define ENM_NUM_LINKS          8u
#define ENM_NUM_LINK_COUNTERS  13u
#define ENM_CNT_DELIVERED      0u
#define ENM_CNT_FAILED         1u
#define ENM_CNT_TIMEOUT        2u
#define ENM_CNT_NACK           3u
#define ENM_CNT_LATE           4u
#define ENM_CNT_DUP            5u
#define ENM_CNT_BUSY           6u
#define ENM_CNT_ERASED         7u
#define ENM_CNT_ABANDONED      8u
#define ENM_CNT_RANK1          9u
#define ENM_CNT_RANK2          10u
#define ENM_CNT_RANK3          11u
#define ENM_CNT_RANK4          12u

#endif
