// Compressor back-end definitions

package abz_enc_pkg;

  // The token buffer and the encoder share these, so neither uses them all
  /* verilator lint_off UNUSEDPARAM */

  import abz_pkg::*;

  // Raw ring, 2 x 64 KiB in rows of four groups
  localparam int unsigned RowGroups = 4;
  localparam int unsigned RawRowBytes = RowGroups * Lanes;
  localparam int unsigned RawRowW = RawRowBytes * 8;
  localparam int unsigned RawRows = 2 * BlockMaxBytes / RawRowBytes;
  localparam int unsigned RawAddrW = $clog2(RawRows);
  localparam int unsigned RawPtrW = RawAddrW + 1;

  // Match ring, 2 x 16,384 tokens in rows of four
  localparam int unsigned RowTokens = 4;
  localparam int unsigned MatchRows = 2 * BlockMaxTokens / RowTokens;
  localparam int unsigned MatchAddrW = $clog2(MatchRows);
  localparam int unsigned MatchPtrW = MatchAddrW + 1;

  // Positions inside a block
  localparam int unsigned BlkPosW = $clog2(BlockMaxBytes) + 1;
  localparam int unsigned TokStartW = $clog2(BlockMaxBytes);
  localparam int unsigned GroupIdxW = BlkPosW - LaneW;
  localparam int unsigned TokCntW = $clog2(BlockMaxTokens) + 1;

  // Literal counters, one lane copy counts at most one byte per group
  localparam int unsigned LitCntW = $clog2(BlockMaxBytes / Lanes) + 1;

  // Stored blocks
  localparam int unsigned StoredMaxLen = 65535;

  // Code widths
  localparam int unsigned CodeW = CodeLenW + MaxCodeBits;
  localparam int unsigned LenSyms = 29;
  localparam int unsigned LenSymW = 5;
  localparam int unsigned LenExtraW = 5;
  localparam int unsigned DistExtraW = 13;
  localparam int unsigned MatchBits = 2 * MaxCodeBits + LenExtraW + DistExtraW;
  localparam int unsigned MatchBitsW = $clog2(MatchBits + 1);

  // Packer
  localparam int unsigned PackW = AxiDataW;
  localparam int unsigned PackBitsW = $clog2(PackW + 1);

  // Framing constants, first byte in the low bits. XFL in the gzip header is replaced by the
  // job's own.
  localparam logic [7:0] ZlibCmf = 8'h68;
  localparam logic [79:0] GzipHeader = 80'hff04_0000_0000_0008_8b1f;

  // Second zlib header byte at each effort. FLEVEL 3 covers efforts 3 and 4, and FCHECK makes
  // the first two bytes a multiple of 31.
  function automatic logic [7:0] zlib_flg(effort_t effort, logic fdict);
    logic [7:0] flg;
    unique case (effort)
      EffortW'(1): flg = 8'h43;
      EffortW'(2): flg = 8'h81;
      EffortW'(3), EffortW'(4): flg = 8'hde;
      default: flg = 8'h05;
    endcase
    // Setting FDICT lowers FCHECK by one in every row
    if (fdict) flg = flg + 8'h1f;
    return flg;
  endfunction

  // XFL of a gzip header: 4 the fastest, 2 the slowest, 0 the levels between
  function automatic logic [7:0] gzip_xfl(effort_t effort);
    logic [7:0] xfl;
    unique case (effort)
      EffortW'(1), EffortW'(2), EffortW'(3): xfl = 8'h00;
      EffortW'(4): xfl = 8'h02;
      default: xfl = 8'h04;
    endcase
    return xfl;
  endfunction

  // Match as kept in the match ring
  typedef struct packed {
    logic [TokStartW-1:0]  start;
    logic [MatchLenW-1:0]  len;
    logic [MatchDistW-1:0] distance;
  } tok_t;

  typedef tok_t [RowTokens-1:0] tok_row_t;

  // Match waiting in the encoder, with its end position
  localparam int unsigned FetchDepth = 16;
  localparam int unsigned FetchCountW = $clog2(FetchDepth + 1);

  typedef struct packed {
    tok_t               tok;
    logic [BlkPosW-1:0] stop;
  } fetch_entry_t;

  // Per-job source summary
  typedef struct packed {
    logic [31:0] crc32;
    logic [31:0] adler32;
    len_t        bytes_consumed;
  } job_sum_t;

  // What the encoder needs of a job before its header: the dictionary for the zlib header and
  // the stream fields. ctx_bad marks a cont job whose history differs from its state block.
  typedef struct packed {
    logic        used;
    logic [31:0] adler32;
    effort_t     effort;
    logic        cont;
    logic        more;
    logic        ctx_bad;
    logic [63:0] total_len;
  } job_head_t;

  // Length symbol, index from 257
  typedef struct packed {
    logic [LenSymW-1:0]   index;
    logic [2:0]           extra_bits;
    logic [LenExtraW-1:0] extra;
  } len_code_t;

  // Distance symbol
  typedef struct packed {
    logic [DistSymW-1:0]   sym;
    logic [3:0]            extra_bits;
    logic [DistExtraW-1:0] extra;
  } dist_code_t;

  // Map a match length of 3 to 258 to its symbol
  function automatic len_code_t len_code(logic [MatchLenW-1:0] len);
    len_code_t         result;
    logic        [7:0] value;
    int unsigned       msb;
    value  = 8'(len - MatchLenW'(MinMatch));
    result = '0;
    msb    = 0;
    for (int unsigned i = 0; i < 8; i++) begin
      if (value[i]) msb = i;
    end
    if (value < 8'd8) begin
      result.index = LenSymW'(value);
    end else if (value == 8'd255) begin
      result.index = LenSymW'(28);
    end else begin
      result.extra_bits = 3'(msb - 2);
      result.index      = LenSymW'(4 * (msb - 1)) + LenSymW'((value >> (msb - 2)) & 8'd3);
      result.extra      = LenExtraW'(value & ((8'd1 << (msb - 2)) - 8'd1));
    end
    return result;
  endfunction

  // Map a distance of 1 to 32,768 to its symbol
  function automatic dist_code_t dist_code(logic [MatchDistW-1:0] distance);
    dist_code_t         result;
    logic        [14:0] value;
    int unsigned        msb;
    value  = 15'(distance - 1'b1);
    result = '0;
    msb    = 0;
    for (int unsigned i = 0; i < 15; i++) begin
      if (value[i]) msb = i;
    end
    if (value < 15'd4) begin
      result.sym = DistSymW'(value);
    end else begin
      result.extra_bits = 4'(msb - 1);
      result.sym        = DistSymW'(2 * msb) + DistSymW'((value >> (msb - 1)) & 15'd1);
      result.extra      = DistExtraW'(value & ((15'd1 << (msb - 1)) - 15'd1));
    end
    return result;
  endfunction

  // Reverse the low len bits of a code, first bit sent in bit 0
  function automatic logic [MaxCodeBits-1:0] bit_reverse(logic [MaxCodeBits-1:0] code,
                                                         logic [CodeLenW-1:0] len);
    logic [MaxCodeBits-1:0] result;
    result = '0;
    for (int unsigned i = 0; i < MaxCodeBits; i++) begin
      if (i < 32'(len)) result[i] = code[32'(len)-1-i];
    end
    return result;
  endfunction

  // Fixed literal/length code
  function automatic code_t fixed_ll_code(logic [LitLenSymW-1:0] sym);
    code_t                  result;
    logic  [LitLenSymW-1:0] value;
    if (sym < 9'd144) begin
      result.len  = 4'd8;
      value       = 9'h030 + sym;
      result.code = bit_reverse(15'(value), 4'd8);
    end else if (sym < 9'd256) begin
      result.len  = 4'd9;
      value       = 9'h190 + sym - 9'd144;
      result.code = bit_reverse(15'(value), 4'd9);
    end else if (sym < 9'd280) begin
      result.len  = 4'd7;
      value       = sym - 9'd256;
      result.code = bit_reverse(15'(value), 4'd7);
    end else begin
      result.len  = 4'd8;
      value       = 9'h0c0 + sym - 9'd280;
      result.code = bit_reverse(15'(value), 4'd8);
    end
    return result;
  endfunction

  // Fixed distance code
  function automatic code_t fixed_dist_code(logic [DistSymW-1:0] sym);
    code_t result;
    result.len  = 4'd5;
    result.code = bit_reverse(15'(sym), 4'd5);
    return result;
  endfunction

  // Encoder pipeline items
  typedef enum logic [2:0] {
    ItemBits   = 3'd0,
    ItemHdr    = 3'd1,
    ItemStored = 3'd2,
    ItemGroup  = 3'd3,
    ItemAlign  = 3'd4,
    ItemFlush  = 3'd5
  } item_kind_e;

  localparam int unsigned BitsItemW = 80;
  localparam int unsigned HdrWordsW = HdrBitsW - $clog2(HdrWordW);
  localparam int unsigned HdrReadWords = 2;
  localparam int unsigned HdrReadBits = HdrReadWords * HdrWordW;
  localparam int unsigned HdrAddrW = HdrWordsW - $clog2(HdrReadWords) + 1;
  localparam int unsigned LaneAddrW = 1 + 8;
  localparam int unsigned EncOutDepth = 16;
  localparam int unsigned EncDoneDepth = 4;
  localparam int unsigned ReleaseDelay = 4;
  localparam int unsigned RowOffsetW = $clog2(RawRowBytes);
  localparam int unsigned SlotW = $clog2(RowGroups);

  // One step of the output stream, issued in stream order
  typedef struct packed {
    item_kind_e                     kind;
    logic                           bank;
    logic                           fixed;
    logic                           err_ecc;
    logic                           check_pos;
    logic [2:0]                     bitpos;
    logic [BitsItemW-1:0]           data;
    logic [PackBitsW-1:0]           nbits;
    logic [SlotW-1:0]               slot;
    logic [RowOffsetW-1:0]          offset;
    logic [Lanes-1:0]               lit_mask;
    lz_match_t [MaxMatchStarts-1:0] toks;
  } item_t;

  // Packer input after code assembly
  typedef struct packed {
    item_kind_e           kind;
    logic                 err_ecc;
    logic                 check_pos;
    logic [2:0]           bitpos;
    logic [PackW-1:0]     data;
    logic [PackBitsW-1:0] nbits;
  } pack_in_t;

  // Job end handed from the control to the packer
  typedef struct packed {
    tag_t        tag;
    err_e        err;
    job_sum_t    totals;
    logic [63:0] total_len;
  } flush_info_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
