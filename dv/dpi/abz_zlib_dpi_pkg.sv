// zlib DPI-C imports

package abz_zlib_dpi_pkg;

  // Framing codes
  localparam int ZlibFrameRaw = 0;
  localparam int ZlibFrameZlib = 1;
  localparam int ZlibFrameGzip = 2;

  // zlib return codes
  localparam int ZlibOk = 0;
  localparam int ZlibNeedDict = 2;
  localparam int ZlibStreamError = -2;
  localparam int ZlibDataError = -3;
  localparam int ZlibMemError = -4;
  localparam int ZlibBufError = -5;

  // Returns the output length, or a negative zlib error code
  import "DPI-C" function int abz_zlib_deflate(
    input  int           framing,
    input  int           level,
    input  byte unsigned src    [],
    input  int           src_len,
    output byte unsigned dst    [],
    input  int           dst_cap
  );

  // Returns the output length, or a negative zlib error code. Truncated input and a
  // full destination both return ZlibBufError, and a preset dictionary ZlibDataError.
  import "DPI-C" function int abz_zlib_inflate(
    input  int           framing,
    input  byte unsigned src     [],
    input  int           src_len,
    output byte unsigned dst     [],
    input  int           dst_cap,
    output int           consumed
  );

  // Checksums of the first src_len bytes
  import "DPI-C" function int abz_zlib_crc32(
    input byte unsigned src    [],
    input int           src_len
  );

  import "DPI-C" function int abz_zlib_adler32(
    input byte unsigned src    [],
    input int           src_len
  );

  // Staged operations for data that is not in a fixed-size array
  import "DPI-C" function void abz_zlib_stage_clear();
  import "DPI-C" function int abz_zlib_stage_put8(
    input longint word,
    input int     count
  );
  import "DPI-C" function longint abz_zlib_stage_get8(input int index);
  import "DPI-C" function int abz_zlib_stage_deflate(
    input int framing,
    input int level
  );
  import "DPI-C" function int abz_zlib_stage_inflate(
    input  int framing,
    input  int dst_cap,
    output int consumed
  );
  // Preset dictionary staged beside the input. The dictionary operations return
  // ZlibNeedDict when a zlib stream sets FDICT and no dictionary is staged, and ZlibDataError
  // when the staged dictionary's Adler-32 differs from DICTID.
  import "DPI-C" function void abz_zlib_dict_clear();
  import "DPI-C" function int abz_zlib_dict_put8(
    input longint word,
    input int     count
  );
  import "DPI-C" function int abz_zlib_stage_deflate_dict(
    input int framing,
    input int level
  );
  import "DPI-C" function int abz_zlib_stage_inflate_dict(
    input  int framing,
    input  int dst_cap,
    output int consumed
  );
  import "DPI-C" function int abz_zlib_stage_crc32();
  import "DPI-C" function int abz_zlib_stage_adler32();

  // This version of the simulator cannot pass a dynamic array or queue to an open array
  // argument. The wrappers below move the bytes through the C side 8 at a time instead, with
  // no size limit, and class code should call them.
  function automatic void zlib_stage_in(input byte unsigned src[]);
    abz_zlib_stage_clear();
    for (int base = 0; base < src.size(); base += 8) begin
      longint word = 0;
      int     count = (src.size() - base < 8) ? src.size() - base : 8;
      for (int k = count - 1; k >= 0; k--) word = (word << 8) | longint'(src[base+k]);
      void'(abz_zlib_stage_put8(word, count));
    end
  endfunction

  function automatic void zlib_stage_dict(input byte unsigned dict[]);
    abz_zlib_dict_clear();
    for (int base = 0; base < dict.size(); base += 8) begin
      longint word = 0;
      int     count = (dict.size() - base < 8) ? dict.size() - base : 8;
      for (int k = count - 1; k >= 0; k--) word = (word << 8) | longint'(dict[base+k]);
      void'(abz_zlib_dict_put8(word, count));
    end
  endfunction

  function automatic void zlib_stage_out(input int len, output byte unsigned dst[]);
    dst = new[len];
    for (int base = 0; base < len; base += 8) begin
      longint word = abz_zlib_stage_get8(base);
      for (int k = 0; k < 8 && base + k < len; k++) dst[base+k] = 8'(word >> (8 * k));
    end
  endfunction

  // Compress src; dst gets exactly the output bytes
  function automatic int deflate_bytes(input int framing, input int level,
                                       input byte unsigned src[], output byte unsigned dst[]);
    int produced;
    zlib_stage_in(src);
    produced = abz_zlib_stage_deflate(framing, level);
    zlib_stage_out((produced > 0) ? produced : 0, dst);
    return produced;
  endfunction

  // Inflate src with room for dst_cap bytes; dst gets exactly the output bytes
  function automatic int inflate_bytes(input int framing, input byte unsigned src[],
                                       input int dst_cap, output byte unsigned dst[],
                                       output int consumed);
    int produced;
    zlib_stage_in(src);
    produced = abz_zlib_stage_inflate(framing, dst_cap, consumed);
    zlib_stage_out((produced > 0) ? produced : 0, dst);
    return produced;
  endfunction

  // Compress src after the preset dictionary dict; an empty dict is deflate_bytes
  function automatic int deflate_bytes_dict(input int framing, input int level,
                                            input byte unsigned dict[], input byte unsigned src[],
                                            output byte unsigned dst[]);
    int produced;
    if (dict.size() == 0) return deflate_bytes(framing, level, src, dst);
    zlib_stage_in(src);
    zlib_stage_dict(dict);
    produced = abz_zlib_stage_deflate_dict(framing, level);
    abz_zlib_dict_clear();
    zlib_stage_out((produced > 0) ? produced : 0, dst);
    return produced;
  endfunction

  // Inflate src with the preset dictionary dict. An empty dict is inflate_bytes, so a stream
  // with FDICT gives ZlibDataError there as it does today.
  function automatic int inflate_bytes_dict(input int framing, input byte unsigned dict[],
                                            input byte unsigned src[], input int dst_cap,
                                            output byte unsigned dst[], output int consumed);
    int produced;
    if (dict.size() == 0) return inflate_bytes(framing, src, dst_cap, dst, consumed);
    zlib_stage_in(src);
    zlib_stage_dict(dict);
    produced = abz_zlib_stage_inflate_dict(framing, dst_cap, consumed);
    abz_zlib_dict_clear();
    zlib_stage_out((produced > 0) ? produced : 0, dst);
    return produced;
  endfunction

  function automatic int unsigned crc32_bytes(input byte unsigned src[]);
    zlib_stage_in(src);
    return int'(abz_zlib_stage_crc32());
  endfunction

  function automatic int unsigned adler32_bytes(input byte unsigned src[]);
    zlib_stage_in(src);
    return int'(abz_zlib_stage_adler32());
  endfunction

endpackage
