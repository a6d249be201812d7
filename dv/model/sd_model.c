/* Chunker, window hashes, SHA-256 and counters of the reference model */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include <openssl/evp.h>

#include "sd_model.h"
#include "sd_model_internal.h"

#define WINDOW 64
#define MAX_CHUNK 65536
#define RABIN_POLY 0xBFE6B8A5BF378D83ULL
#define RABIN_MASK 0x7FFFFFFFFFFFFFFFULL

struct record {
    int kind;
    unsigned long long offset;
    int length;
    int reason;
    unsigned long long digest[4];
    int count;
};

struct stream {
    unsigned long long hash;
    unsigned long long position;
    unsigned long long chunk_start;
    unsigned long long closed_end;
    int chunk_length;
    unsigned char history[WINDOW];
    unsigned char chunk[MAX_CHUNK];

    struct record *queue;
    size_t queue_capacity;
    size_t queue_head;
    size_t queue_count;
};

static struct stream streams[SD_MODEL_NUM_STREAMS];
static int gear_build;
static int min_size = 2048;
static int avg_size = 8192;
static int max_size = 65536;
static unsigned long long mask_strict = 0x7FFF000000000000ULL;
static unsigned long long mask_loose = 0x7FF0000000000000ULL;
static unsigned long long gear_table[256];
static unsigned long long counters[SD_MODEL_NUM_COUNTERS];

static unsigned long long rabin_shift_table[256];
static unsigned long long rabin_out_table[256];
static int rabin_tables_ready;

static EVP_MD_CTX *sha_context;

static int bad_stream(int stream)
{
    if (stream >= 0 && stream < SD_MODEL_NUM_STREAMS)
        return 0;
    fprintf(stderr, "sd_model: stream %d out of range\n", stream);
    return 1;
}

/* Rabin tables */

static unsigned long long times_x(unsigned long long value)
{
    value <<= 1;
    if (value >> 63)
        value ^= RABIN_POLY;
    return value;
}

/* byte polynomial times x^power, reduced */
static unsigned long long byte_times_x_power(int byte, int power)
{
    unsigned long long unit = 1;
    unsigned long long result = 0;
    int i;

    for (i = 0; i < power; i++)
        unit = times_x(unit);
    for (i = 0; i < 8; i++) {
        if (byte >> i & 1)
            result ^= unit;
        unit = times_x(unit);
    }
    return result;
}

static void build_rabin_tables(void)
{
    int byte;

    if (rabin_tables_ready)
        return;
    for (byte = 0; byte < 256; byte++) {
        rabin_shift_table[byte] = byte_times_x_power(byte, 63);
        rabin_out_table[byte] = byte_times_x_power(byte, 8 * WINDOW);
    }
    rabin_tables_ready = 1;
}

unsigned long long sd_model_rabin_row(int table, int bit)
{
    build_rabin_tables();
    return table ? rabin_out_table[1 << bit] : rabin_shift_table[1 << bit];
}

static unsigned long long rabin_step(unsigned long long state, int byte_in, int byte_out)
{
    unsigned long long top = state >> 55;
    unsigned long long next = (state << 8) & RABIN_MASK;

    return next ^ rabin_shift_table[top] ^ (unsigned long long)byte_in ^ rabin_out_table[byte_out];
}

static unsigned long long gear_step(unsigned long long state, int byte_in)
{
    return (state << 1) + gear_table[byte_in];
}

/* Direct window hashes */

static int window_byte(const unsigned long long *words, int index)
{
    return (int)(words[index / 8] >> (8 * (index % 8)) & 0xFF);
}

/* Window polynomial by long division. The newest byte (index 63) is the
   x^0 term, the oldest the x^504 term. */
static unsigned long long rabin_window_words(const unsigned long long *window)
{
    unsigned long long poly[8] = {0};
    int index;
    int bit;

    for (index = 0; index < WINDOW; index++) {
        int age = WINDOW - 1 - index;
        poly[age / 8] |= (unsigned long long)window_byte(window, index) << (8 * (age % 8));
    }

    for (bit = 8 * WINDOW - 1; bit >= 63; bit--) {
        int shift = bit - 63;
        int word = shift / 64;
        int within = shift % 64;

        if (!(poly[bit / 64] >> (bit % 64) & 1))
            continue;
        poly[word] ^= RABIN_POLY << within;
        if (within && word + 1 < 8)
            poly[word + 1] ^= RABIN_POLY >> (64 - within);
    }
    return poly[0];
}

static unsigned long long gear_window_words(const unsigned long long *window)
{
    unsigned long long state = 0;
    int index;

    for (index = 0; index < WINDOW; index++)
        state = gear_step(state, window_byte(window, index));
    return state;
}

unsigned long long sd_model_rabin_window(unsigned long long w0, unsigned long long w1,
                                         unsigned long long w2, unsigned long long w3,
                                         unsigned long long w4, unsigned long long w5,
                                         unsigned long long w6, unsigned long long w7)
{
    unsigned long long window[8] = {w0, w1, w2, w3, w4, w5, w6, w7};
    return rabin_window_words(window);
}

unsigned long long sd_model_gear_window(unsigned long long w0, unsigned long long w1,
                                        unsigned long long w2, unsigned long long w3,
                                        unsigned long long w4, unsigned long long w5,
                                        unsigned long long w6, unsigned long long w7)
{
    unsigned long long window[8] = {w0, w1, w2, w3, w4, w5, w6, w7};
    return gear_window_words(window);
}

unsigned long long sd_model_direct(int stream)
{
    struct stream *context;
    unsigned long long window[8] = {0};
    unsigned long long state = 0;
    unsigned long long available;
    int index;

    if (bad_stream(stream))
        return 0;
    context = &streams[stream];
    available = context->position < WINDOW ? context->position : WINDOW;

    /* window words from the history ring, zero before the instance start */
    for (index = WINDOW - (int)available; index < WINDOW; index++) {
        unsigned long long position = context->position - WINDOW + (unsigned long long)index;
        window[index / 8] |= (unsigned long long)context->history[position % WINDOW] << (8 * (index % 8));
    }

    if (!gear_build)
        return rabin_window_words(window);
    if (available == WINDOW)
        return gear_window_words(window);
    for (index = WINDOW - (int)available; index < WINDOW; index++)
        state = gear_step(state, window_byte(window, index));
    return state;
}

/* Record queues */

static void queue_record(int stream, const struct record *item)
{
    struct stream *context = &streams[stream];

    if (context->queue_count == context->queue_capacity) {
        size_t capacity = context->queue_capacity ? 2 * context->queue_capacity : 16;
        struct record *grown = (struct record *)malloc(capacity * sizeof(*grown));
        size_t i;

        if (!grown) {
            fprintf(stderr, "sd_model: out of memory\n");
            abort();
        }
        for (i = 0; i < context->queue_count; i++)
            grown[i] = context->queue[(context->queue_head + i) % context->queue_capacity];
        free(context->queue);
        context->queue = grown;
        context->queue_capacity = capacity;
        context->queue_head = 0;
    }
    context->queue[(context->queue_head + context->queue_count) % context->queue_capacity] = *item;
    context->queue_count++;
}

static void digest_words(const unsigned char *digest, unsigned long long *words)
{
    int word;
    int byte;

    for (word = 0; word < 4; word++) {
        words[word] = 0;
        for (byte = 0; byte < 8; byte++)
            words[word] |= (unsigned long long)digest[8 * word + byte] << (8 * byte);
    }
}

static void close_chunk(int stream, int reason)
{
    struct stream *context = &streams[stream];
    struct record item;
    unsigned char digest[32];
    unsigned int digest_length = 0;

    if (!EVP_Digest(context->chunk, (size_t)context->chunk_length, digest, &digest_length,
                    EVP_sha256(), NULL)) {
        fprintf(stderr, "sd_model: EVP_Digest failed\n");
        abort();
    }

    memset(&item, 0, sizeof(item));
    item.kind = SD_MODEL_KIND_CHUNK;
    item.offset = context->chunk_start;
    item.length = context->chunk_length;
    item.reason = reason;
    digest_words(digest, item.digest);
    queue_record(stream, &item);
    counters[SD_MODEL_CNT_CHUNKS]++;

    context->chunk_start += (unsigned long long)context->chunk_length;
    context->closed_end = context->chunk_start;
    context->chunk_length = 0;
}

static void queue_marker(int stream, int kind, unsigned long long offset, int count)
{
    struct record item;

    memset(&item, 0, sizeof(item));
    item.kind = kind;
    item.offset = offset;
    item.count = count;
    queue_record(stream, &item);
}

static void new_instance(int stream)
{
    struct stream *context = &streams[stream];

    context->hash = 0;
    context->position = 0;
    context->chunk_start = 0;
    context->closed_end = 0;
    context->chunk_length = 0;
    memset(context->history, 0, sizeof(context->history));
}

/* Configuration */

void sd_model_reset(int gear)
{
    int stream;

    build_rabin_tables();
    for (stream = 0; stream < SD_MODEL_NUM_STREAMS; stream++) {
        new_instance(stream);
        free(streams[stream].queue);
        streams[stream].queue = NULL;
        streams[stream].queue_capacity = 0;
        streams[stream].queue_head = 0;
        streams[stream].queue_count = 0;
    }

    gear_build = gear != 0;
    min_size = 2048;
    avg_size = 8192;
    max_size = 65536;
    mask_strict = 0x7FFF000000000000ULL;
    mask_loose = 0x7FF0000000000000ULL;
    memset(gear_table, 0, sizeof(gear_table));
    memset(counters, 0, sizeof(counters));
    sd_index_clear();
    sd_abort_clear();

    if (sha_context) {
        EVP_MD_CTX_free(sha_context);
        sha_context = NULL;
    }
}

void sd_model_config(int min, int avg, int max, unsigned long long strict, unsigned long long loose)
{
    min_size = min;
    avg_size = avg;
    max_size = max;
    mask_strict = strict;
    mask_loose = loose;
}

void sd_model_gear_write(int index, unsigned long long value)
{
    if (index < 0 || index > 255) {
        fprintf(stderr, "sd_model: Gear index %d out of range\n", index);
        return;
    }
    gear_table[index] = value;
}

/* Chunker */

static void push_byte(int stream, int byte)
{
    struct stream *context = &streams[stream];
    int slot = (int)(context->position % WINDOW);
    int outgoing = context->history[slot];
    unsigned long long mask;
    int length;
    int match;

    /* history is zero before the instance start, so outgoing is right from byte 0 */
    if (gear_build)
        context->hash = gear_step(context->hash, byte);
    else
        context->hash = rabin_step(context->hash, byte, outgoing);
    context->history[slot] = (unsigned char)byte;
    context->position++;

    context->chunk[context->chunk_length++] = (unsigned char)byte;
    length = context->chunk_length;

    mask = length < avg_size ? mask_strict : mask_loose;
    match = length >= min_size && (context->hash & mask) == 0;
    if (match)
        close_chunk(stream, SD_MODEL_REASON_MATCH);
    else if (length >= max_size || length == MAX_CHUNK)
        close_chunk(stream, SD_MODEL_REASON_MAX);
}

void sd_model_push(int stream, unsigned long long data, int nbytes)
{
    int index;

    if (bad_stream(stream))
        return;
    if (nbytes < 0 || nbytes > 8) {
        fprintf(stderr, "sd_model: push of %d bytes\n", nbytes);
        return;
    }
    for (index = 0; index < nbytes; index++)
        push_byte(stream, (int)(data >> (8 * index) & 0xFF));
    counters[SD_MODEL_CNT_BYTES_IN] += (unsigned long long)nbytes;
}

void sd_model_last(int stream)
{
    if (bad_stream(stream))
        return;
    if (streams[stream].chunk_length > 0)
        close_chunk(stream, SD_MODEL_REASON_END);
    queue_marker(stream, SD_MODEL_KIND_END, streams[stream].position, 0);
    new_instance(stream);
}

void sd_model_abort(int stream, int count)
{
    if (bad_stream(stream))
        return;
    queue_marker(stream, SD_MODEL_KIND_ABORT, streams[stream].closed_end, count);
    counters[SD_MODEL_CNT_ABORTS]++;
    new_instance(stream);
}

int sd_model_pending(int stream)
{
    if (bad_stream(stream))
        return 0;
    return (int)streams[stream].queue_count;
}

int sd_model_pop(int stream, int *kind, unsigned long long *offset, int *length, int *reason,
                 unsigned long long *d0, unsigned long long *d1, unsigned long long *d2,
                 unsigned long long *d3, int *count)
{
    struct stream *context;
    struct record item;

    memset(&item, 0, sizeof(item));
    if (!bad_stream(stream) && streams[stream].queue_count) {
        context = &streams[stream];
        item = context->queue[context->queue_head];
        context->queue_head = (context->queue_head + 1) % context->queue_capacity;
        context->queue_count--;
    } else {
        item.kind = -1;
    }

    *kind = item.kind;
    *offset = item.offset;
    *length = item.length;
    *reason = item.reason;
    *d0 = item.digest[0];
    *d1 = item.digest[1];
    *d2 = item.digest[2];
    *d3 = item.digest[3];
    *count = item.count;
    return item.kind >= 0;
}

unsigned long long sd_model_state(int stream)
{
    return bad_stream(stream) ? 0 : streams[stream].hash;
}

unsigned long long sd_model_position(int stream)
{
    return bad_stream(stream) ? 0 : streams[stream].position;
}

int sd_model_chunk_length(int stream)
{
    return bad_stream(stream) ? 0 : streams[stream].chunk_length;
}

/* SHA-256 */

void sd_model_sha256_begin(void)
{
    if (!sha_context)
        sha_context = EVP_MD_CTX_new();
    if (!sha_context || !EVP_DigestInit_ex(sha_context, EVP_sha256(), NULL)) {
        fprintf(stderr, "sd_model: SHA-256 init failed\n");
        abort();
    }
}

void sd_model_sha256_update(unsigned long long data, int nbytes)
{
    unsigned char bytes[8];
    int index;

    if (!sha_context || nbytes < 0 || nbytes > 8) {
        fprintf(stderr, "sd_model: bad SHA-256 update\n");
        return;
    }
    for (index = 0; index < nbytes; index++)
        bytes[index] = (unsigned char)(data >> (8 * index));
    EVP_DigestUpdate(sha_context, bytes, (size_t)nbytes);
}

void sd_model_sha256_final(unsigned long long *d0, unsigned long long *d1,
                           unsigned long long *d2, unsigned long long *d3)
{
    unsigned char digest[32] = {0};
    unsigned long long words[4];
    unsigned int digest_length = 0;

    if (!sha_context || !EVP_DigestFinal_ex(sha_context, digest, &digest_length))
        fprintf(stderr, "sd_model: SHA-256 final without begin\n");
    digest_words(digest, words);
    *d0 = words[0];
    *d1 = words[1];
    *d2 = words[2];
    *d3 = words[3];
}

/* Counters */

void sd_model_count_add(int which, unsigned long long amount)
{
    counters[which] += amount;
}

unsigned long long sd_model_count(int which)
{
    if (which < 0 || which >= SD_MODEL_NUM_COUNTERS)
        return 0;
    return counters[which];
}
