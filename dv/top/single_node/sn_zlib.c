#include <zlib.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// zlib's crc32 over the first len octets of an open byte array
unsigned int sn_zlib_crc32(const svOpenArrayHandle data, int len)
{
  const unsigned char *octets = (const unsigned char *)svGetArrayPtr(data);

  if (len <= 0 || len > svSize(data, 1)) {
    return 0;
  }
  return (unsigned int)crc32(0L, octets, (uInt)len);
}

#ifdef __cplusplus
}
#endif
