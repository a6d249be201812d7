/* The reference model's functions on the fixed byte arrays of the data tests */
#include <stdint.h>
#include <svdpi.h>

#ifdef __cplusplus
extern "C" {
#endif

#include "sd_delta_model.h"

static const uint8_t *in_bytes(const svOpenArrayHandle a)
{
    return (const uint8_t *)svGetArrayPtr(a);
}

int sd_dt_anchors(const svOpenArrayHandle part, int len, int anchor_mask,
                  const svOpenArrayHandle pos, const svOpenArrayHandle hash)
{
    return sd_dm_anchors(in_bytes(part), len, (unsigned)anchor_mask, (int *)svGetArrayPtr(pos),
                         (uint32_t *)svGetArrayPtr(hash), svSize(pos, 1));
}

/* kind 0 COPY, 1 INSERT, as SD_DM_COPY and SD_DM_INSERT */
int sd_dt_instructions(const svOpenArrayHandle base, int base_len, const svOpenArrayHandle target,
                       int target_len, int anchor_mask, const svOpenArrayHandle kind,
                       const svOpenArrayHandle offset, const svOpenArrayHandle length)
{
    static sd_dm_ins list[65536];
    int cap = svSize(kind, 1);
    int *k = (int *)svGetArrayPtr(kind);
    int *o = (int *)svGetArrayPtr(offset);
    int *l = (int *)svGetArrayPtr(length);
    int count;
    if (cap > 65536)
        cap = 65536;
    count = sd_dm_instructions(in_bytes(base), base_len, in_bytes(target), target_len,
                               (unsigned)anchor_mask, list, cap);
    for (int i = 0; i < count && i < cap; i++) {
        k[i] = list[i].kind;
        o[i] = (int)list[i].offset;
        l[i] = (int)list[i].length;
    }
    return count;
}

#ifdef __cplusplus
}
#endif
