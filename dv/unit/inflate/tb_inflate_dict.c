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

/* Stream cuts: source offset, unused bits of the last byte, output offset */
typedef struct {
  int in;
  int bits;
  int out;
} tb_cut_t;

#define TB_MAX_CUTS 4096

static tb_cut_t tb_cuts[TB_MAX_CUTS];
static int tb_ncuts;

static void tb_cut_add(int in, int bits, int out) {
  if (tb_ncuts < TB_MAX_CUTS) {
    tb_cuts[tb_ncuts].in = in;
    tb_cuts[tb_ncuts].bits = bits;
    tb_cuts[tb_ncuts].out = out;
    tb_ncuts++;
  }
}

/* Compress buffer 0 with buffer 1 as the dictionary, flushing with flush (Z_SYNC_FLUSH or
   Z_BLOCK) after every `every` input bytes. A sync flush ends on a byte boundary, so each one
   is recorded as a cut with no leftover bits. Returns the stream length or a zlib code. */
int tb_dict_deflate_flush(int framing, int level, int every, int flush) {
  z_stream strm;
  uLong bound;
  size_t pos;
  int bits;
  int rc;

  tb_bufs[2].len = 0;
  tb_ncuts = 0;
  bits = framing == 2 ? 31 : tb_window_bits(framing);
  if (every <= 0) {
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
  bound = deflateBound(&strm, (uLong)tb_bufs[0].len) + 64 + 8 * (tb_bufs[0].len / every + 1);
  if (tb_reserve(&tb_bufs[2], bound) != 0) {
    deflateEnd(&strm);
    return Z_MEM_ERROR;
  }
  strm.next_out = tb_bufs[2].bytes;
  strm.avail_out = (uInt)bound;
  pos = 0;
  do {
    size_t n = tb_bufs[0].len - pos;
    int last;
    if (n > (size_t)every) {
      n = (size_t)every;
    }
    last = (pos + n == tb_bufs[0].len);
    strm.next_in = tb_bufs[0].bytes + pos;
    strm.avail_in = (uInt)n;
    rc = deflate(&strm, last ? Z_FINISH : flush);
    pos += n;
    if (!last && rc == Z_OK && flush == Z_SYNC_FLUSH) {
      tb_cut_add((int)strm.total_out, 0, (int)pos);
    }
  } while (pos < tb_bufs[0].len && rc == Z_OK);
  tb_bufs[2].len = strm.total_out;
  deflateEnd(&strm);
  if (rc != Z_STREAM_END) {
    tb_bufs[2].len = 0;
    return rc < 0 ? rc : Z_BUF_ERROR;
  }
  return (int)tb_bufs[2].len;
}

/* Inflate the first len bytes of buffer 0 a block at a time, with buffer 1 as the dictionary,
   and record as a cut every point where zlib stops after the framing header or after a block
   that is not the last one. Returns 1 at the end of the stream, 0 when the input ends at a
   cut, -1 when it ends anywhere else, or a negative zlib code below -1 on a damaged stream.
   The output is left in buffer 2 and its length in *produced, the bytes read in *consumed. */
int tb_dict_scan(int framing, int len, int *produced, int *consumed) {
  z_stream strm;
  size_t cap;
  int bits;
  int rc;
  int state;
  int stuck;

  *produced = 0;
  *consumed = 0;
  tb_bufs[2].len = 0;
  tb_ncuts = 0;
  bits = framing == 2 ? 31 : tb_window_bits(framing);
  if (len < 0 || (size_t)len > tb_bufs[0].len) {
    return Z_STREAM_ERROR;
  }
  cap = (size_t)len * 1100 + 70000;
  if (cap > ((size_t)1 << 23)) {
    cap = (size_t)1 << 23;
  }
  if (tb_reserve(&tb_bufs[2], cap) != 0) {
    return Z_MEM_ERROR;
  }
  memset(&strm, 0, sizeof(strm));
  rc = inflateInit2(&strm, bits);
  if (rc != Z_OK) {
    return rc;
  }
  if (framing == 0 && tb_bufs[1].len != 0) {
    inflateSetDictionary(&strm, tb_bufs[1].bytes, (uInt)tb_bufs[1].len);
  }
  strm.next_in = tb_bufs[0].bytes;
  strm.avail_in = (uInt)len;
  strm.next_out = tb_bufs[2].bytes;
  strm.avail_out = (uInt)cap;
  state = -1;
  stuck = 0;
  for (;;) {
    uInt before = strm.avail_in;
    uLong out_before = strm.total_out;
    rc = inflate(&strm, Z_BLOCK);
    /* A stop with nothing done, such as right after the dictionary is set, is retried once */
    if (rc == Z_BUF_ERROR && strm.avail_in != 0 && stuck == 0) {
      stuck = 1;
      continue;
    }
    stuck = 0;
    if (rc == Z_NEED_DICT && tb_bufs[1].len != 0) {
      if (inflateSetDictionary(&strm, tb_bufs[1].bytes, (uInt)tb_bufs[1].len) != Z_OK) {
        rc = Z_DATA_ERROR;
        break;
      }
      continue;
    }
    if (rc == Z_STREAM_END) {
      state = 1;
      break;
    }
    if (rc != Z_OK) {
      if (rc == Z_BUF_ERROR) {
        rc = Z_OK;
      }
      break;
    }
    /* A stop after the header or after a block's end. The offset is taken from avail_in,
       because total_in misses the header when inflate has returned Z_NEED_DICT. */
    if ((strm.data_type & 128) && !(strm.data_type & 64) && (strm.data_type & 63) < 8) {
      int at = len - (int)strm.avail_in;
      if (tb_ncuts == 0 || tb_cuts[tb_ncuts - 1].in != at ||
          tb_cuts[tb_ncuts - 1].bits != (strm.data_type & 7)) {
        tb_cut_add(at, strm.data_type & 7, (int)strm.total_out);
      }
    }
    if (strm.avail_in == 0 && before == 0 && strm.total_out == out_before) {
      break;
    }
  }
  *produced = (int)strm.total_out;
  *consumed = (int)(len - strm.avail_in);
  tb_bufs[2].len = strm.total_out;
  inflateEnd(&strm);
  /* Input that ends at a cut ends cleanly, whatever zlib made of the bits left after it, as
     those belong to the next job */
  if (state == 1) {
    return 1;
  }
  if (tb_ncuts != 0 && tb_cuts[tb_ncuts - 1].in == len) {
    return 0;
  }
  if (rc != Z_OK) {
    return rc < -1 ? rc : Z_DATA_ERROR;
  }
  return -1;
}

int tb_dict_cuts(void) { return tb_ncuts; }

int tb_dict_cut_in(int i) { return (i >= 0 && i < tb_ncuts) ? tb_cuts[i].in : -1; }

int tb_dict_cut_bits(int i) { return (i >= 0 && i < tb_ncuts) ? tb_cuts[i].bits : -1; }

int tb_dict_cut_out(int i) { return (i >= 0 && i < tb_ncuts) ? tb_cuts[i].out : -1; }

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
