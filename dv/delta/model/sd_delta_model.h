/* Delta engine reference model: anchors, sketch, encoder and decoder */
#ifndef SD_DELTA_MODEL_H
#define SD_DELTA_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  uint32_t copies;
  uint32_t inserts;
  uint32_t copy_bytes;
  uint32_t insert_bytes;
  uint32_t anchors;
  int over_limit;
} sd_dm_stats;

/* one instruction of the encoder, in order */
enum { SD_DM_COPY = 0, SD_DM_INSERT = 1 };
typedef struct {
  int kind;
  uint32_t offset; /* COPY base offset, INSERT target position of the first literal */
  uint32_t length; /* COPY length, INSERT count */
} sd_dm_ins;

/* Largest delta of one job (65,536 literals in 16 INSERTs), a safe delta_cap. */
#define SD_DM_DELTA_MAX (65536 + 2 * 16)

/* Decoder errors, all negative */
#define SD_DM_ERR_OPCODE (-1)        /* opcode 2'b10 or 2'b11 */
#define SD_DM_ERR_RESERVED_BITS (-2) /* bits 5:4 of an INSERT or 5:0 of a COPY set */
#define SD_DM_ERR_SHORT (-3)         /* instruction cut short by the end of the delta */
#define SD_DM_ERR_PAST_BASE (-4)     /* COPY reads past the end of the base */
#define SD_DM_ERR_COPY_SHORT (-5)    /* COPY length under 16 */
#define SD_DM_ERR_OUT_FULL (-6)      /* output longer than out_cap */

/* Encodes target (its first 65,536 bytes) against base under DELTA_LIMIT;
 * returns the delta length, or -1 when delta_cap is too small for what the
 * limit lets through (SD_DM_DELTA_MAX always suffices). stats gets the counts
 * of the delta as sent, the target's anchors and OVER_LIMIT. */
int sd_dm_encode(const uint8_t *base, int base_len, const uint8_t *target, int target_len,
                 unsigned anchor_mask, unsigned delta_limit, uint8_t *delta, int delta_cap,
                 sd_dm_stats *stats);

/* Independent decoder: returns the output length, or a negative SD_DM_ERR_. */
int sd_dm_decode(const uint8_t *base, int base_len, const uint8_t *delta, int delta_len,
                 uint8_t *out, int out_cap);

/* Super-features and anchor count of a target (its first 65,536 bytes). */
void sd_dm_sketch(const uint8_t *target, int target_len, unsigned anchor_mask, uint64_t sf[3],
                  uint32_t *anchors);

/* Anchors of a part: positions and hashes, returns the count (at most cap stored). */
int sd_dm_anchors(const uint8_t *part, int len, unsigned anchor_mask, int *pos, uint32_t *hash,
                  int cap);

/* The encoder's instruction list without DELTA_LIMIT; returns the count (at most cap stored). */
int sd_dm_instructions(const uint8_t *base, int base_len, const uint8_t *target, int target_len,
                       unsigned anchor_mask, sd_dm_ins *ins, int cap);

/* h(p) of the 16 bytes window16[0..15] (byte p - 15 first) */
uint32_t sd_dm_window_hash(const uint8_t *window16);

/* CRC-64/XZ of len bytes */
uint64_t sd_dm_crc64_xz(const uint8_t *data, int len);

#ifdef __cplusplus
}
#endif

#endif
