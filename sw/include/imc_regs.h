/* Sunstone-IMC control registers, as described in doc/registers.rst */
#ifndef IMC_REGS_H
#define IMC_REGS_H

/* Global registers */
#define IMC_REG_ID              0x000u
#define IMC_REG_CTRL            0x004u
#define IMC_REG_STATUS          0x008u
#define IMC_REG_IRQ_STATUS      0x00Cu
#define IMC_REG_IRQ_ENABLE      0x010u
#define IMC_REG_TENANT_EN       0x014u
#define IMC_REG_MAP_BASE        0x020u
#define IMC_REG_REC_BASE        0x024u
#define IMC_REG_CTRL_BASE       0x028u
#define IMC_REG_DATA_BASE       0x02Cu
#define IMC_REG_DATA_LIMIT      0x030u
#define IMC_REG_BG_SHARE        0x034u
#define IMC_REG_EPOCH_CYCLES    0x038u
#define IMC_REG_FREE_WMARK_LO   0x03Cu
#define IMC_REG_FREE_WMARK_HI   0x040u
#define IMC_REG_WMARK_STATUS    0x044u
#define IMC_REG_EPOCH_COUNT     0x048u
#define IMC_REG_EPOCH_SKIPPED   0x04Cu
#define IMC_REG_RELEASE_TENANT  0x050u
#define IMC_REG_RELEASE_FIRST   0x054u
#define IMC_REG_RELEASE_LIMIT   0x058u
#define IMC_REG_RELEASE_NEXT    0x05Cu

#define IMC_ID_VALUE            0x494D4301u

/* CTRL bits, write 1 to start */
#define IMC_CTRL_INIT           0
#define IMC_CTRL_FLUSH          1
#define IMC_CTRL_RESTORE        2
#define IMC_CTRL_EPOCH          3
#define IMC_CTRL_RESUME         4
#define IMC_CTRL_RELEASE        5

/* STATUS bits */
#define IMC_STATUS_INIT_BUSY    0
#define IMC_STATUS_FLUSH_BUSY   1
#define IMC_STATUS_RESTORE_BUSY 2
#define IMC_STATUS_READY        3
#define IMC_STATUS_JOBS_PAUSED  4
#define IMC_STATUS_META_ERR     5
#define IMC_STATUS_MIG_ERR      6
#define IMC_STATUS_RESTORE_ERR  7
#define IMC_STATUS_IDLE         8
#define IMC_STATUS_SCAN_BUSY    9
#define IMC_STATUS_RELEASE_BUSY 10
#define IMC_STATUS_RELEASE_DONE 11
#define IMC_STATUS_RELEASE_ERR  12
#define IMC_STATUS_ALLOC_FENCED 13

/* IRQ_STATUS and IRQ_ENABLE bits */
#define IMC_IRQ_META_ERR        0
#define IMC_IRQ_MIG_ERR         1
#define IMC_IRQ_LOW_SPACE       2
#define IMC_IRQ_USAGE_WMARK     3
#define IMC_IRQ_FLUSH_DONE      4
#define IMC_IRQ_INIT_DONE       5
#define IMC_IRQ_RESTORE_DONE    6
#define IMC_IRQ_RELEASE_DONE    7
#define IMC_IRQ_ALLOC_FENCE     8

/* WMARK_STATUS bits; USAGE_OVER is one bit per tenant from this bit up */
#define IMC_WMARK_LOW_SPACE     0
#define IMC_WMARK_USAGE_OVER    4

/* Reset values and limits */
#define IMC_MAP_BASE_RESET      0x00000u
#define IMC_REC_BASE_RESET      0x20000u
#define IMC_CTRL_BASE_RESET     0x28000u
#define IMC_DATA_BASE_RESET     0x28001u
#define IMC_DATA_LIMIT_RESET    0x800000u
#define IMC_BG_SHARE_RESET      1024u
#define IMC_BG_SHARE_MIN        16u
#define IMC_WEIGHT_RESET        1u
#define IMC_TRK_CAP_RESET       8u
#define IMC_TRK_CAP_MAX         32u
#define IMC_DEMOTE_TOKENS_RESET 16u

/* Per-tenant registers */
#define IMC_TENANT_BASE         0x100u
#define IMC_TENANT_STRIDE       0x040u
#define IMC_TREG_PART_BASE      0x00u
#define IMC_TREG_PART_LIMIT     0x04u
#define IMC_TREG_WEIGHT         0x08u
#define IMC_TREG_WAY_MASK       0x0Cu
#define IMC_TREG_SHARED_TRK_CAP 0x10u
#define IMC_TREG_QUOTA_LO       0x14u
#define IMC_TREG_QUOTA_HI       0x18u
#define IMC_TREG_USAGE_LO       0x1Cu
#define IMC_TREG_USAGE_HI       0x20u
#define IMC_TREG_CHUNK_BYTES_LO 0x24u
#define IMC_TREG_CHUNK_BYTES_HI 0x28u
#define IMC_TREG_USAGE_WMARK_LO 0x2Cu
#define IMC_TREG_USAGE_WMARK_HI 0x30u
#define IMC_TREG_DEMOTE_TOKENS  0x34u
#define IMC_TREG_TOKENS_LEFT    0x38u
#define IMC_TENANT_REG(tenant, reg) \
  (IMC_TENANT_BASE + IMC_TENANT_STRIDE * (tenant) + (reg))

/* Counters, 64 bits; read the low word first, it latches the high word */
#define IMC_COUNTER_BASE        0x1000u
#define IMC_COUNTER_STRIDE      0x200u
#define IMC_COUNTER_LO(tenant, counter) \
  (IMC_COUNTER_BASE + IMC_COUNTER_STRIDE * (tenant) + 8u * (counter))
#define IMC_COUNTER_HI(tenant, counter) (IMC_COUNTER_LO(tenant, counter) + 4u)

#define IMC_CNT_HOST_RD         0
#define IMC_CNT_HOST_WR         1
#define IMC_CNT_MEM_RD_BEATS    2
#define IMC_CNT_MEM_WR_BEATS    3
#define IMC_CNT_XLAT_HIT        4
#define IMC_CNT_XLAT_MISS       5
#define IMC_CNT_HOT_LINE_RD     6
#define IMC_CNT_COLD_LINE_RD    7
#define IMC_CNT_ZERO_LINE_RD    8
#define IMC_CNT_PROMOTIONS      9
#define IMC_CNT_PROMO_SKIPPED   10
#define IMC_CNT_DEMOTIONS       11
#define IMC_CNT_DEMO_ABANDONED  12
#define IMC_CNT_RELAYOUTS       13
#define IMC_CNT_ERR_PARTITION   14
#define IMC_CNT_ERR_DISABLED    15
#define IMC_CNT_ERR_BURST       16
#define IMC_CNT_ERR_MEMORY      17
#define IMC_CNT_ERR_SPACE       18
#define IMC_CNT_QUOTA_REFUSALS  19
#define IMC_CNT_JOB_ERRORS      20
#define IMC_CNT_RELEASED_PAGES  21
#define IMC_NUM_COUNTERS        22

#endif
