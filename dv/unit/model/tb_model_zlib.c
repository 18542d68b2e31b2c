/* zlib at a chosen window size for the model testbench */

#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

static unsigned char *window_in = NULL;
static size_t window_in_len = 0;
static size_t window_in_cap = 0;

void tb_window_clear(void) { window_in_len = 0; }

/* Append up to 8 bytes of a word, least significant byte first */
int tb_window_put8(long long word, int count) {
  int k;

  if (count < 0 || count > 8) {
    return Z_STREAM_ERROR;
  }
  if (window_in_len + (size_t)count > window_in_cap) {
    size_t cap = window_in_cap ? 2 * window_in_cap : 65536;
    unsigned char *grown;
    while (cap < window_in_len + (size_t)count) {
      cap *= 2;
    }
    grown = (unsigned char *)realloc(window_in, cap);
    if (grown == NULL) {
      return Z_MEM_ERROR;
    }
    window_in = grown;
    window_in_cap = cap;
  }
  for (k = 0; k < count; k++) {
    window_in[window_in_len++] = (unsigned char)((unsigned long long)word >> (8 * k));
  }
  return Z_OK;
}

/*
 * Deflate the staged bytes in zlib framing with the given windowBits and level, inflate the
 * result again and return its length, or a negative zlib code when either direction fails.
 */
int tb_window_deflate(int window_bits, int level) {
  z_stream strm;
  unsigned char *packed;
  unsigned char *back;
  uLong bound;
  int produced;
  int rc;

  memset(&strm, 0, sizeof(strm));
  rc = deflateInit2(&strm, level, Z_DEFLATED, window_bits, 8, Z_DEFAULT_STRATEGY);
  if (rc != Z_OK) {
    return rc;
  }
  bound = deflateBound(&strm, (uLong)window_in_len) + 64;
  packed = (unsigned char *)malloc(bound);
  if (packed == NULL) {
    deflateEnd(&strm);
    return Z_MEM_ERROR;
  }
  strm.next_in = window_in;
  strm.avail_in = (uInt)window_in_len;
  strm.next_out = packed;
  strm.avail_out = (uInt)bound;
  rc = deflate(&strm, Z_FINISH);
  produced = (int)strm.total_out;
  deflateEnd(&strm);
  if (rc != Z_STREAM_END) {
    free(packed);
    return rc < 0 ? rc : Z_BUF_ERROR;
  }

  /* Check the round trip */
  back = (unsigned char *)malloc(window_in_len + 1);
  if (back == NULL) {
    free(packed);
    return Z_MEM_ERROR;
  }
  memset(&strm, 0, sizeof(strm));
  rc = inflateInit2(&strm, window_bits);
  if (rc == Z_OK) {
    strm.next_in = packed;
    strm.avail_in = (uInt)produced;
    strm.next_out = back;
    strm.avail_out = (uInt)window_in_len + 1;
    rc = inflate(&strm, Z_FINISH);
    if (rc == Z_STREAM_END && (strm.total_out != window_in_len ||
                               memcmp(back, window_in, window_in_len) != 0)) {
      rc = Z_DATA_ERROR;
    }
    inflateEnd(&strm);
  }
  free(back);
  free(packed);
  return rc == Z_STREAM_END ? produced : (rc < 0 ? rc : Z_DATA_ERROR);
}

#ifdef __cplusplus
}
#endif
