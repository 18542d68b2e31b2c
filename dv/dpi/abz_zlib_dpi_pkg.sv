// zlib DPI-C imports

package abz_zlib_dpi_pkg;

  // Framing codes
  localparam int ZlibFrameRaw = 0;
  localparam int ZlibFrameZlib = 1;
  localparam int ZlibFrameGzip = 2;

  // zlib return codes
  localparam int ZlibOk = 0;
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

  // This version of the simulator cannot pass a dynamic array or queue to an open array
  // argument. The wrappers below copy through fixed-size staging arrays instead, and class
  // code should call them.
  localparam int StageBytes = 4 * 1024 * 1024;

  byte unsigned stage_src[StageBytes];
  byte unsigned stage_dst[StageBytes];

  // Fill the source stage
  function automatic bit stage_in(input byte unsigned src[]);
    if (src.size() > StageBytes) begin
      $error("abz_zlib_dpi_pkg: %0d bytes exceed the %0d-byte stage", src.size(), StageBytes);
      return 1'b0;
    end
    foreach (src[i]) stage_src[i] = src[i];
    return 1'b1;
  endfunction

  // Compress src; dst gets exactly the output bytes
  function automatic int deflate_bytes(input int framing, input int level,
                                       input byte unsigned src[], output byte unsigned dst[]);
    int produced;
    dst = new[0];
    if (!stage_in(src)) return ZlibStreamError;
    produced = abz_zlib_deflate(framing, level, stage_src, src.size(), stage_dst, StageBytes);
    if (produced < 0) return produced;
    dst = new[produced];
    foreach (dst[i]) dst[i] = stage_dst[i];
    return produced;
  endfunction

  // Inflate src with room for dst_cap bytes; dst gets exactly the output bytes
  function automatic int inflate_bytes(input int framing, input byte unsigned src[],
                                       input int dst_cap, output byte unsigned dst[],
                                       output int consumed);
    int produced;
    dst      = new[0];
    consumed = 0;
    if (!stage_in(src)) return ZlibStreamError;
    if (dst_cap > StageBytes) begin
      $error("abz_zlib_dpi_pkg: capacity %0d exceeds the %0d-byte stage", dst_cap, StageBytes);
      return ZlibStreamError;
    end
    produced = abz_zlib_inflate(framing, stage_src, src.size(), stage_dst, dst_cap, consumed);
    if (produced < 0) return produced;
    dst = new[produced];
    foreach (dst[i]) dst[i] = stage_dst[i];
    return produced;
  endfunction

  function automatic int unsigned crc32_bytes(input byte unsigned src[]);
    if (!stage_in(src)) return 0;
    return int'(abz_zlib_crc32(stage_src, src.size()));
  endfunction

  function automatic int unsigned adler32_bytes(input byte unsigned src[]);
    if (!stage_in(src)) return 0;
    return int'(abz_zlib_adler32(stage_src, src.size()));
  endfunction

endpackage
