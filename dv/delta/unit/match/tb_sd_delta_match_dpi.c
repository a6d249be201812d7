/* Pairs of the match unit testbench, and the reference model's anchors and
 * instruction list for them */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "sd_delta_model.h"

#define PART_MAX 65536
#define TABLE_ENTRIES 4096

enum {
    PAIR_IDENTICAL = 0,
    PAIR_IDENTICAL_REPEAT = 1,
    PAIR_UNRELATED = 2,
    PAIR_SUBSTITUTE = 3,
    PAIR_INSERT = 4,
    PAIR_DELETE = 5,
    PAIR_MOVED = 6,
    PAIR_RUN_EDIT = 7,
    PAIR_LITERAL_RUN = 8,
    PAIR_LITERAL_ONLY = 9,
    PAIR_MATCH_AFTER_RUN = 10,
    PAIR_FALSE_EARLY = 11,
    PAIR_BASE_END = 12,
    PAIR_TARGET_END = 13,
    PAIR_BASE_ZERO = 14,
    PAIR_CURSOR = 15,
    PAIR_EDITS = 16,
    PAIR_LONG = 17,
    PAIR_SMALL = 18,
    PAIR_SUBSTITUTE_MIDDLE = 19,
};

static uint8_t base[PART_MAX];
static uint8_t target[PART_MAX];
static int base_len;
static int target_len;
static uint64_t rng;

static int anchor_pos[2][PART_MAX];
static uint32_t anchor_hash[2][PART_MAX];
static int anchor_count[2];

static sd_dm_ins ins[PART_MAX + 1];
static int ins_count;

static uint32_t next32(void)
{
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return (uint32_t)(rng >> 16);
}

static int below(int n)
{
    return n > 0 ? (int)(next32() % (uint32_t)n) : 0;
}

static void fill(uint8_t *p, int n)
{
    for (int i = 0; i < n; i++)
        p[i] = (uint8_t)next32();
}

/* appends n bytes to the target, clipped at PART_MAX */
static void put(const uint8_t *p, int n)
{
    if (target_len + n > PART_MAX)
        n = PART_MAX - target_len;
    if (n > 0) {
        memmove(target + target_len, p, (size_t)n);
        target_len += n;
    }
}

static void put_random(int n)
{
    static uint8_t tmp[PART_MAX];
    if (n > PART_MAX)
        n = PART_MAX;
    fill(tmp, n);
    put(tmp, n);
}

/* target = base with count edits of 1 to max bytes, kinds from mask
 * (bit 0 substitution, 1 insertion, 2 deletion) */
static void edit(int count, int max, int mask)
{
    static int at[1024];
    if (count > 1024)
        count = 1024;
    for (int k = 0; k < count; k++)
        at[k] = below(base_len);
    for (int a = 1; a < count; a++)
        for (int b = a; b > 0 && at[b - 1] > at[b]; b--) {
            int t = at[b];
            at[b] = at[b - 1];
            at[b - 1] = t;
        }
    target_len = 0;
    int from = 0;
    for (int k = 0; k < count; k++) {
        if (at[k] < from)
            continue;
        put(base + from, at[k] - from);
        from = at[k];
        int size = 1 + below(max);
        int kind;
        do
            kind = below(3);
        while (!(mask & (1 << kind)));
        if (kind == 0) {
            for (int i = 0; i < size && from < base_len; i++, from++) {
                uint8_t v = (uint8_t)(base[from] ^ (1 + below(255)));
                put(&v, 1);
            }
        } else if (kind == 1) {
            put_random(size);
        } else {
            from += size;
            if (from > base_len)
                from = base_len;
        }
    }
    put(base + from, base_len - from);
}

static int has_false_early(void)
{
    static int entry_q[TABLE_ENTRIES];
    static int entry_check[TABLE_ENTRIES];
    int nb = sd_dm_anchors(base, base_len, 0x0F, anchor_pos[0], anchor_hash[0], PART_MAX);
    int nt = sd_dm_anchors(target, target_len, 0x0F, anchor_pos[1], anchor_hash[1], PART_MAX);
    for (int i = 0; i < TABLE_ENTRIES; i++)
        entry_check[i] = -1;
    for (int a = 0; a < nb; a++) {
        int index = (int)((anchor_hash[0][a] >> 8) & 0xFFF);
        entry_check[index] = (int)((anchor_hash[0][a] >> 20) & 0xFF);
        entry_q[index] = anchor_pos[0][a];
    }
    for (int a = 0; a < nt; a++) {
        int p = anchor_pos[1][a];
        int index = (int)((anchor_hash[1][a] >> 8) & 0xFFF);
        if (p - 15 >= 4096)
            break;
        if (entry_check[index] == (int)((anchor_hash[1][a] >> 20) & 0xFF) &&
            memcmp(target + p - 15, base + entry_q[index] - 15, 16) != 0)
            return 1;
    }
    return 0;
}

/* Builds the pair of one job. Returns 0, or -1 for an unknown kind. */
int tbm_make(int kind, int seed, int param)
{
    static uint8_t block[PART_MAX];
    rng = 0x9E3779B97F4A7C15ull ^ ((uint64_t)(uint32_t)seed << 20) ^ (uint64_t)(uint32_t)kind;
    for (int i = 0; i < 8; i++)
        next32();
    base_len = 0;
    target_len = 0;

    switch (kind) {
    case PAIR_IDENTICAL:
        base_len = param;
        fill(base, base_len);
        put(base, base_len);
        break;
    case PAIR_IDENTICAL_REPEAT:
        base_len = param;
        fill(base, base_len / 2);
        memcpy(base + base_len / 2, base, (size_t)(base_len / 2));
        if (base_len & 1)
            base[base_len - 1] = (uint8_t)next32();
        put(base, base_len);
        break;
    case PAIR_UNRELATED:
        base_len = param;
        fill(base, base_len);
        put_random(12288 + below(4096));
        break;
    case PAIR_SUBSTITUTE:
        base_len = 8192;
        fill(base, base_len);
        edit(param, 1, 1);
        break;
    case PAIR_INSERT:
        base_len = 8192;
        fill(base, base_len);
        edit(param, 64, 2);
        break;
    case PAIR_DELETE:
        base_len = 8192;
        fill(base, base_len);
        edit(param, 64, 4);
        break;
    case PAIR_MOVED: {
        /* blocks of the base in another order, some twice */
        base_len = 16384;
        fill(base, base_len);
        int blocks = param;
        int size = base_len / blocks;
        for (int k = 0; k < blocks + 2; k++) {
            int b = below(blocks);
            put(base + b * size, size);
        }
        break;
    }
    case PAIR_RUN_EDIT: {
        /* one byte changed at param % 8192; from param 8192 on the run of one
         * value ends the base (4 KiB random, 4 KiB run), below it the run
         * sits at 3,000 to 6,000 between random bytes */
        int at = param % 8192;
        base_len = 8192;
        fill(base, base_len);
        if (param >= 8192)
            memset(base + 4096, 0x5A, 4096);
        else
            memset(base + 3000, 0x5A, 3000);
        put(base, base_len);
        target[at] = (uint8_t)(target[at] ^ 0x81);
        break;
    }
    case PAIR_LITERAL_RUN: {
        /* matches around a literal run of param bytes */
        base_len = 24576;
        fill(base, base_len);
        put(base, 2000);
        put_random(param);
        put(base + 2000, 3000);
        break;
    }
    case PAIR_LITERAL_ONLY:
        /* a base too short for an anchor, so the whole target is literals */
        base_len = 14;
        fill(base, base_len);
        put_random(param);
        break;
    case PAIR_MATCH_AFTER_RUN:
        base_len = 8192;
        fill(base, base_len);
        put_random(param);
        put(base + 1000, 3000);
        break;
    case PAIR_FALSE_EARLY: {
        /* unrelated pairs, redrawn until a false candidate starts before 4,096 */
        base_len = 65536;
        for (int tries = 0; tries < 200; tries++) {
            fill(base, base_len);
            target_len = 0;
            put_random(12288);
            if (has_false_early())
                return 0;
        }
        return -2;
    }
    case PAIR_BASE_END:
        /* the match runs into the base end, then literals */
        base_len = 6000 + below(64);
        fill(base, base_len);
        put(base + param, base_len - param);
        put_random(300 + below(64));
        break;
    case PAIR_TARGET_END:
        base_len = 9000;
        fill(base, base_len);
        put(base + param, 5000);
        break;
    case PAIR_BASE_ZERO:
        /* literals, then the base from position 0 */
        base_len = 5000;
        fill(base, base_len);
        put_random(param);
        put(base, base_len);
        break;
    case PAIR_CURSOR:
        /* deletions of param bytes, so backward compares stop at the cursor */
        base_len = 8192;
        fill(base, base_len);
        for (int at = 0; at < base_len;) {
            int size = 200 + below(800);
            if (at + size > base_len)
                size = base_len - at;
            put(base + at, size);
            at += size + param;
        }
        break;
    case PAIR_EDITS:
        base_len = 8192;
        fill(base, base_len);
        edit(param, 64, 7);
        break;
    case PAIR_LONG:
        base_len = 65536;
        fill(base, base_len);
        edit(param, 64, 7);
        break;
    case PAIR_SUBSTITUTE_MIDDLE: {
        /* one byte changed away from both ends, with anchors on either side */
        int at = 1024 + below(param > 2048 ? param - 2048 : 1);
        base_len = param;
        fill(base, base_len);
        put(base, base_len);
        target[at] = (uint8_t)(target[at] ^ (1 + below(255)));
        break;
    }
    case PAIR_SMALL:
        base_len = 1 + below(200);
        fill(base, base_len);
        memcpy(block, base, (size_t)base_len);
        target_len = 0;
        if (below(2))
            put(block, base_len);
        put_random(below(param + 1));
        if (below(2))
            put(block, base_len);
        break;
    default:
        return -1;
    }
    return 0;
}

int tbm_base_len(void) { return base_len; }
int tbm_target_len(void) { return target_len; }
int tbm_base_byte(int i) { return base[i]; }
int tbm_target_byte(int i) { return target[i]; }

/* anchors of the base (which 0) or the target (which 1) */
int tbm_anchors(int which, int mask)
{
    const uint8_t *part = which ? target : base;
    int len = which ? target_len : base_len;
    anchor_count[which] = sd_dm_anchors(part, len, (unsigned)mask, anchor_pos[which],
                                        anchor_hash[which], PART_MAX);
    return anchor_count[which];
}

int tbm_anchor_pos(int which, int k) { return anchor_pos[which][k]; }
int tbm_anchor_hash(int which, int k) { return (int)anchor_hash[which][k]; }

/* the model's instruction list */
int tbm_expect(int mask)
{
    ins_count = sd_dm_instructions(base, base_len, target, target_len, (unsigned)mask, ins,
                                   PART_MAX + 1);
    return ins_count;
}

int tbm_ins_kind(int k) { return ins[k].kind; }
int tbm_ins_offset(int k) { return (int)ins[k].offset; }
int tbm_ins_length(int k) { return (int)ins[k].length; }
