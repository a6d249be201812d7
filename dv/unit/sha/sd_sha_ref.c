/* SHA-256 of a byte message for the SHA bank testbench, from libcrypto */
#include <stddef.h>
#include <openssl/sha.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

void sd_tb_sha256(const svOpenArrayHandle message, int length, svOpenArrayHandle digest)
{
    static const unsigned char empty[1] = {0};
    const unsigned char *data = empty;

    if (length > 0)
        data = (const unsigned char *)svGetArrayPtr(message);
    SHA256(data, (size_t)length, (unsigned char *)svGetArrayPtr(digest));
}

#ifdef __cplusplus
}
#endif
