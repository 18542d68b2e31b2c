// Huffman tree builder definitions

package abz_huff_tree_pkg;

  import abz_pkg::*;

  // Key fields
  localparam int unsigned WeightW = FreqW;
  localparam int unsigned SymW = LitLenSymW;
  localparam int unsigned RankW = LitLenSymW;

  // Depth counts cover every reachable depth with room to spare
  localparam int unsigned MaxDepth = 31;
  localparam int unsigned DepthW = 5;
  localparam int unsigned CountW = LitLenSymW + 1;

  // Run-length coding
  localparam int unsigned ClSymW = 5;
  localparam int unsigned ClValW = 7;
  localparam int unsigned ClCodeW = MaxClCodeBits;
  localparam int unsigned ClLenW = 3;
  localparam int unsigned SymBufDepth = NumLitLen + NumDist;
  localparam int unsigned SymBufPtrW = $clog2(SymBufDepth + 1);
  localparam int unsigned ItemsPerCycle = 3;
  localparam int unsigned HdrItemsPerCycle = 4;
  localparam int unsigned HdrItemsShift = $clog2(HdrItemsPerCycle);
  localparam int unsigned SymBufRows = SymBufDepth / HdrItemsPerCycle;
  localparam int unsigned SymBufRowW = $clog2(SymBufRows);
  localparam int unsigned ClRepeatSym = 16;
  localparam int unsigned ClZeros3Sym = 17;
  localparam int unsigned ClZeros11Sym = 18;

  // Symbol-order pass, two symbols a cycle
  localparam int unsigned LlPairs = NumLitLen / 2;
  localparam int unsigned DistPairs = NumDist / 2;
  localparam int unsigned Pairs = LlPairs + DistPairs;
  localparam int unsigned PairW = $clog2(Pairs + 1);

  // Header words
  localparam int unsigned HdrWordsMax = 36;

  typedef struct packed {
    logic [WeightW-1:0] weight;
    logic [SymW-1:0]    sym;
  } leaf_t;

  // Phases of one alphabet build
  typedef enum logic [3:0] {
    BuildLoad,
    BuildMerge,
    BuildReplay,
    BuildClamp,
    BuildKraft,
    BuildExcess,
    BuildLimit,
    BuildSetup,
    BuildDone
  } build_state_e;

  // Rank of a symbol in the sorted order, and whether it is in use
  typedef struct packed {
    logic             used;
    logic [RankW-1:0] rank;
  } rank_entry_t;

  // Run-length symbol, where a length symbol 0..15 keeps its repeat count minus one in val[0]
  typedef struct packed {
    logic [ClSymW-1:0] sym;
    logic [ClValW-1:0] val;
  } cl_item_t;

  typedef struct packed {
    logic [ClLenW-1:0]  len;
    logic [ClCodeW-1:0] code;
  } cl_code_t;

  // Extra bits of a literal/length symbol
  function automatic logic [2:0] ll_extra_bits(input logic [LitLenSymW-1:0] sym);
    if (sym < LitLenSymW'(265) || sym == LitLenSymW'(285)) begin
      return 3'd0;
    end
    return 3'((sym - LitLenSymW'(261)) >> 2);
  endfunction

  // Extra bits of a distance symbol
  function automatic logic [3:0] dist_extra_bits(input logic [DistSymW-1:0] sym);
    if (sym < DistSymW'(4)) begin
      return 4'd0;
    end
    return 4'(sym[4:1]) - 4'd1;
  endfunction

  // Fixed literal/length code length
  function automatic logic [3:0] ll_fixed_len(input logic [LitLenSymW-1:0] sym);
    if (sym < LitLenSymW'(144)) begin
      return 4'd8;
    end else if (sym < LitLenSymW'(256)) begin
      return 4'd9;
    end else if (sym < LitLenSymW'(280)) begin
      return 4'd7;
    end
    return 4'd8;
  endfunction

  // Reverse the low len bits of a code
  function automatic logic [MaxCodeBits-1:0] reverse_code(input logic [MaxCodeBits-1:0] code,
                                                          input logic [CodeLenW-1:0] len);
    logic [MaxCodeBits-1:0] rev;
    for (int i = 0; i < MaxCodeBits; i++) begin
      rev[i] = code[MaxCodeBits-1-i];
    end
    return rev >> (MaxCodeBits - int'(len));
  endfunction

endpackage
