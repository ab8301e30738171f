/* ------------------------------------------------------------------------- */
/* mi_model_util.c : CRC, checksum and byte helpers                          */
/* ------------------------------------------------------------------------- */
#include "mi_model_int.h"

/* ========================================================================= */
/* CRC                                                                       */
/* ========================================================================= */

uint32_t mi_crc32_words(uint32_t poly, const uint32_t *words, int count)
{
  uint32_t crc = 0;
  int      w;
  int      i;

  for (w = 0; w < count; w++) {
    for (i = 31; i >= 0; i--) {
      uint32_t feedback = ((crc >> 31) ^ (words[w] >> i)) & 1u;

      crc = (crc << 1) ^ (feedback ? poly : 0u);
    }
  }
  return crc;
}

/* key[0] holds bits 31:0, and bit 127 goes in first */
uint32_t mi_crc32_key(uint32_t poly, const uint32_t key[4])
{
  uint32_t words[4];

  words[0] = key[3];
  words[1] = key[2];
  words[2] = key[1];
  words[3] = key[0];
  return mi_crc32_words(poly, words, 4);
}

/* ========================================================================= */
/* Ones' complement                                                          */
/* ========================================================================= */

uint32_t mi_cksum_fold(uint64_t sum)
{
  while (sum >> 16) {
    sum = (sum & 0xFFFFu) + (sum >> 16);
  }
  return (uint32_t)sum;
}

uint16_t mi_cksum_bytes(const uint8_t *bytes, int len)
{
  uint64_t sum = 0;
  int      i;

  for (i = 0; i + 1 < len; i += 2) {
    sum += ((uint32_t)bytes[i] << 8) | bytes[i + 1];
  }
  if (len & 1) {
    sum += (uint32_t)bytes[len - 1] << 8;
  }
  return (uint16_t)(~mi_cksum_fold(sum) & 0xFFFFu);
}

/* ========================================================================= */
/* Arithmetic                                                                */
/* ========================================================================= */

/* Floor division by a power of two, so negative values round down */
int64_t mi_asr64(int64_t value, unsigned shift)
{
  int64_t divisor = (int64_t)1 << shift;

  if (value >= 0) {
    return value / divisor;
  }
  return -((-value + divisor - 1) / divisor);
}

int mi_bitmap_words(uint32_t bitmap)
{
  static const int weight[16] = {0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 1, 1, 1, 1};
  int              words = 0;
  int              bit;

  for (bit = 0; bit < 16; bit++) {
    if ((bitmap >> bit) & 1u) {
      words += weight[bit];
    }
  }
  return words;
}

/* ========================================================================= */
/* Big-endian access                                                         */
/* ========================================================================= */

uint32_t mi_be32(const uint8_t *bytes)
{
  return ((uint32_t)bytes[0] << 24) | ((uint32_t)bytes[1] << 16) |
         ((uint32_t)bytes[2] << 8) | bytes[3];
}

uint16_t mi_be16(const uint8_t *bytes)
{
  return (uint16_t)(((uint32_t)bytes[0] << 8) | bytes[1]);
}

void mi_put_be32(uint8_t *bytes, uint32_t value)
{
  bytes[0] = (uint8_t)(value >> 24);
  bytes[1] = (uint8_t)(value >> 16);
  bytes[2] = (uint8_t)(value >> 8);
  bytes[3] = (uint8_t)value;
}

void mi_put_be16(uint8_t *bytes, uint16_t value)
{
  bytes[0] = (uint8_t)(value >> 8);
  bytes[1] = (uint8_t)value;
}
