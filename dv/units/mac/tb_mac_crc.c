#include <zlib.h>

#ifdef __cplusplus
extern "C" {
#endif

/* zlib's crc32, fed one octet at a time */
unsigned int tb_mac_crc32(unsigned int crc, unsigned char value)
{
    return (unsigned int)crc32((uLong)crc, &value, 1);
}

#ifdef __cplusplus
}
#endif
