/* Delta engine reference model: anchors, sketch, encoder and decoder */
#ifndef SD_DELTA_MODEL_H
#define SD_DELTA_MODEL_H

#include <stdint.h>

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

/* Encodes target against base; returns the delta length (at most delta_cap). */
int sd_dm_encode(const uint8_t *base, int base_len, const uint8_t *target, int target_len,
                 unsigned anchor_mask, unsigned delta_limit, uint8_t *delta, int delta_cap,
                 sd_dm_stats *stats);

/* Independent decoder: returns the output length, or a negative error. */
int sd_dm_decode(const uint8_t *base, int base_len, const uint8_t *delta, int delta_len,
                 uint8_t *out, int out_cap);

void sd_dm_sketch(const uint8_t *target, int target_len, unsigned anchor_mask, uint64_t sf[3],
                  uint32_t *anchors);

/* Anchors of a part: positions and hashes, returns the count (at most cap stored). */
int sd_dm_anchors(const uint8_t *part, int len, unsigned anchor_mask, int *pos, uint32_t *hash,
                  int cap);

/* The encoder's instruction list without DELTA_LIMIT; returns the count (at most cap stored). */
int sd_dm_instructions(const uint8_t *base, int base_len, const uint8_t *target, int target_len,
                       unsigned anchor_mask, sd_dm_ins *ins, int cap);

#endif
