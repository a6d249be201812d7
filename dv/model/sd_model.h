/* Stord-CDC reference model, C API shared with the DPI declarations */
#ifndef SD_MODEL_H
#define SD_MODEL_H

/* Verilator builds the model's .c files with its C++ compiler, so the
   sources keep to the common subset of C11 and C++17. */
#ifdef __cplusplus
extern "C" {
#endif

/* record kinds */
#define SD_MODEL_KIND_CHUNK 0
#define SD_MODEL_KIND_END 1
#define SD_MODEL_KIND_ABORT 2

/* chunk end reasons */
#define SD_MODEL_REASON_NONE 0
#define SD_MODEL_REASON_MATCH 1
#define SD_MODEL_REASON_MAX 2
#define SD_MODEL_REASON_END 3

/* index results, plus the model's own stall code */
#define SD_MODEL_RESULT_NEW 0
#define SD_MODEL_RESULT_DUPLICATE 1
#define SD_MODEL_RESULT_READ_ERROR 2
#define SD_MODEL_RESULT_WRITE_ERROR 3
#define SD_MODEL_RESULT_CHAIN_ERROR 4
#define SD_MODEL_RESULT_STALL 5

/* counter numbers, as in the register map */
#define SD_MODEL_CNT_BYTES_IN 0
#define SD_MODEL_CNT_CHUNKS 1
#define SD_MODEL_CNT_NEW 2
#define SD_MODEL_CNT_DUPLICATE 3
#define SD_MODEL_CNT_MERGED 4
#define SD_MODEL_CNT_PROBES 5
#define SD_MODEL_CNT_BUCKET_READS 6
#define SD_MODEL_CNT_CHAIN_READS 7
#define SD_MODEL_CNT_SPILLS 8
#define SD_MODEL_CNT_INDEX_ERRORS 9
#define SD_MODEL_CNT_ABORTS 10
#define SD_MODEL_CNT_FREE_EMPTY 11
#define SD_MODEL_NUM_COUNTERS 12

#define SD_MODEL_NUM_STREAMS 16
#define SD_MODEL_FREE_DEPTH 32
#define SD_MODEL_ABORT_DEPTH 4

/* configuration */
void sd_model_reset(int gear_build);
void sd_model_config(int min_size, int avg_size, int max_size,
                     unsigned long long mask_strict, unsigned long long mask_loose);
void sd_model_gear_write(int index, unsigned long long value);

/*
 * Chunker. Bytes are pushed per stream in stream order, byte 0 of a push in
 * bits 7:0. After sd_model_last or sd_model_abort the stream is a new
 * instance, so sd_model_state and sd_model_position read 0 until the next
 * push. sd_model_pop returns 1 with the oldest record, or 0 and kind -1 when
 * the stream has none.
 */
void sd_model_push(int stream, unsigned long long data, int nbytes);
void sd_model_last(int stream);
void sd_model_abort(int stream, int count);
int sd_model_pending(int stream);
int sd_model_pop(int stream, int *kind, unsigned long long *offset, int *length,
                 int *reason, unsigned long long *d0, unsigned long long *d1,
                 unsigned long long *d2, unsigned long long *d3, int *count);
unsigned long long sd_model_state(int stream);
unsigned long long sd_model_position(int stream);
int sd_model_chunk_length(int stream);

/*
 * ABORT records outstanding, in sd_model_abort.c. Cycles are the bench's
 * own numbers, and calls come in cycle order. sd_model_abort_write takes an
 * ABORT write whose access phase is in `cycle`. It returns 0 and changes
 * nothing when a stream of the mask already has four records outstanding,
 * else 1, and every stream of the mask then has one more from the next cycle
 * on. The write's records themselves come from sd_model_abort. A record
 * stops counting in the second cycle after the one that carried its last
 * beat (sd_model_abort_sent, which returns 0 when the stream had none
 * outstanding). sd_model_abort_full is ABORT_FULL as read in an access phase
 * in `cycle`. A reset of the block clears the counts, so does sd_model_reset.
 */
int sd_model_abort_write(int mask, long long cycle);
int sd_model_abort_sent(int stream, long long cycle);
int sd_model_abort_full(long long cycle);
int sd_model_abort_outstanding(int stream, long long cycle);
void sd_model_abort_clear(void);

/*
 * Window hashes recomputed from scratch. w0 bits 7:0 hold the oldest of the
 * 64 bytes and w7 bits 63:56 the newest. sd_model_direct recomputes the
 * stream's current state from its last 64 bytes (fewer near the start,
 * because Gear counts G[0] for a zero byte and the stream has none there).
 */
unsigned long long sd_model_rabin_window(unsigned long long w0, unsigned long long w1,
                                         unsigned long long w2, unsigned long long w3,
                                         unsigned long long w4, unsigned long long w5,
                                         unsigned long long w6, unsigned long long w7);
unsigned long long sd_model_gear_window(unsigned long long w0, unsigned long long w1,
                                        unsigned long long w2, unsigned long long w3,
                                        unsigned long long w4, unsigned long long w5,
                                        unsigned long long w6, unsigned long long w7);
unsigned long long sd_model_direct(int stream);

/* SHA-256 over packed bytes, one running context */
void sd_model_sha256_begin(void);
void sd_model_sha256_update(unsigned long long data, int nbytes);
void sd_model_sha256_final(unsigned long long *d0, unsigned long long *d1,
                           unsigned long long *d2, unsigned long long *d3);

/*
 * Index over the model's own sparse memory of 64-bit words (the low three
 * address bits are ignored, unwritten words read 0). sd_model_free_push
 * returns 0 when the list holds 32 addresses or the low 7 bits are not zero.
 * A probe returns SD_MODEL_RESULT_STALL when a spill finds the free list
 * empty. Nothing has changed then, and the probe can simply be repeated
 * after a push. FREE_EMPTY counts repeated stalls of one digest once.
 */
void sd_model_index_config(unsigned long long base, int bucket_bits, int chain_limit,
                           unsigned long long locator_next);
int sd_model_free_push(unsigned long long addr);
int sd_model_free_level(void);
unsigned long long sd_model_locator_next(void);
int sd_model_index_probe(unsigned long long d0, unsigned long long d1,
                         unsigned long long d2, unsigned long long d3,
                         unsigned long long *locator);
unsigned long long sd_model_mem_read64(unsigned long long addr);
void sd_model_mem_write64(unsigned long long addr, unsigned long long data);

/*
 * Checks of a testbench index image, in sd_model_audit.c. They read the
 * image through tb_mem_read64, which the testbench exports from SystemVerilog.
 * The reference is weak, so a bench without the export still links, and a
 * call without it reports one fault. Base, BUCKETS and CHAIN_LIMIT come from
 * sd_model_index_config. Chain buckets must have been pushed with
 * sd_model_free_push or named with sd_model_audit_allow. The audit returns
 * the fault count and gives the number of digests found in *entries. It
 * walks every home bucket, so BUCKETS must be 24 or less. Find returns 1 and
 * the locator when the digest is in the image, else 0.
 */
unsigned long long tb_mem_read64(unsigned long long addr);
void sd_model_audit_allow(unsigned long long addr);
int sd_model_index_audit(unsigned long long *entries);
int sd_model_index_find(unsigned long long d0, unsigned long long d1,
                        unsigned long long d2, unsigned long long d3,
                        unsigned long long *locator);

/*
 * Counters the model can know. The index counters count the model's own
 * probes, which never merge, so MERGED reads 0.
 */
unsigned long long sd_model_count(int which);

#ifdef __cplusplus
}
#endif

#endif
