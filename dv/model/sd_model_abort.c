/* ABORT records outstanding per stream, ABORT_FULL and the refusal of ABORT writes */
#include <stdio.h>

#include "sd_model.h"
#include "sd_model_internal.h"

/*
 * A record leaves the count two cycles after its last beat, so each stream
 * keeps the cycles at which its sent records stop counting. They are
 * retired lazily when a later cycle is asked about.
 */
struct abort_book {
    int outstanding;
    long long leaves[SD_MODEL_ABORT_DEPTH];
    int leaving;
};

static struct abort_book books[SD_MODEL_NUM_STREAMS];

void sd_abort_clear(void)
{
    int stream;

    for (stream = 0; stream < SD_MODEL_NUM_STREAMS; stream++) {
        books[stream].outstanding = 0;
        books[stream].leaving = 0;
    }
}

void sd_model_abort_clear(void)
{
    sd_abort_clear();
}

static void retire(struct abort_book *book, long long cycle)
{
    int kept = 0;
    int index;

    for (index = 0; index < book->leaving; index++) {
        if (book->leaves[index] <= cycle)
            book->outstanding--;
        else
            book->leaves[kept++] = book->leaves[index];
    }
    book->leaving = kept;
}

int sd_model_abort_outstanding(int stream, long long cycle)
{
    if (stream < 0 || stream >= SD_MODEL_NUM_STREAMS)
        return 0;
    retire(&books[stream], cycle);
    return books[stream].outstanding;
}

int sd_model_abort_full(long long cycle)
{
    int full = 0;
    int stream;

    for (stream = 0; stream < SD_MODEL_NUM_STREAMS; stream++)
        if (sd_model_abort_outstanding(stream, cycle) >= SD_MODEL_ABORT_DEPTH)
            full |= 1 << stream;
    return full;
}

int sd_model_abort_write(int mask, long long cycle)
{
    int stream;

    mask &= 0xFFFF;
    if (sd_model_abort_full(cycle) & mask)
        return 0;
    for (stream = 0; stream < SD_MODEL_NUM_STREAMS; stream++)
        if (mask >> stream & 1)
            books[stream].outstanding++;
    return 1;
}

int sd_model_abort_sent(int stream, long long cycle)
{
    struct abort_book *book;

    if (stream < 0 || stream >= SD_MODEL_NUM_STREAMS)
        return 0;
    book = &books[stream];
    retire(book, cycle);
    if (book->outstanding - book->leaving <= 0) {
        fprintf(stderr, "sd_model: ABORT record of stream %d with none outstanding\n", stream);
        return 0;
    }
    book->leaves[book->leaving++] = cycle + 2;
    return 1;
}
