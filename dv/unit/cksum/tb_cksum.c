/* zlib checksums with a start value for the checksum testbench */

#include <stdint.h>
#include <stdlib.h>

#include <zlib.h>

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

static unsigned char *tb_bytes;
static size_t tb_len;
static size_t tb_cap;

void tb_cksum_clear(void) { tb_len = 0; }

/* Returns 0, or -1 when the buffer cannot grow */
int tb_cksum_put(int value) {
  if (tb_len == tb_cap) {
    size_t cap = tb_cap ? 2 * tb_cap : 4096;
    unsigned char *grown = (unsigned char *)realloc(tb_bytes, cap);
    if (grown == NULL) return -1;
    tb_bytes = grown;
    tb_cap = cap;
  }
  tb_bytes[tb_len++] = (unsigned char)value;
  return 0;
}

/* Continue a checksum over the buffer, as a stream's later job does */
int tb_cksum_crc32(int seed) {
  return (int)crc32((uLong)(uint32_t)seed, tb_bytes, (uInt)tb_len);
}

int tb_cksum_adler32(int seed) {
  return (int)adler32((uLong)(uint32_t)seed, tb_bytes, (uInt)tb_len);
}

#ifdef __cplusplus
}
#endif
