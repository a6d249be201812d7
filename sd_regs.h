/* Stord-CDC register map for software, 32-bit registers on APB4 */
#ifndef SD_REGS_H
#define SD_REGS_H

#define SD_APB_ADDR_W 12

/* register offsets */
#define SD_REG_ID 0x000u
#define SD_REG_CTRL 0x004u
#define SD_REG_STATUS 0x008u
#define SD_REG_DROP 0x00Cu
#define SD_REG_ABORT 0x010u
#define SD_REG_RELEASE 0x014u
#define SD_REG_IRQ_STATUS 0x018u
#define SD_REG_IRQ_ENABLE 0x01Cu
#define SD_REG_MIN_SIZE 0x020u
#define SD_REG_AVG_SIZE 0x024u
#define SD_REG_MAX_SIZE 0x028u
#define SD_REG_MASK_STRICT_LO 0x030u
#define SD_REG_MASK_STRICT_HI 0x034u
#define SD_REG_MASK_LOOSE_LO 0x038u
#define SD_REG_MASK_LOOSE_HI 0x03Cu
#define SD_REG_INDEX_BASE_LO 0x040u
#define SD_REG_INDEX_BASE_HI 0x044u
#define SD_REG_BUCKETS 0x048u
#define SD_REG_CHAIN_LIMIT 0x04Cu
#define SD_REG_LOCATOR_NEXT_LO 0x050u
#define SD_REG_LOCATOR_NEXT_HI 0x054u
#define SD_REG_FREE_PUSH_LO 0x058u
#define SD_REG_FREE_PUSH_HI 0x05Cu
#define SD_REG_FREE_LEVEL 0x060u
#define SD_REG_ABORT_FULL 0x064u
#define SD_REG_GEAR_INDEX 0x070u
#define SD_REG_GEAR_DATA_LO 0x074u
#define SD_REG_GEAR_DATA_HI 0x078u

/* 64-bit counters: read LO first, it captures the high word that HI returns */
#define SD_REG_CNT_BASE 0x100u
#define SD_NUM_COUNTERS 12
#define SD_REG_CNT_LO(n) (SD_REG_CNT_BASE + 8u * (unsigned)(n))
#define SD_REG_CNT_HI(n) (SD_REG_CNT_BASE + 8u * (unsigned)(n) + 4u)
#define SD_CNT_BYTES_IN 0
#define SD_CNT_CHUNKS 1
#define SD_CNT_NEW 2
#define SD_CNT_DUPLICATE 3
#define SD_CNT_MERGED 4
#define SD_CNT_PROBES 5
#define SD_CNT_BUCKET_READS 6
#define SD_CNT_CHAIN_READS 7
#define SD_CNT_SPILLS 8
#define SD_CNT_INDEX_ERRORS 9
#define SD_CNT_ABORTS 10
#define SD_CNT_FREE_EMPTY 11

/* field positions */
#define SD_ID_VALUE 0x53441000u
#define SD_ID_BUILD_GEAR 0
#define SD_CTRL_ENABLE 0
#define SD_STATUS_IDLE 0
#define SD_STATUS_ENABLED 1
#define SD_STATUS_OPEN_LSB 16
#define SD_IRQ_INDEX_ERROR 0
#define SD_IRQ_CHAIN_ERROR 1
#define SD_IRQ_FREE_EMPTY 2
#define SD_NUM_IRQ 3

/* field masks */
#define SD_ID_MASK 0xFFFFFF00u
#define SD_STREAM_MASK 0x0000FFFFu
#define SD_STATUS_OPEN_MASK 0xFFFF0000u
#define SD_IRQ_MASK 0x00000007u
#define SD_SIZE_MASK 0x0001FFFFu
#define SD_ADDR_ALIGN_MASK 0x0000007Fu
#define SD_ADDR_HI_MASK 0x0000FFFFu

/* reset values */
#define SD_MIN_SIZE_RESET 2048u
#define SD_AVG_SIZE_RESET 8192u
#define SD_MAX_SIZE_RESET 65536u
#define SD_MASK_STRICT_RESET 0x7FFF000000000000ull
#define SD_MASK_LOOSE_RESET 0x7FF0000000000000ull
#define SD_BUCKETS_RESET 10u
#define SD_CHAIN_LIMIT_RESET 8u

/* value limits; a write outside them is refused with PSLVERR */
#define SD_SIZE_FLOOR 2048u
#define SD_SIZE_CEIL 65536u
#define SD_BUCKET_BITS_MAX 32u
#define SD_CHAIN_LIMIT_MAX 255u
#define SD_FREE_DEPTH 32u

/* ABORT records outstanding per stream; ABORT_FULL is set at this count */
#define SD_ABORT_DEPTH 4u

#endif
