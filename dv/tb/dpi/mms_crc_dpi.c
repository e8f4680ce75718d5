/* zlib CRC-32 for the testbench */
#include <zlib.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* crc is the running value as zlib returns it (0 to start); data[0..len-1] is appended */
unsigned int mms_crc32(unsigned int crc, const svOpenArrayHandle data, int len)
{
    const unsigned char *bytes = (const unsigned char *)svGetArrayPtr(data);
    if (len <= 0 || bytes == 0)
        return crc;
    return (unsigned int)crc32((uLong)crc, bytes, (uInt)len);
}

#ifdef __cplusplus
}
#endif
