/* zlib CRC-32 and exit for the bk_mac testbench */

#include <stdio.h>
#include <stdlib.h>
#include <zlib.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Chain zlib's crc32 one byte at a time */
unsigned int tb_zlib_crc32(unsigned int crc, unsigned char data)
{
    return (unsigned int)crc32((uLong)crc, &data, 1);
}

/* Leave with a status after the summary line */
void tb_exit(int code)
{
    fflush(stdout);
    exit(code);
}

#ifdef __cplusplus
}
#endif
