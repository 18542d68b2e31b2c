// Code-length code and header assembly

module abz_huff_hdr
  import abz_pkg::*;
  import abz_huff_tree_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             start_i,
    // code-length lengths from their build, a cycle after their symbols
    output logic     [          ClSymW-1:0]                  cl_rd_sym_o,
    input  logic     [        CodeLenW-1:0]                  cl_rd_len_i,
    input  logic     [     MaxClCodeBits:1][MaxCodeBits-1:0] cl_first_code_i,
    // header fields and run-length symbols
    input  logic     [                 4:0]                  hlit_i,
    input  logic     [                 4:0]                  hdist_i,
    input  logic     [      SymBufPtrW-1:0]                  item_count_i,
    output logic                                             item_rd_en_o,
    output logic     [      SymBufRowW-1:0]                  item_rd_row_o,
    input  cl_item_t [HdrItemsPerCycle-1:0]                  item_rd_i,
    // header words
    output logic                                             word_valid_o,
    output logic     [                 5:0]                  word_addr_o,
    output logic     [        HdrWordW-1:0]                  word_o,
    output logic                                             done_o,
    output logic     [        HdrBitsW-1:0]                  hdr_bits_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned PieceW = 2 * MaxClCodeBits;
  localparam int unsigned PieceLenW = $clog2(PieceW + 1);
  localparam int unsigned ChunkW = HdrItemsPerCycle * PieceW;
  localparam int unsigned ChunkLenW = $clog2(ChunkW + 1);
  localparam int unsigned AccW = HdrWordW + ChunkW;
  localparam int unsigned FillW = $clog2(AccW + 1);
  localparam int unsigned PrefixW = 14 + 3 * NumCodeLen;
  localparam int unsigned FirstPrefixW = 14 + 3 * 8;

  typedef enum logic [2:0] {
    StIdle,
    StCodes,
    StPrefix,
    StItems,
    StDrain,
    StDone
  } state_e;

  state_e                                           state_q;
  state_e                                           state_d;
  logic     [          ClSymW-1:0]                  cl_sym_q;
  logic                                             cl_sym_last;
  logic     [     MaxClCodeBits:1][MaxCodeBits-1:0] cl_next_q;
  // Keep the code-length codes in flops, because four symbols and the prefix read them each cycle
  cl_code_t [      NumCodeLen-1:0]                  cl_code_q;
  logic     [                 4:0]                  hclen_q;
  logic     [                 4:0]                  hclen_d;
  logic                                             prefix_half_q;
  logic     [      SymBufPtrW-1:0]                  item_idx_q;
  logic     [      SymBufPtrW-1:0]                  item_idx_next;

  // Pipeline
  logic                                             piece_valid_q;
  logic     [HdrItemsPerCycle-1:0][     PieceW-1:0] piece_q;
  logic     [HdrItemsPerCycle-1:0][  PieceLenW-1:0] piece_len_q;
  logic                                             chunk_valid_q;
  logic     [          ChunkW-1:0]                  chunk_q;
  logic     [       ChunkLenW-1:0]                  chunk_len_q;
  logic                                             chunk_valid_d;
  logic     [          ChunkW-1:0]                  chunk_d;
  logic     [       ChunkLenW-1:0]                  chunk_len_d;
  logic     [            AccW-1:0]                  acc_q;
  logic     [           FillW-1:0]                  fill_q;
  logic     [            AccW-1:0]                  acc_merged;
  logic     [           FillW-1:0]                  acc_filled;
  logic     [        HdrBitsW-1:0]                  total_q;
  logic                                             word_valid_q;
  logic     [                 5:0]                  word_addr_q;
  logic     [        HdrWordW-1:0]                  word_q;
  logic     [         PrefixW-1:0]                  prefix;
  logic     [       ChunkLenW+1:0]                  prefix_len;

  // Look up each code-length symbol a cycle ahead
  // The build registers its lookup, so the symbol sent is the one that StCodes will hold next.
  // The symbol stops at the last entry, because the table holds nothing past it.
  assign cl_sym_last = (cl_sym_q == ClSymW'(NumCodeLen - 1));

  always_comb begin
    cl_rd_sym_o = cl_sym_q;
    if (start_i) begin
      cl_rd_sym_o = '0;
    end else if (state_q == StCodes && !cl_sym_last) begin
      cl_rd_sym_o = cl_sym_q + 1'b1;
    end
  end

  // Put the header fields in front of the code-length lengths
  always_comb begin
    prefix        = '0;
    prefix[4:0]   = hlit_i;
    prefix[9:5]   = hdist_i;
    prefix[13:10] = 4'(hclen_q - 5'd4);
    for (int i = 0; i < NumCodeLen; i++) begin
      prefix[14+3*i+:3] = cl_code_q[ClOrder[i]].len;
    end
    prefix_len = (ChunkLenW + 2)'(14) + (ChunkLenW + 2)'(hclen_q) * 3;
  end

  // Build the bits of each run-length symbol
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < HdrItemsPerCycle; j++) begin
      cl_item_t                 item;
      cl_code_t                 code;
      logic     [   PieceW-1:0] bits;
      logic     [PieceLenW-1:0] len;
      item = item_rd_i[j];
      code = cl_code_q[item.sym];
      bits = PieceW'(code.code);
      len  = PieceLenW'(code.len);
      case (item.sym)
        ClSymW'(ClRepeatSym): begin
          bits = bits | (PieceW'(item.val[1:0]) << code.len);
          len  = len + PieceLenW'(2);
        end
        ClSymW'(ClZeros3Sym): begin
          bits = bits | (PieceW'(item.val[2:0]) << code.len);
          len  = len + PieceLenW'(3);
        end
        ClSymW'(ClZeros11Sym): begin
          bits = bits | (PieceW'(item.val) << code.len);
          len  = len + PieceLenW'(7);
        end
        default: begin
          if (item.val[0]) begin
            bits = bits | (PieceW'(code.code) << code.len);
            len  = len << 1;
          end
        end
      endcase
      if (item_idx_q + SymBufPtrW'(j) >= item_count_i) begin
        bits = '0;
        len  = '0;
      end
      piece_q[j]     <= bits;
      piece_len_q[j] <= len;
    end
  end

  // Join the pieces of one cycle, or take the header fields
  always_comb begin
    logic [ChunkLenW-1:0] offset;
    chunk_valid_d = 1'b0;
    chunk_d       = '0;
    chunk_len_d   = '0;
    offset        = '0;
    if (state_q == StPrefix) begin
      chunk_valid_d = 1'b1;
      if (!prefix_half_q) begin
        chunk_d = ChunkW'(prefix[FirstPrefixW-1:0]);
        chunk_len_d = (prefix_len > (ChunkLenW + 2)'(FirstPrefixW)) ? ChunkLenW'(FirstPrefixW)
                                                                    : ChunkLenW'(prefix_len);
      end else begin
        chunk_d = ChunkW'(prefix[PrefixW-1:FirstPrefixW]);
        chunk_len_d = (prefix_len > (ChunkLenW + 2)'(FirstPrefixW)) ?
                      ChunkLenW'(prefix_len - (ChunkLenW + 2)'(FirstPrefixW)) : '0;
      end
    end else if (piece_valid_q) begin
      chunk_valid_d = 1'b1;
      for (int j = 0; j < HdrItemsPerCycle; j++) begin
        chunk_d = chunk_d | (ChunkW'(piece_q[j]) << offset);
        offset  = offset + ChunkLenW'(piece_len_q[j]);
      end
      chunk_len_d = offset;
    end
  end

  // Sequence the phases
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          state_d = StCodes;
        end
      end
      StCodes: begin
        if (cl_sym_last) begin
          state_d = StPrefix;
        end
      end
      StPrefix: begin
        if (prefix_half_q) begin
          state_d = StItems;
        end
      end
      StItems: begin
        if (item_idx_q + SymBufPtrW'(HdrItemsPerCycle) >= item_count_i) begin
          state_d = StDrain;
        end
      end
      StDrain: begin
        if (!piece_valid_q && !chunk_valid_q) begin
          state_d = StDone;
        end
      end
      StDone:  state_d = StDone;
      default: state_d = StIdle;
    endcase
    if (start_i) begin
      state_d = StCodes;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StIdle;
      cl_sym_q      <= '0;
      cl_next_q     <= '0;
      cl_code_q     <= '0;
      hclen_q       <= 5'd4;
      prefix_half_q <= 1'b0;
      item_idx_q    <= '0;
      piece_valid_q <= 1'b0;
      chunk_valid_q <= 1'b0;
      chunk_q       <= '0;
      chunk_len_q   <= '0;
      acc_q         <= '0;
      fill_q        <= '0;
      total_q       <= '0;
      word_valid_q  <= 1'b0;
      word_addr_q   <= '0;
      word_q        <= '0;
    end else begin
      state_q <= state_d;
      if (start_i) begin
        cl_sym_q      <= '0;
        cl_next_q     <= cl_first_code_i;
        hclen_q       <= 5'd4;
        prefix_half_q <= 1'b0;
        item_idx_q    <= '0;
        piece_valid_q <= 1'b0;
        chunk_valid_q <= 1'b0;
        acc_q         <= '0;
        fill_q        <= '0;
        total_q       <= '0;
        word_valid_q  <= 1'b0;
        word_addr_q   <= '0;
      end else begin
        // Assign code-length codes in symbol order
        if (state_q == StCodes) begin
          if (!cl_sym_last) begin
            cl_sym_q <= cl_sym_q + 1'b1;
          end
          if (cl_rd_len_i != '0) begin
            cl_code_q[cl_sym_q].len <= ClLenW'(cl_rd_len_i);
            cl_code_q[cl_sym_q].code <= ClCodeW'(reverse_code(cl_next_q[cl_rd_len_i], cl_rd_len_i));
            cl_next_q[cl_rd_len_i] <= cl_next_q[cl_rd_len_i] + 1'b1;
          end else begin
            cl_code_q[cl_sym_q] <= '0;
          end
        end

        // Trim the code-length lengths after the last one in use
        if (state_q == StCodes && state_d == StPrefix) begin
          hclen_q <= hclen_d;
        end

        // Send the header fields in two chunks, then the symbols
        if (state_q == StPrefix && !prefix_half_q) begin
          prefix_half_q <= 1'b1;
        end
        if (state_q == StItems) begin
          item_idx_q <= item_idx_q + SymBufPtrW'(HdrItemsPerCycle);
        end
        piece_valid_q <= (state_q == StItems);
        chunk_valid_q <= chunk_valid_d;
        chunk_q       <= chunk_d;
        chunk_len_q   <= chunk_len_d;

        // Append a chunk and send each full word
        word_valid_q  <= 1'b0;
        if (word_valid_q) begin
          word_addr_q <= word_addr_q + 1'b1;
        end
        if (chunk_valid_q) begin
          total_q <= total_q + HdrBitsW'(chunk_len_q);
          if (acc_filled >= FillW'(HdrWordW)) begin
            word_valid_q <= 1'b1;
            word_q       <= acc_merged[HdrWordW-1:0];
            acc_q        <= acc_merged >> HdrWordW;
            fill_q       <= acc_filled - FillW'(HdrWordW);
          end else begin
            acc_q  <= acc_merged;
            fill_q <= acc_filled;
          end
        end else if (state_q == StDrain && state_d == StDone && fill_q != '0) begin
          word_valid_q <= 1'b1;
          word_q       <= acc_q[HdrWordW-1:0];
          fill_q       <= '0;
        end
      end
    end
  end

  // Append the chunk to the bits held
  assign acc_merged = acc_q | (AccW'(chunk_q) << fill_q);
  assign acc_filled = fill_q + FillW'(chunk_len_q);

  // Find the last code-length length in use, in sending order
  always_comb begin
    hclen_d = 5'd4;
    for (int i = 4; i < NumCodeLen; i++) begin
      if (cl_code_q[ClOrder[i]].len != '0) begin
        hclen_d = 5'(i + 1);
      end
    end
  end

  // Read each row of four symbols the cycle before it is coded
  assign item_idx_next = (state_q == StItems) ? item_idx_q + SymBufPtrW'(HdrItemsPerCycle)
                                              : item_idx_q;

  assign item_rd_en_o = (state_d == StItems);
  assign item_rd_row_o = SymBufRowW'(item_idx_next >> HdrItemsShift);

  assign word_valid_o = word_valid_q;
  assign word_addr_o = word_addr_q;
  assign word_o = word_q;
  assign done_o = (state_q == StDone) && !word_valid_q;
  assign hdr_bits_o = total_q;

  `ABZ_ASSERT(WordsInRange_A, word_valid_q |-> word_addr_q < 6'(HdrWordsMax))
  `ABZ_ASSERT(ClLimit_A, state_q == StCodes |-> cl_rd_len_i <= CodeLenW'(MaxClCodeBits))
  `ABZ_ASSERT(ClLookupInTable_A, cl_rd_sym_o < ClSymW'(NumCodeLen))
  `ABZ_ASSERT(ClSymInTable_A, cl_sym_q < ClSymW'(NumCodeLen))
  `ABZ_ASSERT(HeaderBound_A, total_q <= HdrBitsW'(14 + 3 * NumCodeLen + 7 * (NumLitLen + NumDist)))

endmodule
