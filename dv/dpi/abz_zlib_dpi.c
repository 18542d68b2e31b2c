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

#ifdef __cplusplus
}
#endif
