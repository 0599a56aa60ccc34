#include "vp_model.h"

uint32_t vp_crc32(const uint8_t *data, size_t len)
{
  uint32_t crc = 0xFFFFFFFFu;

  for (size_t i = 0; i < len; i++) {
    crc ^= data[i];
    for (int bit = 0; bit < 8; bit++) {
      crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
    }
  }
  return crc ^ 0xFFFFFFFFu;
}

size_t vp_append_fcs(uint8_t *frame, size_t len)
{
  uint32_t fcs = vp_crc32(frame, len);

  // the fcs goes out least significant octet first
  for (int i = 0; i < 4; i++) {
    frame[len + i] = (uint8_t)(fcs >> (8 * i));
  }
  return len + 4;
}

int vp_check_fcs(const uint8_t *frame, size_t len)
{
  if (len < 4) {
    return 0;
  }
  return vp_crc32(frame, len) == VP_CRC32_RESIDUE;
}
