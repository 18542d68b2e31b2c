// Decompressor definitions

package abz_inflate_pkg;

  import abz_pkg::*;

  // Bit window
  localparam int unsigned WinBits = 192;
  localparam int unsigned WinCntW = 8;
  localparam int unsigned RefillBytes = 8;
  localparam int unsigned RefillLimit = WinBits - 8 * RefillBytes;
  localparam int unsigned MaxTokenBits = 48;
  localparam int unsigned ConsumeW = 7;
  localparam int unsigned PosW = LenW + 3;

  // Literal/length table
  localparam int unsigned PrimaryBits = 10;
  localparam int unsigned PrimaryEntries = 1 << PrimaryBits;
  localparam int unsigned TabBanks = 8;
  localparam int unsigned TabSortLanes = 8;
  localparam int unsigned TabEntries = 2048;
  localparam int unsigned TabAddrW = $clog2(TabEntries);
  localparam int unsigned SubBitsW = 3;
  localparam int unsigned MaxSubBits = MaxCodeBits - PrimaryBits;
  localparam int unsigned NumLitLenFixed = 288;
  localparam int unsigned NumDistFixed = 32;
  localparam int unsigned LlCntW = 9;
  localparam int unsigned DistCntW = 6;
  localparam int unsigned SpaceW = 24;

  // Distance decoding
  localparam int unsigned MaxDistOffset = 20;
  localparam int unsigned DistW = 16;

  // Code-length code
  localparam int unsigned ClBitsW = 14;
  localparam int unsigned ClPerCycle = 4;

  // Token FIFO
  localparam int unsigned TokDepth = 8;

  // Recent output bytes in the copier
  localparam int unsigned RecentBytes = 32;

  // Decoder steps
  typedef enum logic [4:0] {
    DecIdle,
    DecFrame,
    DecBlkHdr,
    DecStoredLen,
    DecStored,
    DecDynHdr,
    DecDynWait,
    DecDecode,
    DecTrailer,
    DecDrain,
    DecDictId
  } dec_state_e;

  typedef enum logic [2:0] {
    EntLit1 = 3'd0,
    EntLit2 = 3'd1,
    EntLen  = 3'd2,
    EntEob  = 3'd3,
    EntSub  = 3'd4,
    EntBad  = 3'd5
  } entry_kind_e;

  // Payload by kind:
  //   EntLit1  [7:0] literal
  //   EntLit2  [7:0] first literal, [15:8] second literal, [19:16] first code length
  //   EntLen   [8:0] base length, [11:9] extra bits, [16:12] distance code offset
  //   EntSub   [10:0] secondary base, [13:11] secondary bits
  typedef struct packed {
    entry_kind_e kind;
    logic [4:0]  nbits;
    logic [19:0] payload;
  } tab_entry_t;

  localparam int unsigned TabEntryW = $bits(tab_entry_t);
  localparam int unsigned TabWordW = TabEntryW + 1;

  typedef enum logic [2:0] {
    TokStart = 3'd0,
    TokLits  = 3'd1,
    TokMatch = 3'd2,
    TokEnd   = 3'd3,
    TokDict  = 3'd4
  } tok_kind_e;

  // Data by kind:
  //   TokStart  [31:0] dst_len, [35:32] tag, [37:36] framing, [38+:DictLenW] dictionary length,
  //             [54] history save
  //   TokLits   nlit literals from [7:0]; lit_bits is the source bits of each literal after
  //             the first (8 in a stored block)
  //   TokMatch  [8:0] length, [31:16] distance
  //   TokEnd    [31:0] expected check value, [63:32] expected ISIZE; nlit[0] open end, whose
  //             data holds [2:0] bit count and [9:3] bits instead, nlit[1] final block seen
  //   TokDict   [31:0] DICTID, [32] FDICT, of a zlib job with a dictionary; or [31:0] expected
  //             history Adler-32, [32] set and [33] set, of a cont job
  typedef struct packed {
    tok_kind_e       kind;
    logic [3:0]      nlit;
    logic [3:0]      lit_bits;
    logic [63:0]     data;
    err_e            err;
    logic [PosW-1:0] pos_bits;
  } token_t;

  // Copier output, up to 8 bytes, or the end of a job
  typedef struct packed {
    logic [63:0]         data;
    logic [3:0]          nbytes;
    logic                last;
    err_e                err;
    len_t                consumed;
    logic [31:0]         check;
    logic [31:0]         isize;
    framing_e            framing;
    tag_t                tag;
    logic                open;
    logic                ended;
    logic [2:0]          bit_count;
    logic [6:0]          bits;
    logic [DictLenW-1:0] hist_len;
    logic [31:0]         hist_adler32;
  } chunk_t;

  // Token payload positions
  localparam int unsigned StartSaveBit = 38 + DictLenW;
  localparam int unsigned EndOpenBit = 0;
  localparam int unsigned EndFinalBit = 1;
  localparam int unsigned DictFdictBit = 32;
  localparam int unsigned DictCtxBit = 33;

  // Canonical decoder limits for one length
  typedef struct packed {
    logic [MaxCodeBits:0] limit;
    logic [MaxCodeBits:0] index_base;
  } canon_t;

  // Length symbol base and extra bits, symbols 257 to 285
  function automatic logic [8:0] length_base(input logic [4:0] code);
    logic [8:0] base;
    unique case (code)
      5'd0: base = 9'd3;
      5'd1: base = 9'd4;
      5'd2: base = 9'd5;
      5'd3: base = 9'd6;
      5'd4: base = 9'd7;
      5'd5: base = 9'd8;
      5'd6: base = 9'd9;
      5'd7: base = 9'd10;
      5'd8: base = 9'd11;
      5'd9: base = 9'd13;
      5'd10: base = 9'd15;
      5'd11: base = 9'd17;
      5'd12: base = 9'd19;
      5'd13: base = 9'd23;
      5'd14: base = 9'd27;
      5'd15: base = 9'd31;
      5'd16: base = 9'd35;
      5'd17: base = 9'd43;
      5'd18: base = 9'd51;
      5'd19: base = 9'd59;
      5'd20: base = 9'd67;
      5'd21: base = 9'd83;
      5'd22: base = 9'd99;
      5'd23: base = 9'd115;
      5'd24: base = 9'd131;
      5'd25: base = 9'd163;
      5'd26: base = 9'd195;
      5'd27: base = 9'd227;
      default: base = 9'd258;
    endcase
    return base;
  endfunction

  function automatic logic [2:0] length_extra(input logic [4:0] code);
    logic [2:0] extra;
    if (code < 5'd8 || code >= 5'd28) extra = 3'd0;
    else extra = 3'((code - 5'd4) >> 2);
    return extra;
  endfunction

  // Distance symbol base and extra bits
  function automatic logic [DistW-1:0] dist_base(input logic [4:0] sym);
    logic [DistW-1:0] base;
    unique case (sym)
      5'd0: base = 16'd1;
      5'd1: base = 16'd2;
      5'd2: base = 16'd3;
      5'd3: base = 16'd4;
      5'd4: base = 16'd5;
      5'd5: base = 16'd7;
      5'd6: base = 16'd9;
      5'd7: base = 16'd13;
      5'd8: base = 16'd17;
      5'd9: base = 16'd25;
      5'd10: base = 16'd33;
      5'd11: base = 16'd49;
      5'd12: base = 16'd65;
      5'd13: base = 16'd97;
      5'd14: base = 16'd129;
      5'd15: base = 16'd193;
      5'd16: base = 16'd257;
      5'd17: base = 16'd385;
      5'd18: base = 16'd513;
      5'd19: base = 16'd769;
      5'd20: base = 16'd1025;
      5'd21: base = 16'd1537;
      5'd22: base = 16'd2049;
      5'd23: base = 16'd3073;
      5'd24: base = 16'd4097;
      5'd25: base = 16'd6145;
      5'd26: base = 16'd8193;
      5'd27: base = 16'd12289;
      5'd28: base = 16'd16385;
      5'd29: base = 16'd24577;
      default: base = 16'd0;
    endcase
    return base;
  endfunction

  function automatic logic [3:0] dist_extra(input logic [4:0] sym);
    logic [3:0] extra;
    if (sym < 5'd4 || sym >= 5'd30) extra = 4'd0;
    else extra = 4'((sym - 5'd2) >> 1);
    return extra;
  endfunction

  // Reverse the low n of 15 bits, giving the first bit as the most significant
  function automatic logic [MaxCodeBits-1:0] msb_first(input logic [MaxCodeBits-1:0] bits,
                                                       input logic [3:0] n);
    logic [MaxCodeBits-1:0] value;
    value = '0;
    for (int unsigned i = 0; i < MaxCodeBits; i++) begin
      if (4'(i) < n) value = {value[MaxCodeBits-2:0], bits[i]};
    end
    return value;
  endfunction

endpackage
