/* zlib bridge for the testbench */

#include <limits.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include <zlib.h>

#include "svdpi.h"

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Map a framing code to zlib windowBits */
static int abz_window_bits(int framing) {
  switch (framing) {
    case 0:
      return -15;
    case 1:
      return 15;
    case 2:
      return 31;
    default:
      return 0;
  }
}

/* Copy an open array into a plain buffer */
static int abz_gather(const svOpenArrayHandle handle, int len, unsigned char *buf) {
  int low;
  int size;
  int i;

  size = svSize(handle, 1);
  if (len < 0 || len > size) {
    return -1;
  }
  if (svGetArrayPtr(handle) != NULL) {
    memcpy(buf, svGetArrayPtr(handle), (size_t)len);
    return 0;
  }
  low = svLow(handle, 1);
  for (i = 0; i < len; i++) {
    const unsigned char *elem = (const unsigned char *)svGetArrElemPtr1(handle, low + i);
    if (elem == NULL) {
      return -1;
    }
    buf[i] = *elem;
  }
  return 0;
}

/* Copy a plain buffer into an open array */
static int abz_scatter(const svOpenArrayHandle handle, int len, const unsigned char *buf) {
  int low;
  int size;
  int i;

  size = svSize(handle, 1);
  if (len < 0 || len > size) {
    return -1;
  }
  if (svGetArrayPtr(handle) != NULL) {
    memcpy(svGetArrayPtr(handle), buf, (size_t)len);
    return 0;
  }
  low = svLow(handle, 1);
  for (i = 0; i < len; i++) {
    unsigned char *elem = (unsigned char *)svGetArrElemPtr1(handle, low + i);
    if (elem == NULL) {
      return -1;
    }
    *elem = buf[i];
  }
  return 0;
}

int abz_zlib_deflate(int framing, int level, const svOpenArrayHandle src, int src_len,
                     const svOpenArrayHandle dst, int dst_cap) {
  z_stream strm;
  unsigned char *in_buf;
  unsigned char *out_buf;
  uLong bound;
  int bits;
  int rc;
  int produced;

  bits = abz_window_bits(framing);
  if (bits == 0 || src_len < 0 || dst_cap < 0 || dst_cap > svSize(dst, 1)) {
    return Z_STREAM_ERROR;
  }

  /* Stage the input */
  in_buf = (unsigned char *)malloc((size_t)src_len + 1);
  if (in_buf == NULL) {
    return Z_MEM_ERROR;
  }
  if (abz_gather(src, src_len, in_buf) != 0) {
    free(in_buf);
    return Z_STREAM_ERROR;
  }

  memset(&strm, 0, sizeof(strm));
  rc = deflateInit2(&strm, level, Z_DEFLATED, bits, 8, Z_DEFAULT_STRATEGY);
  if (rc != Z_OK) {
    free(in_buf);
    return rc;
  }

  /* Compress into a buffer that always fits, then check the caller's capacity */
  bound = deflateBound(&strm, (uLong)src_len) + 64;
  out_buf = (unsigned char *)malloc(bound);
  if (out_buf == NULL) {
    deflateEnd(&strm);
    free(in_buf);
    return Z_MEM_ERROR;
  }
  strm.next_in = in_buf;
  strm.avail_in = (uInt)src_len;
  strm.next_out = out_buf;
  strm.avail_out = (uInt)bound;
  rc = deflate(&strm, Z_FINISH);
  produced = (int)strm.total_out;
  deflateEnd(&strm);
  free(in_buf);
  if (rc != Z_STREAM_END) {
    free(out_buf);
    return rc < 0 ? rc : Z_BUF_ERROR;
  }
  if (produced > dst_cap) {
    free(out_buf);
    return Z_BUF_ERROR;
  }

  rc = abz_scatter(dst, produced, out_buf);
  free(out_buf);
  return rc == 0 ? produced : Z_STREAM_ERROR;
}

int abz_zlib_inflate(int framing, const svOpenArrayHandle src, int src_len,
                     const svOpenArrayHandle dst, int dst_cap, int *consumed) {
  z_stream strm;
  unsigned char *in_buf;
  unsigned char *out_buf;
  int bits;
  int rc;
  int produced;

  *consumed = 0;
  bits = abz_window_bits(framing);
  if (bits == 0 || src_len < 0 || dst_cap < 0 || dst_cap > svSize(dst, 1)) {
    return Z_STREAM_ERROR;
  }

  /* Stage the input */
  in_buf = (unsigned char *)malloc((size_t)src_len + 1);
  out_buf = (unsigned char *)malloc((size_t)dst_cap + 1);
  if (in_buf == NULL || out_buf == NULL) {
    free(in_buf);
    free(out_buf);
    return Z_MEM_ERROR;
  }
  if (abz_gather(src, src_len, in_buf) != 0) {
    free(in_buf);
    free(out_buf);
    return Z_STREAM_ERROR;
  }

  memset(&strm, 0, sizeof(strm));
  rc = inflateInit2(&strm, bits);
  if (rc != Z_OK) {
    free(in_buf);
    free(out_buf);
    return rc;
  }

  /* Inflate in one call, all input and all room given */
  strm.next_in = in_buf;
  strm.avail_in = (uInt)src_len;
  strm.next_out = out_buf;
  strm.avail_out = (uInt)dst_cap;
  rc = inflate(&strm, Z_FINISH);
  produced = (int)strm.total_out;
  *consumed = (int)strm.total_in;
  inflateEnd(&strm);
  free(in_buf);

  /* Anything short of the stream end is an error. Z_BUF_ERROR covers both truncated
     input (all input consumed) and a full destination; Z_NEED_DICT is positive in
     zlib, so it is reported as a data error. */
  if (rc != Z_STREAM_END) {
    free(out_buf);
    if (rc == Z_NEED_DICT || rc >= 0) {
      return rc == Z_NEED_DICT ? Z_DATA_ERROR : Z_BUF_ERROR;
    }
    return rc;
  }

  rc = abz_scatter(dst, produced, out_buf);
  free(out_buf);
  return rc == 0 ? produced : Z_STREAM_ERROR;
}

int abz_zlib_crc32(const svOpenArrayHandle src, int src_len) {
  unsigned char *buf;
  uLong crc;

  if (src_len < 0) {
    return 0;
  }
  buf = (unsigned char *)malloc((size_t)src_len + 1);
  if (buf == NULL || abz_gather(src, src_len, buf) != 0) {
    free(buf);
    return 0;
  }
  crc = crc32(0L, Z_NULL, 0);
  crc = crc32(crc, buf, (uInt)src_len);
  free(buf);
  return (int)(uint32_t)crc;
}

int abz_zlib_adler32(const svOpenArrayHandle src, int src_len) {
  unsigned char *buf;
  uLong adler;

  if (src_len < 0) {
    return 1;
  }
  buf = (unsigned char *)malloc((size_t)src_len + 1);
  if (buf == NULL || abz_gather(src, src_len, buf) != 0) {
    free(buf);
    return 1;
  }
  adler = adler32(0L, Z_NULL, 0);
  adler = adler32(adler, buf, (uInt)src_len);
  free(buf);
  return (int)(uint32_t)adler;
}

/* Staging buffers for callers that cannot pass open arrays: the input is pushed 8 bytes per
   call, one operation runs on it, and the result is read back 8 bytes per call. */
static unsigned char *stage_in;
static size_t stage_in_len;
static size_t stage_in_cap;
static unsigned char *stage_out;
static size_t stage_out_len;

static int abz_stage_reserve(size_t need) {
  unsigned char *grown;
  size_t cap;

  if (need <= stage_in_cap) {
    return 0;
  }
  cap = stage_in_cap ? stage_in_cap : 65536;
  while (cap < need) {
    cap *= 2;
  }
  grown = (unsigned char *)realloc(stage_in, cap);
  if (grown == NULL) {
    return -1;
  }
  stage_in = grown;
  stage_in_cap = cap;
  return 0;
}

void abz_zlib_stage_clear(void) {
  stage_in_len = 0;
}

/* Append the low count bytes of word, least significant byte first */
int abz_zlib_stage_put8(long long word, int count) {
  int k;

  if (count < 0 || count > 8 || abz_stage_reserve(stage_in_len + (size_t)count) != 0) {
    return Z_MEM_ERROR;
  }
  for (k = 0; k < count; k++) {
    stage_in[stage_in_len++] = (unsigned char)((unsigned long long)word >> (8 * k));
  }
  return Z_OK;
}

/* Read 8 result bytes from index, least significant byte first, zero past the end */
long long abz_zlib_stage_get8(int index) {
  unsigned long long word = 0;
  int k;

  for (k = 7; k >= 0; k--) {
    size_t at = (size_t)index + (size_t)k;
    word <<= 8;
    if (index >= 0 && at < stage_out_len) {
      word |= stage_out[at];
    }
  }
  return (long long)word;
}

int abz_zlib_stage_inflate(int framing, int dst_cap, int *consumed) {
  z_stream strm;
  int bits;
  int rc;

  *consumed = 0;
  bits = abz_window_bits(framing);
  free(stage_out);
  stage_out = NULL;
  stage_out_len = 0;
  if (bits == 0 || dst_cap < 0) {
    return Z_STREAM_ERROR;
  }
  stage_out = (unsigned char *)malloc((size_t)dst_cap + 1);
  if (stage_out == NULL) {
    return Z_MEM_ERROR;
  }
  memset(&strm, 0, sizeof(strm));
  rc = inflateInit2(&strm, bits);
  if (rc != Z_OK) {
    return rc;
  }
  strm.next_in = stage_in;
  strm.avail_in = (uInt)stage_in_len;
  strm.next_out = stage_out;
  strm.avail_out = (uInt)dst_cap;
  rc = inflate(&strm, Z_FINISH);
  *consumed = (int)strm.total_in;
  stage_out_len = strm.total_out;
  inflateEnd(&strm);
  if (rc != Z_STREAM_END) {
    stage_out_len = 0;
    if (rc == Z_NEED_DICT || rc >= 0) {
      return rc == Z_NEED_DICT ? Z_DATA_ERROR : Z_BUF_ERROR;
    }
    return rc;
  }
  return (int)stage_out_len;
}

/* Preset dictionary staged beside the input */
static unsigned char *stage_dict;
static size_t stage_dict_len;
static size_t stage_dict_cap;

void abz_zlib_dict_clear(void) {
  stage_dict_len = 0;
}

/* Append the low count bytes of word to the dictionary, least significant byte first */
int abz_zlib_dict_put8(long long word, int count) {
  int k;

  if (count < 0 || count > 8) {
    return Z_MEM_ERROR;
  }
  if (stage_dict_len + (size_t)count > stage_dict_cap) {
    size_t cap = stage_dict_cap ? stage_dict_cap : 65536;
    unsigned char *grown;
    while (cap < stage_dict_len + (size_t)count) {
      cap *= 2;
    }
    grown = (unsigned char *)realloc(stage_dict, cap);
    if (grown == NULL) {
      return Z_MEM_ERROR;
    }
    stage_dict = grown;
    stage_dict_cap = cap;
  }
  for (k = 0; k < count; k++) {
    stage_dict[stage_dict_len++] = (unsigned char)((unsigned long long)word >> (8 * k));
  }
  return Z_OK;
}

/* Deflate the staged input, behind a preset dictionary when dict_len is not 0 */
static int abz_stage_deflate(int framing, int level, const unsigned char *dict, size_t dict_len) {
  z_stream strm;
  uLong bound;
  int bits;
  int rc;

  bits = abz_window_bits(framing);
  free(stage_out);
  stage_out = NULL;
  stage_out_len = 0;
  if (bits == 0) {
    return Z_STREAM_ERROR;
  }
  memset(&strm, 0, sizeof(strm));
  rc = deflateInit2(&strm, level, Z_DEFLATED, bits, 8, Z_DEFAULT_STRATEGY);
  if (rc != Z_OK) {
    return rc;
  }

  /* Set the dictionary before the first call; gzip refuses one with Z_STREAM_ERROR */
  if (dict_len != 0) {
    rc = deflateSetDictionary(&strm, dict, (uInt)dict_len);
    if (rc != Z_OK) {
      deflateEnd(&strm);
      return rc;
    }
  }

  bound = deflateBound(&strm, (uLong)stage_in_len) + 64;
  stage_out = (unsigned char *)malloc(bound);
  if (stage_out == NULL) {
    deflateEnd(&strm);
    return Z_MEM_ERROR;
  }
  strm.next_in = stage_in;
  strm.avail_in = (uInt)stage_in_len;
  strm.next_out = stage_out;
  strm.avail_out = (uInt)bound;
  rc = deflate(&strm, Z_FINISH);
  stage_out_len = strm.total_out;
  deflateEnd(&strm);
  if (rc != Z_STREAM_END) {
    stage_out_len = 0;
    return rc < 0 ? rc : Z_BUF_ERROR;
  }
  return (int)stage_out_len;
}

int abz_zlib_stage_deflate(int framing, int level) {
  return abz_stage_deflate(framing, level, NULL, 0);
}

int abz_zlib_stage_deflate_dict(int framing, int level) {
  return abz_stage_deflate(framing, level, stage_dict, stage_dict_len);
}

/* Returns 2 (Z_NEED_DICT) when a zlib stream asks for a dictionary and none is staged, and
   Z_DATA_ERROR when the staged one does not match its DICTID. A staged dictionary that a zlib
   stream does not ask for is unused, as in zlib. */
int abz_zlib_stage_inflate_dict(int framing, int dst_cap, int *consumed) {
  z_stream strm;
  int bits;
  int rc;

  *consumed = 0;
  bits = abz_window_bits(framing);
  free(stage_out);
  stage_out = NULL;
  stage_out_len = 0;
  if (bits == 0 || dst_cap < 0) {
    return Z_STREAM_ERROR;
  }
  stage_out = (unsigned char *)malloc((size_t)dst_cap + 1);
  if (stage_out == NULL) {
    return Z_MEM_ERROR;
  }
  memset(&strm, 0, sizeof(strm));
  rc = inflateInit2(&strm, bits);
  if (rc != Z_OK) {
    return rc;
  }

  /* A raw stream takes the dictionary before the first call */
  if (bits < 0 && stage_dict_len != 0) {
    rc = inflateSetDictionary(&strm, stage_dict, (uInt)stage_dict_len);
    if (rc != Z_OK) {
      inflateEnd(&strm);
      return rc;
    }
  }

  strm.next_in = stage_in;
  strm.avail_in = (uInt)stage_in_len;
  strm.next_out = stage_out;
  strm.avail_out = (uInt)dst_cap;
  rc = inflate(&strm, Z_FINISH);

  /* A zlib stream with FDICT stops after DICTID and takes the dictionary then. zlib leaves
     total_in short of the header on that return, so the input pointer gives the count. */
  if (rc == Z_NEED_DICT) {
    if (stage_dict_len == 0) {
      *consumed = (int)(strm.next_in - stage_in);
      inflateEnd(&strm);
      return Z_NEED_DICT;
    }
    rc = inflateSetDictionary(&strm, stage_dict, (uInt)stage_dict_len);
    if (rc == Z_OK) {
      rc = inflate(&strm, Z_FINISH);
    }
  }
  *consumed = (int)(strm.next_in - stage_in);
  stage_out_len = strm.total_out;
  inflateEnd(&strm);
  if (rc != Z_STREAM_END) {
    stage_out_len = 0;
    if (rc == Z_NEED_DICT || rc >= 0) {
      return rc == Z_NEED_DICT ? Z_DATA_ERROR : Z_BUF_ERROR;
    }
    return rc;
  }
  return (int)stage_out_len;
}

int abz_zlib_stage_crc32(void) {
  return (int)(uint32_t)crc32(crc32(0L, Z_NULL, 0), stage_in, (uInt)stage_in_len);
}

int abz_zlib_stage_adler32(void) {
  return (int)(uint32_t)adler32(adler32(0L, Z_NULL, 0), stage_in, (uInt)stage_in_len);
}

/* Input offsets of the sync flushes, replaced by the output offsets after each flush */
static int *stage_points;
static size_t stage_points_len;
static size_t stage_points_cap;

void abz_zlib_points_clear(void) {
  stage_points_len = 0;
}

int abz_zlib_points_put(int point) {
  if (point < 0) {
    return Z_STREAM_ERROR;
  }
  if (stage_points_len == stage_points_cap) {
    size_t cap = stage_points_cap ? 2 * stage_points_cap : 256;
    int *grown = (int *)realloc(stage_points, cap * sizeof(int));
    if (grown == NULL) {
      return Z_MEM_ERROR;
    }
    stage_points = grown;
    stage_points_cap = cap;
  }
  stage_points[stage_points_len++] = point;
  return Z_OK;
}

int abz_zlib_points_get(int index) {
  if (index < 0 || (size_t)index >= stage_points_len) {
    return -1;
  }
  return stage_points[index];
}

/* Deflate the staged input behind the staged dictionary, with Z_SYNC_FLUSH at every staged
   point and Z_FINISH at the end */
int abz_zlib_stage_deflate_sync(int framing, int level) {
  z_stream strm;
  uLong bound;
  size_t fed = 0;
  size_t k;
  int bits;
  int rc;

  bits = abz_window_bits(framing);
  free(stage_out);
  stage_out = NULL;
  stage_out_len = 0;
  if (bits == 0) {
    return Z_STREAM_ERROR;
  }
  for (k = 0; k < stage_points_len; k++) {
    if ((size_t)stage_points[k] > stage_in_len || (k > 0 && stage_points[k] < stage_points[k - 1])) {
      return Z_STREAM_ERROR;
    }
  }
  memset(&strm, 0, sizeof(strm));
  rc = deflateInit2(&strm, level, Z_DEFLATED, bits, 8, Z_DEFAULT_STRATEGY);
  if (rc != Z_OK) {
    return rc;
  }
  if (stage_dict_len != 0) {
    rc = deflateSetDictionary(&strm, stage_dict, (uInt)stage_dict_len);
    if (rc != Z_OK) {
      deflateEnd(&strm);
      return rc;
    }
  }

  /* Every flush adds at most an empty stored block and a few bits */
  bound = deflateBound(&strm, (uLong)stage_in_len) + 64 + 16 * (uLong)stage_points_len;
  stage_out = (unsigned char *)malloc(bound);
  if (stage_out == NULL) {
    deflateEnd(&strm);
    return Z_MEM_ERROR;
  }
  strm.next_out = stage_out;
  strm.avail_out = (uInt)bound;

  /* Feed each piece and flush after it */
  for (k = 0; k <= stage_points_len; k++) {
    size_t until = k < stage_points_len ? (size_t)stage_points[k] : stage_in_len;
    int flush = k < stage_points_len ? Z_SYNC_FLUSH : Z_FINISH;
    strm.next_in = stage_in + fed;
    strm.avail_in = (uInt)(until - fed);
    rc = deflate(&strm, flush);

    /* A flush at the point of the one before has nothing to do, and deflate says so with
       Z_BUF_ERROR, so the piece between the two is empty */
    if (flush == Z_SYNC_FLUSH && rc == Z_BUF_ERROR && until == fed && strm.avail_out != 0) {
      rc = Z_OK;
    }
    if (strm.avail_in != 0 || (flush == Z_FINISH ? rc != Z_STREAM_END : rc != Z_OK)) {
      deflateEnd(&strm);
      return rc < 0 ? rc : Z_BUF_ERROR;
    }
    fed = until;
    if (k < stage_points_len) {
      stage_points[k] = (int)strm.total_out;
    }
  }
  stage_out_len = strm.total_out;
  deflateEnd(&strm);
  return (int)stage_out_len;
}

/* Status word of a piece: where the input ended and the bits left over there */
#define ABZ_PIECE_ENDED 0x1
#define ABZ_PIECE_BOUNDARY 0x2
#define ABZ_PIECE_OVERFLOW 0x4
#define ABZ_PIECE_NEED_DICT 0x8
#define ABZ_PIECE_COUNT_SHIFT 4
#define ABZ_PIECE_BITS_SHIFT 8

typedef struct {
  z_stream strm;
  int open;
  int ended;
  int boundary;
  int bit_count;
  int bits;
} abz_piece_stream_t;

#define ABZ_PIECE_STREAMS 16
static abz_piece_stream_t piece_streams[ABZ_PIECE_STREAMS];

static int abz_piece_status(const abz_piece_stream_t *ps) {
  return (ps->ended ? ABZ_PIECE_ENDED : 0) | (ps->boundary ? ABZ_PIECE_BOUNDARY : 0) |
         (ps->bit_count << ABZ_PIECE_COUNT_SHIFT) | (ps->bits << ABZ_PIECE_BITS_SHIFT);
}

/* Inflate the staged input as the next piece of an open stream. Z_BLOCK stops inflate after
   every block and after the framing header, and data_type then gives the bits of the last byte
   that follow the stop, so each stop is a block end at a known bit. The piece ends at a block
   boundary when its input ends at most 7 bits after the last such end, even if inflate has
   already taken the header of the next block from those bits. */
static int abz_piece_feed(abz_piece_stream_t *ps, int dst_cap, int *consumed, int *status) {
  z_stream *strm = &ps->strm;
  long long last_end;
  long long total_bits;
  int rc = Z_OK;
  int idle = 0;

  *consumed = 0;
  *status = 0;
  free(stage_out);
  stage_out = NULL;
  stage_out_len = 0;
  if (dst_cap < 0) {
    return Z_STREAM_ERROR;
  }

  /* Allow one byte more than the caller's room to tell a full destination from an overflow */
  stage_out = (unsigned char *)malloc((size_t)dst_cap + 1);
  if (stage_out == NULL) {
    return Z_MEM_ERROR;
  }
  if (ps->ended || stage_in_len == 0) {
    *status = abz_piece_status(ps);
    return 0;
  }

  /* Bit position of the last block end, counted from the start of this piece */
  last_end = ps->boundary ? -(long long)ps->bit_count : LLONG_MIN / 2;
  strm->next_in = stage_in;
  strm->avail_in = (uInt)stage_in_len;
  strm->next_out = stage_out;
  strm->avail_out = (uInt)dst_cap + 1;

  /* Run block by block until the input is used up, the stream ends or it fails */
  for (;;) {
    uInt avail_in = strm->avail_in;
    uInt avail_out = strm->avail_out;
    int moved;
    rc = inflate(strm, Z_BLOCK);
    if (rc == Z_NEED_DICT) {
      if (stage_dict_len == 0) {
        *status = ABZ_PIECE_NEED_DICT;
        break;
      }
      rc = inflateSetDictionary(strm, stage_dict, (uInt)stage_dict_len);
      if (rc != Z_OK) {
        break;
      }
      continue;
    }
    if (rc == Z_STREAM_END) {
      ps->ended = 1;
      break;
    }
    if (rc != Z_OK && rc != Z_BUF_ERROR) {
      break;
    }
    if (strm->data_type & 128) {
      last_end = 8 * (long long)(strm->next_in - stage_in) - (strm->data_type & 7);
    }
    if (strm->avail_out == 0) {
      break;
    }

    /* A stop after the dictionary moves nothing and the next call goes on from there, so only
       two calls in a row without movement end the piece */
    moved = strm->avail_in != avail_in || strm->avail_out != avail_out;
    if (!moved && (idle || (strm->data_type & 128) == 0)) {
      rc = Z_OK;
      break;
    }
    idle = !moved;
  }

  /* zlib leaves total_in behind on a Z_NEED_DICT return, so the input pointer gives the count */
  *consumed = (int)(strm->next_in - stage_in);
  stage_out_len = (size_t)(strm->next_out - stage_out);
  if (rc == Z_NEED_DICT || (rc != Z_OK && rc != Z_STREAM_END)) {
    stage_out_len = 0;
    ps->ended = 1;
    return rc == Z_NEED_DICT ? Z_DATA_ERROR : rc;
  }

  /* Leftover bits: the top bits of the last byte, or the bits carried in when no byte was used */
  total_bits = 8 * (long long)*consumed;
  if (ps->ended) {
    ps->boundary = 0;
    ps->bit_count = 0;
    ps->bits = 0;
  } else if (total_bits - last_end >= 0 && total_bits - last_end <= 7) {
    int count = (int)(total_bits - last_end);
    if (*consumed != 0) {
      ps->bits = count == 0 ? 0 : stage_in[*consumed - 1] >> (8 - count);
    }
    ps->boundary = 1;
    ps->bit_count = count;
  } else {
    ps->boundary = 0;
    ps->bit_count = 0;
    ps->bits = 0;
  }
  *status |= abz_piece_status(ps);
  if (stage_out_len > (size_t)dst_cap) {
    stage_out_len = (size_t)dst_cap;
    *status |= ABZ_PIECE_OVERFLOW;
  }
  return (int)stage_out_len;
}

/* Open a stream for piece by piece inflation, with the staged dictionary as its preset
   dictionary. A raw stream takes it at once and a zlib stream when it sets FDICT. */
int abz_zlib_pieces_open(int framing) {
  abz_piece_stream_t *ps = NULL;
  int handle;
  int bits;
  int rc;

  bits = abz_window_bits(framing);
  if (bits == 0) {
    return Z_STREAM_ERROR;
  }
  for (handle = 0; handle < ABZ_PIECE_STREAMS; handle++) {
    if (!piece_streams[handle].open) {
      ps = &piece_streams[handle];
      break;
    }
  }
  if (ps == NULL) {
    return Z_MEM_ERROR;
  }
  memset(ps, 0, sizeof(*ps));
  rc = inflateInit2(&ps->strm, bits);
  if (rc != Z_OK) {
    return rc;
  }
  if (bits < 0 && stage_dict_len != 0) {
    rc = inflateSetDictionary(&ps->strm, stage_dict, (uInt)stage_dict_len);
    if (rc != Z_OK) {
      inflateEnd(&ps->strm);
      return rc;
    }
  }

  /* A raw stream has no header, so its start counts as the end of one */
  ps->boundary = bits < 0;
  ps->open = 1;
  return handle;
}

int abz_zlib_pieces_feed(int handle, int dst_cap, int *consumed, int *status) {
  *consumed = 0;
  *status = 0;
  if (handle < 0 || handle >= ABZ_PIECE_STREAMS || !piece_streams[handle].open) {
    return Z_STREAM_ERROR;
  }
  return abz_piece_feed(&piece_streams[handle], dst_cap, consumed, status);
}

void abz_zlib_pieces_close(int handle) {
  if (handle < 0 || handle >= ABZ_PIECE_STREAMS || !piece_streams[handle].open) {
    return;
  }
  inflateEnd(&piece_streams[handle].strm);
  piece_streams[handle].open = 0;
}

/* Inflate the staged input as raw deflate data that continues after a block end, with the
   staged dictionary as the history and bit_count leftover bits ahead of the first byte. The
   stream end is the end of the final block; a trailer after it is left to the caller. */
int abz_zlib_context_inflate(int bit_count, int bits, int dst_cap, int *consumed, int *status) {
  abz_piece_stream_t ps;
  int rc;

  *consumed = 0;
  *status = 0;
  if (bit_count < 0 || bit_count > 7 || bits < 0 || bits >= (1 << bit_count)) {
    return Z_STREAM_ERROR;
  }
  memset(&ps, 0, sizeof(ps));
  rc = inflateInit2(&ps.strm, -15);
  if (rc != Z_OK) {
    return rc;
  }
  if (stage_dict_len != 0) {
    rc = inflateSetDictionary(&ps.strm, stage_dict, (uInt)stage_dict_len);
    if (rc != Z_OK) {
      inflateEnd(&ps.strm);
      return rc;
    }
  }
  if (bit_count != 0) {
    rc = inflatePrime(&ps.strm, bit_count, bits);
    if (rc != Z_OK) {
      inflateEnd(&ps.strm);
      return rc;
    }
  }
  ps.boundary = 1;
  ps.bit_count = bit_count;
  ps.bits = bits;
  rc = abz_piece_feed(&ps, dst_cap, consumed, status);
  inflateEnd(&ps.strm);
  return rc;
}

#ifdef __cplusplus
}
#endif
