/* Cut list of the reference model for one data file, built by make cutcheck */
#ifdef SD_MODEL_CUTCHECK

#include <ctype.h>
#include <errno.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sd_model.h"

#define LINE_MAX_CHARS 4096
#define GEAR_ENTRIES 256

struct settings {
    unsigned long long min_size;
    unsigned long long avg_size;
    unsigned long long max_size;
    unsigned long long mask_strict;
    unsigned long long mask_loose;
    char gear_table[LINE_MAX_CHARS];
    int seen_min;
    int seen_avg;
    int seen_max;
    int seen_strict;
    int seen_loose;
    int seen_gear;
};

static int fail(const char *text, const char *detail)
{
    printf("cutcheck: %s%s%s\n", text, detail ? " " : "", detail ? detail : "");
    printf("SD_TEST_RESULT: FAIL\n");
    return 1;
}

/* Strips the comment and the line end. Returns 0 for a line with nothing left. */
static int clean_line(char *line)
{
    char *hash = strchr(line, '#');
    size_t length;

    if (hash)
        *hash = '\0';
    length = strlen(line);
    while (length > 0 && isspace((unsigned char)line[length - 1]))
        line[--length] = '\0';
    while (isspace((unsigned char)*line))
        memmove(line, line + 1, strlen(line));
    return line[0] != '\0';
}

/* One unsigned number, decimal or 0x hex, and nothing else */
static int parse_number(const char *text, unsigned long long *value)
{
    char *end;

    if (!isdigit((unsigned char)text[0]))
        return 0;
    errno = 0;
    *value = strtoull(text, &end, 0);
    return errno == 0 && end != text && *end == '\0';
}

static int read_settings(const char *path, int gear_build, struct settings *set)
{
    FILE *file = fopen(path, "r");
    char line[LINE_MAX_CHARS];
    int number = 0;

    memset(set, 0, sizeof(*set));
    if (!file)
        return fail("cannot read the register settings", path);
    while (fgets(line, sizeof(line), file)) {
        char key[64];
        char value[LINE_MAX_CHARS];
        char extra;
        unsigned long long parsed = 0;
        int *seen;

        number++;
        if (!clean_line(line))
            continue;
        if (sscanf(line, "%63s %4095s %c", key, value, &extra) != 2) {
            printf("cutcheck: %s:%d: expected a name and a value\n", path, number);
            fclose(file);
            return fail("unparsed line in the register settings", NULL);
        }
        if (!strcmp(key, "GEAR_TABLE")) {
            seen = &set->seen_gear;
            /* a relative table path starts at the settings file */
            const char *slash = strrchr(path, '/');
            size_t folder = value[0] == '/' || !slash ? 0 : (size_t)(slash - path) + 1;

            if (folder + strlen(value) >= sizeof(set->gear_table)) {
                fclose(file);
                return fail("Gear table path too long", value);
            }
            memcpy(set->gear_table, path, folder);
            strcpy(set->gear_table + folder, value);
        } else {
            if (!parse_number(value, &parsed)) {
                printf("cutcheck: %s:%d: %s is not a number\n", path, number, value);
                fclose(file);
                return fail("unparsed line in the register settings", NULL);
            }
            if (!strcmp(key, "MIN_SIZE")) {
                seen = &set->seen_min;
                set->min_size = parsed;
            } else if (!strcmp(key, "AVG_SIZE")) {
                seen = &set->seen_avg;
                set->avg_size = parsed;
            } else if (!strcmp(key, "MAX_SIZE")) {
                seen = &set->seen_max;
                set->max_size = parsed;
            } else if (!strcmp(key, "MASK_STRICT")) {
                seen = &set->seen_strict;
                set->mask_strict = parsed;
            } else if (!strcmp(key, "MASK_LOOSE")) {
                seen = &set->seen_loose;
                set->mask_loose = parsed;
            } else {
                printf("cutcheck: %s:%d: unknown setting %s\n", path, number, key);
                fclose(file);
                return fail("unparsed line in the register settings", NULL);
            }
        }
        if (*seen) {
            printf("cutcheck: %s:%d: %s given twice\n", path, number, key);
            fclose(file);
            return fail("unparsed line in the register settings", NULL);
        }
        *seen = 1;
    }
    fclose(file);

    if (!set->seen_min || !set->seen_avg || !set->seen_max || !set->seen_strict || !set->seen_loose)
        return fail("register settings need MIN_SIZE, AVG_SIZE, MAX_SIZE, MASK_STRICT and MASK_LOOSE",
                    path);
    if (gear_build != set->seen_gear)
        return fail(gear_build ? "the Gear build needs GEAR_TABLE" : "the Rabin build takes no GEAR_TABLE",
                    path);

    /* the register file refuses anything else */
    if (set->min_size < 2048 || set->max_size > 65536 || set->min_size > set->avg_size ||
        set->avg_size > set->max_size)
        return fail("sizes outside 2048 <= MIN_SIZE <= AVG_SIZE <= MAX_SIZE <= 65536", path);
    return 0;
}

static int load_gear_table(const char *path)
{
    FILE *file = fopen(path, "r");
    char line[LINE_MAX_CHARS];
    int number = 0;
    int entries = 0;

    if (!file)
        return fail("cannot read the Gear table", path);
    while (fgets(line, sizeof(line), file)) {
        unsigned long long value;

        number++;
        if (!clean_line(line))
            continue;
        if (!parse_number(line, &value) || entries == GEAR_ENTRIES) {
            printf("cutcheck: %s:%d: expected one of %d table words\n", path, number, GEAR_ENTRIES);
            fclose(file);
            return fail("unparsed line in the Gear table", NULL);
        }
        sd_model_gear_write(entries++, value);
    }
    fclose(file);
    if (entries != GEAR_ENTRIES)
        return fail("the Gear table needs 256 words", path);
    return 0;
}

static int read_cut_list(const char *path, unsigned long long **cuts, size_t *count)
{
    FILE *file = fopen(path, "r");
    char line[LINE_MAX_CHARS];
    size_t capacity = 0;
    int number = 0;

    *cuts = NULL;
    *count = 0;
    if (!file)
        return fail("cannot read the cut list", path);
    while (fgets(line, sizeof(line), file)) {
        unsigned long long value;

        number++;
        if (!clean_line(line))
            continue;
        if (!parse_number(line, &value) || (*count > 0 && value <= (*cuts)[*count - 1])) {
            printf("cutcheck: %s:%d: expected one end offset, above the previous one\n", path, number);
            fclose(file);
            return fail("unparsed line in the cut list", NULL);
        }
        if (*count == capacity) {
            capacity = capacity ? 2 * capacity : 1024;
            *cuts = realloc(*cuts, capacity * sizeof(**cuts));
            if (!*cuts) {
                fclose(file);
                return fail("out of memory", NULL);
            }
        }
        (*cuts)[(*count)++] = value;
    }
    fclose(file);
    return 0;
}

/* Compares the chunks waiting in the model with the list. Returns 1 on a
   difference. The END marker gives the instance length. */
static int drain(const unsigned long long *cuts, size_t count, size_t *matched,
                 unsigned long long *instance_length)
{
    int kind;
    unsigned long long offset;
    int length;
    int reason;
    unsigned long long digest[4];
    int squashed;

    while (sd_model_pop(0, &kind, &offset, &length, &reason, &digest[0], &digest[1], &digest[2],
                        &digest[3], &squashed)) {
        unsigned long long end = offset + (unsigned long long)length;

        if (kind == SD_MODEL_KIND_END)
            *instance_length = offset;
        if (kind != SD_MODEL_KIND_CHUNK)
            continue;
        if (*matched == count) {
            printf("cutcheck: cut %zu: the model cuts at %llu, the list has no more cuts\n", *matched + 1,
                   end);
            return 1;
        }
        if (cuts[*matched] != end) {
            printf("cutcheck: cut %zu: the model cuts at %llu, the list at %llu\n", *matched + 1, end,
                   cuts[*matched]);
            return 1;
        }
        (*matched)++;
    }
    return 0;
}

int main(int argc, char **argv)
{
    struct settings set;
    unsigned long long *cuts;
    size_t count;
    size_t matched = 0;
    unsigned long long total = 0;
    unsigned long long instance_length = ~0ULL;
    unsigned char buffer[65536];
    FILE *data;
    size_t got;
    int gear_build;

    if (argc != 5 || (strcmp(argv[1], "rabin") && strcmp(argv[1], "gear")))
        return fail("usage: sd_model_cutcheck rabin|gear CONFIG DATA CUTS", NULL);
    gear_build = !strcmp(argv[1], "gear");

    if (read_settings(argv[2], gear_build, &set))
        return 1;
    if (read_cut_list(argv[4], &cuts, &count))
        return 1;
    data = fopen(argv[3], "rb");
    if (!data)
        return fail("cannot read the data file", argv[3]);

    sd_model_reset(gear_build);
    sd_model_config((int)set.min_size, (int)set.avg_size, (int)set.max_size, set.mask_strict,
                    set.mask_loose);
    if (gear_build && load_gear_table(set.gear_table)) {
        fclose(data);
        return 1;
    }

    /* the whole file is one stream instance, closed by TLAST */
    while ((got = fread(buffer, 1, sizeof(buffer), data)) > 0) {
        size_t at;

        for (at = 0; at < got; at += 8) {
            unsigned long long word = 0;
            int bytes = got - at < 8 ? (int)(got - at) : 8;
            int lane;

            for (lane = 0; lane < bytes; lane++)
                word |= (unsigned long long)buffer[at + (size_t)lane] << (8 * lane);
            sd_model_push(0, word, bytes);
        }
        total += got;
        if (drain(cuts, count, &matched, &instance_length)) {
            fclose(data);
            return fail("cut lists differ", NULL);
        }
    }
    if (ferror(data)) {
        fclose(data);
        return fail("error reading the data file", argv[3]);
    }
    fclose(data);
    sd_model_last(0);
    if (drain(cuts, count, &matched, &instance_length))
        return fail("cut lists differ", NULL);
    if (instance_length != total) {
        printf("cutcheck: the model's END record gives %llu bytes for a file of %llu\n",
               instance_length, total);
        return fail("the model did not close the stream", NULL);
    }
    if (matched != count) {
        printf("cutcheck: cut %zu: the model ends at %llu, the list cuts at %llu\n", matched + 1, total,
               cuts[matched]);
        return fail("cut lists differ", NULL);
    }

    printf("cutcheck: %s build, %llu bytes, %zu cuts match\n", argv[1], total, count);
    printf("SD_TEST_RESULT: PASS\n");
    free(cuts);
    return 0;
}

#endif
