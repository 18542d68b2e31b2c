/* zlib with preset dictionaries for the decompressor testbench */

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include <zlib.h>

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Returned when zlib refuses the dictionary the stream names */
#define TB_DICT_WRONG (-100)

/* Buffers: 0 the data or stream, 1 the dictionary, 2 the result */
typedef struct {
  unsigned char *bytes;
  size_t len;
  size_t cap;
} tb_buf_t;

static tb_buf_t tb_bufs[3];

static int tb_reserve(tb_buf_t *buf, size_t need) {
  unsigned char *grown;
  size_t cap;

  if (need <= buf->cap) {
    return 0;
  }
  cap = buf->cap ? buf->cap : 65536;
  while (cap < need) {
    cap *= 2;
  }
  grown = (unsigned char *)realloc(buf->bytes, cap);
  if (grown == NULL) {
    return -1;
  }
  buf->bytes = grown;
  buf->cap = cap;
  return 0;
}

static int tb_window_bits(int framing) {
  switch (framing) {
    case 0:
      return -15;
    case 1:
      return 15;
    default:
      return 0;
  }
}

void tb_dict_clear(int which) {
  if (which >= 0 && which < 3) {
    tb_bufs[which].len = 0;
  }
}

/* Append the low count bytes of word, least significant byte first */
int tb_dict_put8(int which, long long word, int count) {
  tb_buf_t *buf;
  int k;

  if (which < 0 || which > 1 || count < 0 || count > 8) {
    return Z_STREAM_ERROR;
  }
  buf = &tb_bufs[which];
  if (tb_reserve(buf, buf->len + (size_t)count) != 0) {
    return Z_MEM_ERROR;
  }
  for (k = 0; k < count; k++) {
    buf->bytes[buf->len++] = (unsigned char)((unsigned long long)word >> (8 * k));
  }
  return Z_OK;
}

/* Read 8 result bytes from index, zero past the end */
long long tb_dict_get8(int index) {
  unsigned long long word = 0;
  int k;

  for (k = 7; k >= 0; k--) {
    size_t at = (size_t)index + (size_t)k;
    word <<= 8;
    if (index >= 0 && at < tb_bufs[2].len) {
      word |= tb_bufs[2].bytes[at];
    }
  }
  return (long long)word;
}

/* Compress buffer 0 with buffer 1 as the dictionary, raw (0) or zlib (1) */
int tb_dict_deflate(int framing, int level) {
  z_stream strm;
  uLong bound;
  int bits;
  int rc;

  tb_bufs[2].len = 0;
  bits = tb_window_bits(framing);
  if (bits == 0) {
    return Z_STREAM_ERROR;
  }
  memset(&strm, 0, sizeof(strm));
  rc = deflateInit2(&strm, level, Z_DEFLATED, bits, 8, Z_DEFAULT_STRATEGY);
  if (rc != Z_OK) {
    return rc;
  }
  if (tb_bufs[1].len != 0) {
    rc = deflateSetDictionary(&strm, tb_bufs[1].bytes, (uInt)tb_bufs[1].len);
    if (rc != Z_OK) {
      deflateEnd(&strm);
      return rc;
    }
  }
  bound = deflateBound(&strm, (uLong)tb_bufs[0].len) + 64;
  if (tb_reserve(&tb_bufs[2], bound) != 0) {
    deflateEnd(&strm);
    return Z_MEM_ERROR;
  }
  strm.next_in = tb_bufs[0].bytes;
  strm.avail_in = (uInt)tb_bufs[0].len;
  strm.next_out = tb_bufs[2].bytes;
  strm.avail_out = (uInt)bound;
  rc = deflate(&strm, Z_FINISH);
  tb_bufs[2].len = strm.total_out;
  deflateEnd(&strm);
  if (rc != Z_STREAM_END) {
    tb_bufs[2].len = 0;
    return rc < 0 ? rc : Z_BUF_ERROR;
  }
  return (int)tb_bufs[2].len;
}

/* Inflate buffer 0 with buffer 1 as the dictionary, as an application would: set it at once for
   a raw stream, and when zlib asks for it for a zlib stream. Returns the output length, a
   negative zlib code, or TB_DICT_WRONG when zlib refuses the dictionary. */
int tb_dict_inflate(int framing, int dst_cap, int *consumed) {
  z_stream strm;
  int bits;
  int rc;

  *consumed = 0;
  tb_bufs[2].len = 0;
  bits = tb_window_bits(framing);
  if (bits == 0 || dst_cap < 0 || tb_reserve(&tb_bufs[2], (size_t)dst_cap + 1) != 0) {
    return Z_STREAM_ERROR;
  }
  memset(&strm, 0, sizeof(strm));
  rc = inflateInit2(&strm, bits);
  if (rc != Z_OK) {
    return rc;
  }
  if (framing == 0 && tb_bufs[1].len != 0) {
    rc = inflateSetDictionary(&strm, tb_bufs[1].bytes, (uInt)tb_bufs[1].len);
    if (rc != Z_OK) {
      inflateEnd(&strm);
      return rc;
    }
  }
  strm.next_in = tb_bufs[0].bytes;
  strm.avail_in = (uInt)tb_bufs[0].len;
  strm.next_out = tb_bufs[2].bytes;
  strm.avail_out = (uInt)dst_cap;
  rc = inflate(&strm, Z_FINISH);
  if (rc == Z_NEED_DICT && tb_bufs[1].len != 0) {
    if (inflateSetDictionary(&strm, tb_bufs[1].bytes, (uInt)tb_bufs[1].len) != Z_OK) {
      *consumed = (int)(tb_bufs[0].len - strm.avail_in);
      inflateEnd(&strm);
      return TB_DICT_WRONG;
    }
    rc = inflate(&strm, Z_FINISH);
  }
  /* Count from avail_in, because inflate leaves total_in behind by the header when it returns
     Z_NEED_DICT */
  *consumed = (int)(tb_bufs[0].len - strm.avail_in);
  tb_bufs[2].len = strm.total_out;
  inflateEnd(&strm);
  if (rc != Z_STREAM_END) {
    tb_bufs[2].len = 0;
    if (rc == Z_NEED_DICT || rc >= 0) {
      return rc == Z_NEED_DICT ? Z_DATA_ERROR : Z_BUF_ERROR;
    }
    return rc;
  }
  return (int)tb_bufs[2].len;
}

int tb_dict_adler32(int which) {
  if (which < 0 || which > 2) {
    return 0;
  }
  return (int)(uint32_t)adler32(adler32(0L, Z_NULL, 0), tb_bufs[which].bytes,
                                (uInt)tb_bufs[which].len);
}

#ifdef __cplusplus
}
#endif
