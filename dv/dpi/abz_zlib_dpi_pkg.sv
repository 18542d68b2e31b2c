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

  // Sync flushes at staged input offsets; after the deflate each point reads back as the output
  // offset just after its flush
  import "DPI-C" function void abz_zlib_points_clear();
  import "DPI-C" function int abz_zlib_points_put(input int point);
  import "DPI-C" function int abz_zlib_points_get(input int index);
  import "DPI-C" function int abz_zlib_stage_deflate_sync(
    input int framing,
    input int level
  );

  // Piece by piece inflation. The feeds return the bytes produced or a negative zlib code, and
  // a status word laid out as ZlibPiece* below.
  import "DPI-C" function int abz_zlib_pieces_open(input int framing);
  import "DPI-C" function int abz_zlib_pieces_feed(
    input  int handle,
    input  int dst_cap,
    output int consumed,
    output int status
  );
  import "DPI-C" function void abz_zlib_pieces_close(input int handle);
  import "DPI-C" function int abz_zlib_context_inflate(
    input  int bit_count,
    input  int bits,
    input  int dst_cap,
    output int consumed,
    output int status
  );

  localparam int ZlibPieceEnded = 32'h1;
  localparam int ZlibPieceBoundary = 32'h2;
  localparam int ZlibPieceOverflow = 32'h4;
  localparam int ZlibPieceNeedDict = 32'h8;
  localparam int ZlibPieceCountShift = 4;
  localparam int ZlibPieceBitsShift = 8;

  // Outcome of one piece
  typedef struct {
    int rc;
    int produced;
    int consumed;
    bit ended;
    bit boundary;
    bit overflow;
    bit need_dict;
    int bit_count;
    int bits;
  } zlib_piece_t;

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

  // Compress src behind dict with a sync flush after each input offset in points; ends gets the
  // output offset just after each flush
  function automatic int deflate_sync(input int framing, input int level, input byte unsigned src[],
                                      input int unsigned points[], output byte unsigned dst[],
                                      output int unsigned ends[], input byte unsigned dict[] = {});
    int produced;
    zlib_stage_in(src);
    zlib_stage_dict(dict);
    abz_zlib_points_clear();
    foreach (points[i]) void'(abz_zlib_points_put(int'(points[i])));
    produced = abz_zlib_stage_deflate_sync(framing, level);
    abz_zlib_dict_clear();
    zlib_stage_out((produced > 0) ? produced : 0, dst);
    ends = new[points.size()];
    foreach (ends[i]) ends[i] = abz_zlib_points_get(i);
    return produced;
  endfunction

  // Unpack the status word of a piece
  function automatic zlib_piece_t piece_result(int rc, int consumed, int status);
    zlib_piece_t result;
    result.rc        = rc;
    result.produced  = (rc > 0) ? rc : 0;
    result.consumed  = consumed;
    result.ended     = (status & ZlibPieceEnded) != 0;
    result.boundary  = (status & ZlibPieceBoundary) != 0;
    result.overflow  = (status & ZlibPieceOverflow) != 0;
    result.need_dict = (status & ZlibPieceNeedDict) != 0;
    result.bit_count = (status >> ZlibPieceCountShift) & 7;
    result.bits      = (status >> ZlibPieceBitsShift) & 32'h7f;
    return result;
  endfunction

  // Inflate src as raw data that follows a block end, with history as the window and bit_count
  // leftover bits ahead of it; the result ends at the end of the final block
  function automatic zlib_piece_t inflate_from_context(input byte unsigned history[],
                                                       input int bit_count, input int bits,
                                                       input byte unsigned src[], input int dst_cap,
                                                       output byte unsigned dst[]);
    int rc;
    int consumed;
    int status;
    zlib_stage_in(src);
    zlib_stage_dict(history);
    rc = abz_zlib_context_inflate(bit_count, bits, dst_cap, consumed, status);
    abz_zlib_dict_clear();
    zlib_stage_out((rc > 0) ? rc : 0, dst);
    return piece_result(rc, consumed, status);
  endfunction

  // One zlib stream inflated piece by piece
  class abz_zlib_pieces;
    int handle;
    int framing;
    byte unsigned dict[];

    function new(input int framing, input byte unsigned dict[]);
      this.framing = framing;
      this.dict    = dict;
      zlib_stage_dict(dict);
      handle = abz_zlib_pieces_open(framing);
      abz_zlib_dict_clear();
      if (handle < 0) $error("abz_zlib_pieces: open returned %0d", handle);
    endfunction

    // Feed the next piece; dst gets the bytes it produced
    function zlib_piece_t feed(input byte unsigned piece[], input int dst_cap,
                               output byte unsigned dst[]);
      int rc;
      int consumed;
      int status;
      zlib_stage_in(piece);
      zlib_stage_dict(dict);
      rc = abz_zlib_pieces_feed(handle, dst_cap, consumed, status);
      abz_zlib_dict_clear();
      zlib_stage_out((rc > 0) ? rc : 0, dst);
      return piece_result(rc, consumed, status);
    endfunction

    function void close();
      if (handle >= 0) abz_zlib_pieces_close(handle);
      handle = -1;
    endfunction
  endclass

endpackage
