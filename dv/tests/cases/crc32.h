/* crc32.h: CRC32 (IEEE 802.3, reflected polynomial 0xEDB88320) for the compute programs:
 * bitwise (branch-free) and table-driven forms. */
#ifndef CRC32_H
#define CRC32_H

#define CRC32_POLY 0xEDB88320u

static inline unsigned crc32_bitwise(const unsigned char *p, unsigned n, unsigned crc) {
  crc = ~crc;
  while (n--) {
    crc ^= *p++;
    for (int k = 0; k < 8; k++) crc = (crc >> 1) ^ (CRC32_POLY & (0u - (crc & 1u)));
  }
  return ~crc;
}

static inline void crc32_build_table(unsigned *table) {
  for (unsigned i = 0; i < 256; i++) {
    unsigned c = i;
    for (int k = 0; k < 8; k++) c = (c >> 1) ^ (CRC32_POLY & (0u - (c & 1u)));
    table[i] = c;
  }
}

static inline unsigned crc32_table(const unsigned *table, const unsigned char *p, unsigned n,
                                   unsigned crc) {
  crc = ~crc;
  while (n--) crc = table[(crc ^ *p++) & 0xFFu] ^ (crc >> 8);
  return ~crc;
}

#endif
