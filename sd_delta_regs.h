/* Stord-CDC delta engine register map for software, 32-bit registers on APB4 */
#ifndef SD_DELTA_REGS_H
#define SD_DELTA_REGS_H

#define SD_DELTA_APB_ADDR_W 12

/* register offsets */
#define SD_DELTA_REG_ID 0x000u
#define SD_DELTA_REG_CTRL 0x004u
#define SD_DELTA_REG_STATUS 0x008u
#define SD_DELTA_REG_IRQ_STATUS 0x00Cu
#define SD_DELTA_REG_IRQ_ENABLE 0x010u
#define SD_DELTA_REG_ANCHOR_MASK 0x020u
#define SD_DELTA_REG_DELTA_LIMIT 0x024u

/* 64-bit counters: read LO first, it captures the high word that HI returns */
#define SD_DELTA_REG_CNT_BASE 0x100u
#define SD_DELTA_NUM_COUNTERS 9
#define SD_DELTA_REG_CNT_LO(n) (SD_DELTA_REG_CNT_BASE + 8u * (unsigned)(n))
#define SD_DELTA_REG_CNT_HI(n) (SD_DELTA_REG_CNT_BASE + 8u * (unsigned)(n) + 4u)
#define SD_DELTA_CNT_JOBS 0
#define SD_DELTA_CNT_BASE_BYTES 1
#define SD_DELTA_CNT_TARGET_BYTES 2
#define SD_DELTA_CNT_DELTA_BYTES 3
#define SD_DELTA_CNT_COPIES 4
#define SD_DELTA_CNT_INSERTS 5
#define SD_DELTA_CNT_COPY_BYTES 6
#define SD_DELTA_CNT_OVER_LIMIT 7
#define SD_DELTA_CNT_TOO_LONG 8

/* ID, CTRL, STATUS */
#define SD_DELTA_ID_VALUE 0x53440110u
#define SD_DELTA_CTRL_ENABLE (1u << 0)
#define SD_DELTA_STATUS_IDLE (1u << 0)
#define SD_DELTA_STATUS_CLEARING (1u << 1)

/* IRQ_STATUS and IRQ_ENABLE */
#define SD_DELTA_IRQ_RECORD (1u << 0)
#define SD_DELTA_IRQ_OVER_LIMIT (1u << 1)
#define SD_DELTA_IRQ_TOO_LONG (1u << 2)
#define SD_DELTA_IRQ_BASE_REPLACED (1u << 3)

/* configuration reset values and ranges */
#define SD_DELTA_ANCHOR_MASK_RESET 0x0Fu
#define SD_DELTA_ANCHOR_MASK_MAX 0xFFu
#define SD_DELTA_LIMIT_RESET 0x1FFFFu
#define SD_DELTA_LIMIT_MAX 0x1FFFFu

/* result record: eight 64-bit beats */
#define SD_DELTA_RECORD_BEATS 8
#define SD_DELTA_REC_STATUS 0     /* status 15:0, delta length 63:32 */
#define SD_DELTA_REC_LENGTHS 1    /* base length 31:0, target length 63:32 */
#define SD_DELTA_REC_COUNTS 2     /* COPY count 31:0, INSERT count 63:32 */
#define SD_DELTA_REC_BYTES 3      /* copied bytes 31:0, inserted bytes 63:32 */
#define SD_DELTA_REC_ANCHORS 4    /* target anchors 31:0 */
#define SD_DELTA_REC_SF0 5
#define SD_DELTA_REC_SF1 6
#define SD_DELTA_REC_SF2 7

/* status bits of record beat 0 */
#define SD_DELTA_ST_HAS_BASE (1u << 0)
#define SD_DELTA_ST_NO_ANCHOR (1u << 1)
#define SD_DELTA_ST_BASE_REPLACED (1u << 2)
#define SD_DELTA_ST_OVER_LIMIT (1u << 3)
#define SD_DELTA_ST_BASE_TOO_LONG (1u << 4)
#define SD_DELTA_ST_TARGET_TOO_LONG (1u << 5)

/* delta instructions: opcode in bits 7:6 of the first byte */
#define SD_DELTA_OP_INSERT 0x00u
#define SD_DELTA_OP_COPY 0x40u
#define SD_DELTA_INSERT_MAX 4096u
#define SD_DELTA_MIN_MATCH 16u

#endif
