// Symbol-order pass

module abz_huff_pass
  import abz_pkg::*;
  import abz_huff_tree_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // counts from the histogram read
    input  logic                                             freq_wr_i,
    input  logic     [      LitLenSymW-1:0]                  freq_sym_i,
    input  logic     [           FreqW-1:0]                  freq_ll_i,
    input  logic     [           FreqW-1:0]                  freq_dist_i,
    // pass control
    input  logic                                             start_i,
    input  logic     [        LitLenSymW:0]                  ll_count_i,
    input  logic     [          DistSymW:0]                  dist_count_i,
    output logic                                             done_o,
    // lengths from the two builds, a cycle after their symbols
    output logic     [                 1:0][ LitLenSymW-1:0] ll_rd_sym_o,
    input  logic     [                 1:0][   CodeLenW-1:0] ll_rd_len_i,
    output logic     [                 1:0][   DistSymW-1:0] dist_rd_sym_o,
    input  logic     [                 1:0][   CodeLenW-1:0] dist_rd_len_i,
    input  logic     [       MaxCodeBits:1][MaxCodeBits-1:0] ll_first_code_i,
    // code pairs for the bank writer
    output logic     [           PairW-1:0]                  pairs_written_o,
    input  logic                                             code_rd_en_i,
    input  logic     [           PairW-1:0]                  code_rd_pair_i,
    output code_t    [                 1:0]                  code_rd_data_o,
    // run-length symbols and their counts
    output logic     [      SymBufPtrW-1:0]                  item_count_o,
    input  logic                                             item_rd_en_i,
    input  logic     [      SymBufRowW-1:0]                  item_rd_row_i,
    output cl_item_t [HdrItemsPerCycle-1:0]                  item_rd_o,
    output logic     [      NumCodeLen-1:0][     CountW-1:0] cl_freq_o,
    // coded size of every symbol with its extra bits
    output logic     [      BlockBitsW-1:0]                  body_bits_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned PairAddrW = $clog2(Pairs);
  localparam int unsigned LlHalfW = $clog2(LlPairs);
  localparam int unsigned MulW = FreqW + 5;
  localparam int unsigned ItemRowW = HdrItemsPerCycle * $bits(cl_item_t);
  localparam int unsigned ScratchW = (ItemRowW > 2 * FreqW) ? ItemRowW : 2 * FreqW;
  localparam int unsigned ItemBase = Pairs;
  localparam int unsigned ScratchDepth = Pairs + SymBufRows;
  localparam int unsigned ScratchAddrW = $clog2(ScratchDepth);
  localparam int unsigned JoinItems = 2 * HdrItemsPerCycle;

  typedef struct packed {
    logic                 is_dist;
    logic [1:0]           in_seq;
    logic [1:0][4:0]      extra;
    logic [PairAddrW-1:0] pair;
  } stage_t;

  typedef struct packed {
    logic [3:0] val;
    logic [7:0] pend;
    logic       active;
  } run_t;

  // Stored counts
  logic     [           FreqW-1:0]                  ll_even_q;
  logic     [           FreqW-1:0]                  dist_even_q;
  logic                                             dist_wr_q;
  logic     [       PairAddrW-1:0]                  dist_wr_pair_q;
  logic     [                 1:0][      FreqW-1:0] dist_wr_data_q;
  logic     [                 1:0][      FreqW-1:0] count_rd;

  // Pass pipeline
  logic                                             running_q;
  logic     [           PairW-1:0]                  pair_q;
  logic                                             issue;
  logic                                             issue_dist;
  logic     [           PairW-1:0]                  dist_pair;
  logic     [      LitLenSymW-1:0]                  sym_even;
  logic     [      LitLenSymW-1:0]                  ll_sym_even;
  logic     [        DistSymW-1:0]                  dist_sym_even;
  logic                                             s1_valid_q;
  stage_t                                           s1_q;
  stage_t                                           s1_d;
  logic     [                 1:0][   CodeLenW-1:0] s1_len;
  logic                                             s2_valid_q;
  logic                                             s3_valid_q;
  logic     [      BlockBitsW-1:0]                  pair_bits_q;
  logic     [                 1:0][       MulW-1:0] product_q;
  logic                                             flush_q;
  logic                                             finish_q;
  logic                                             drain_q;
  logic     [      BlockBitsW-1:0]                  body_bits_q;
  logic     [           PairW-1:0]                  pairs_written_q;

  // Canonical codes
  // Keep the next codes in flops, because two lengths read and advance them each cycle
  logic     [       MaxCodeBits:1][MaxCodeBits-1:0] ll_next_q;
  logic     [       MaxCodeBits:1][MaxCodeBits-1:0] next_upd;
  code_t    [                 1:0]                  code_pair;

  // Run-length coding
  run_t                                             run_q;
  run_t                                             run_d;
  cl_item_t [   ItemsPerCycle-1:0]                  slot;
  logic     [                 2:0]                  slot_count;
  cl_item_t [   ItemsPerCycle-1:0]                  slot_q;
  logic     [                 2:0]                  slot_count_q;
  logic     [      SymBufPtrW-1:0]                  item_wr_q;
  cl_item_t [HdrItemsPerCycle-1:0]                  item_row_q;
  cl_item_t [       JoinItems-1:0]                  item_join;
  logic                                             item_row_full;
  logic                                             item_row_wr;
  // Keep the symbol counts in flops, because up to three of them advance each cycle
  logic     [      NumCodeLen-1:0][     CountW-1:0] cl_freq_q;
  logic     [      NumCodeLen-1:0][     CountW-1:0] cl_freq_d;

  // Scratch RAM
  logic                                             scratch_wr_en;
  logic     [    ScratchAddrW-1:0]                  scratch_wr_addr;
  logic     [        ScratchW-1:0]                  scratch_wr_data;
  logic                                             scratch_rd_en;
  logic     [    ScratchAddrW-1:0]                  scratch_rd_addr;
  logic     [        ScratchW-1:0]                  scratch_rd_data;

  // Share one RAM between the count pairs and the run-length symbols
  // The first Pairs rows hold the counts of a symbol pair in pass order, literal/length then
  // distance, written by the histogram read and read by the pass. The rows above hold four
  // run-length symbols each, written by the pass and read by the header. The two uses never
  // overlap in time, because a block is read only after the previous header is out.
  always_comb begin
    scratch_wr_en   = 1'b0;
    scratch_wr_addr = ScratchAddrW'(freq_sym_i[LitLenSymW-1:1]);
    scratch_wr_data = ScratchW'({freq_ll_i, ll_even_q});
    if (freq_wr_i && freq_sym_i[0]) begin
      scratch_wr_en = 1'b1;
    end else if (dist_wr_q) begin
      scratch_wr_en   = 1'b1;
      scratch_wr_addr = ScratchAddrW'(LlPairs) + ScratchAddrW'(dist_wr_pair_q);
      scratch_wr_data = ScratchW'(dist_wr_data_q);
    end else if (item_row_wr) begin
      scratch_wr_en   = 1'b1;
      scratch_wr_addr = ScratchAddrW'(ItemBase) + ScratchAddrW'(item_wr_q >> HdrItemsShift);
      scratch_wr_data = ScratchW'(item_row_full ? item_join[HdrItemsPerCycle-1:0] : item_row_q);
    end
  end

  always_comb begin
    scratch_rd_en   = 1'b0;
    scratch_rd_addr = ScratchAddrW'(pair_q);
    if (issue) begin
      scratch_rd_en = 1'b1;
    end else if (item_rd_en_i) begin
      scratch_rd_en   = 1'b1;
      scratch_rd_addr = ScratchAddrW'(ItemBase) + ScratchAddrW'(item_rd_row_i);
    end
  end

  abz_ram_1r1w #(
      .Width(ScratchW),
      .Depth(ScratchDepth)
  ) u_scratch (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (scratch_wr_en),
      .wr_addr_i(scratch_wr_addr),
      .wr_data_i(scratch_wr_data),
      .rd_en_i  (scratch_rd_en),
      .rd_addr_i(scratch_rd_addr),
      .rd_data_o(scratch_rd_data)
  );

  assign count_rd[0] = scratch_rd_data[FreqW-1:0];
  assign count_rd[1] = scratch_rd_data[2*FreqW-1:FreqW];

  // Hold an even count until its odd partner arrives
  // A distance pair is written a cycle late, in the even-symbol cycle where the port is free.
  always_ff @(posedge clk_i) begin
    if (freq_wr_i && !freq_sym_i[0]) begin
      ll_even_q   <= freq_ll_i;
      dist_even_q <= freq_dist_i;
    end
    if (freq_wr_i && freq_sym_i[0]) begin
      dist_wr_pair_q <= PairAddrW'(freq_sym_i[LitLenSymW-1:1]);
      dist_wr_data_q <= {freq_dist_i, dist_even_q};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_wr_q <= 1'b0;
    end else begin
      dist_wr_q <= freq_wr_i && freq_sym_i[0] && (freq_sym_i < LitLenSymW'(NumDist));
    end
  end

  // Issue one pair of symbols a cycle, literal/length first
  assign issue = running_q && (pair_q != PairW'(Pairs));
  assign issue_dist = (pair_q >= PairW'(LlPairs));
  assign dist_pair = pair_q - PairW'(LlPairs);
  assign sym_even = issue_dist ? LitLenSymW'({dist_pair, 1'b0}) : LitLenSymW'({pair_q, 1'b0});
  assign dist_sym_even = (issue && issue_dist) ? DistSymW'({dist_pair, 1'b0}) : '0;
  assign ll_sym_even = issue_dist ? '0 : LitLenSymW'({pair_q, 1'b0});

  assign ll_rd_sym_o[0] = ll_sym_even;
  assign ll_rd_sym_o[1] = ll_sym_even | LitLenSymW'(1);
  assign dist_rd_sym_o[0] = dist_sym_even;
  assign dist_rd_sym_o[1] = dist_sym_even | DistSymW'(1);

  always_comb begin
    s1_d         = '0;
    s1_d.is_dist = issue_dist;
    s1_d.pair    = PairAddrW'(pair_q);
    for (int i = 0; i < 2; i++) begin
      if (issue_dist) begin
        s1_d.extra[i]  = 5'(dist_extra_bits(DistSymW'(sym_even) + DistSymW'(i)));
        s1_d.in_seq[i] = ({1'b0, sym_even} + 10'(i)) < 10'(dist_count_i);
      end else begin
        s1_d.extra[i]  = 5'(ll_extra_bits(sym_even + LitLenSymW'(i)));
        s1_d.in_seq[i] = ({1'b0, sym_even} + 10'(i)) < 10'(ll_count_i);
      end
    end
  end

  // Take the lengths in stage 1, where the registered lookups deliver them
  assign s1_len = s1_q.is_dist ? dist_rd_len_i : ll_rd_len_i;

  // Assign literal/length codes in symbol order
  always_comb begin
    next_upd = ll_next_q;
    for (int i = 0; i < 2; i++) begin
      code_pair[i] = '0;
      if (s1_len[i] != '0) begin
        code_pair[i].len    = s1_len[i];
        code_pair[i].code   = reverse_code(next_upd[s1_len[i]], s1_len[i]);
        next_upd[s1_len[i]] = next_upd[s1_len[i]] + 1'b1;
      end
    end
  end

  abz_ram_1r1w #(
      .Width($bits(code_t) * 2),
      .Depth(LlPairs)
  ) u_codes (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (s1_valid_q && !s1_q.is_dist),
      .wr_addr_i(LlHalfW'(s1_q.pair)),
      .wr_data_i(code_pair),
      .rd_en_i  (code_rd_en_i),
      .rd_addr_i(LlHalfW'(code_rd_pair_i)),
      .rd_data_o(code_rd_data_o)
  );

  // Run-length code the lengths in sequence order
  always_comb begin
    run_t run;
    run        = run_q;
    slot       = '0;
    slot_count = '0;
    for (int i = 0; i < 3; i++) begin
      logic           take;
      logic           ends;
      logic     [3:0] value;
      logic           tail_valid;
      cl_item_t       tail;
      take       = (i < 2) ? (s1_valid_q && s1_q.in_seq[i]) : flush_q;
      value      = (i < 2) ? s1_len[i] : 4'd0;
      ends       = run.active && (i == 2 || value != run.val);
      tail_valid = 1'b0;
      tail       = '0;
      if (take && run.active && !ends) begin
        run.pend = run.pend + 1'b1;
        if (run.val != 4'd0 && run.pend == 8'd6) begin
          tail_valid = 1'b1;
          tail       = '{sym: ClSymW'(ClRepeatSym), val: ClValW'(3)};
          run.pend   = '0;
        end else if (run.val == 4'd0 && run.pend == 8'd138) begin
          tail_valid = 1'b1;
          tail       = '{sym: ClSymW'(ClZeros11Sym), val: ClValW'(127)};
          run.pend   = '0;
        end
      end else if (take && ends && run.pend != '0) begin
        tail_valid = 1'b1;
        if (run.val != 4'd0 && run.pend >= 8'd3) begin
          tail = '{sym: ClSymW'(ClRepeatSym), val: ClValW'(run.pend - 8'd3)};
        end else if (run.val == 4'd0 && run.pend >= 8'd11) begin
          tail = '{sym: ClSymW'(ClZeros11Sym), val: ClValW'(run.pend - 8'd11)};
        end else if (run.val == 4'd0 && run.pend >= 8'd3) begin
          tail = '{sym: ClSymW'(ClZeros3Sym), val: ClValW'(run.pend - 8'd3)};
        end else begin
          tail = '{sym: ClSymW'(run.val), val: ClValW'(run.pend - 8'd1)};
        end
      end
      if (tail_valid) begin
        if (slot_count < 3'(ItemsPerCycle)) begin
          slot[slot_count[1:0]] = tail;
        end
        slot_count = slot_count + 1'b1;
      end

      // Start a new run, sending a non-zero length at once
      if (take && !(run.active && !ends)) begin
        run.active = (i < 2);
        run.val    = value;
        run.pend   = (value == 4'd0) ? 8'd1 : 8'd0;
        if (i < 2 && value != 4'd0) begin
          if (slot_count < 3'(ItemsPerCycle)) begin
            slot[slot_count[1:0]] = '{sym: ClSymW'(value), val: '0};
          end
          slot_count = slot_count + 1'b1;
        end
      end
    end
    run_d = run;
  end

  // Multiply each count by its coded length
  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      product_q[0] <= MulW'(count_rd[0]) * MulW'(5'(s1_len[0]) + s1_q.extra[0]);
      product_q[1] <= MulW'(count_rd[1]) * MulW'(5'(s1_len[1]) + s1_q.extra[1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q       <= 1'b0;
      pair_q          <= '0;
      s1_valid_q      <= 1'b0;
      s1_q            <= '0;
      s2_valid_q      <= 1'b0;
      s3_valid_q      <= 1'b0;
      pair_bits_q     <= '0;
      flush_q         <= 1'b0;
      finish_q        <= 1'b0;
      drain_q         <= 1'b0;
      body_bits_q     <= '0;
      pairs_written_q <= '0;
      ll_next_q       <= '0;
      run_q           <= '0;
      item_wr_q       <= '0;
      cl_freq_q       <= '0;
      slot_count_q    <= '0;
    end else if (start_i) begin
      running_q       <= 1'b1;
      pair_q          <= '0;
      s1_valid_q      <= 1'b0;
      s2_valid_q      <= 1'b0;
      s3_valid_q      <= 1'b0;
      flush_q         <= 1'b0;
      finish_q        <= 1'b0;
      drain_q         <= 1'b0;
      body_bits_q     <= '0;
      pairs_written_q <= '0;
      ll_next_q       <= ll_first_code_i;
      run_q           <= '0;
      item_wr_q       <= '0;
      cl_freq_q       <= '0;
      slot_count_q    <= '0;
    end else begin
      if (issue) begin
        pair_q <= pair_q + 1'b1;
      end
      s1_valid_q <= issue;
      if (issue) begin
        s1_q <= s1_d;
      end
      s2_valid_q <= s1_valid_q;
      flush_q    <= running_q && !issue && s1_valid_q;
      drain_q    <= flush_q;
      finish_q   <= drain_q;
      if (finish_q) begin
        running_q <= 1'b0;
      end

      if (s1_valid_q && !s1_q.is_dist) begin
        pairs_written_q <= pairs_written_q + 1'b1;
        ll_next_q       <= next_upd;
      end
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        pair_bits_q <= BlockBitsW'(product_q[0]) + BlockBitsW'(product_q[1]);
      end
      if (s3_valid_q) begin
        body_bits_q <= body_bits_q + pair_bits_q;
      end

      run_q        <= run_d;
      slot_count_q <= slot_count;
      item_wr_q    <= item_wr_q + SymBufPtrW'(slot_count_q);
      cl_freq_q    <= cl_freq_d;
    end
  end

  // Count the code-length symbols, a repeated length symbol twice
  always_comb begin
    for (int k = 0; k < NumCodeLen; k++) begin
      logic [2:0] step;
      step = '0;
      for (int j = 0; j < ItemsPerCycle; j++) begin
        if (j < int'(slot_count_q) && slot_q[j].sym == ClSymW'(k)) begin
          step = step + 3'd1 + 3'((k < ClRepeatSym) && slot_q[j].val[0]);
        end
      end
      cl_freq_d[k] = cl_freq_q[k] + CountW'(step);
    end
  end

  // Gather the run-length symbols into rows of four
  always_comb begin
    item_join = '0;
    for (int k = 0; k < HdrItemsPerCycle; k++) begin
      if (k < int'(item_wr_q[HdrItemsShift-1:0])) begin
        item_join[k] = item_row_q[k];
      end
    end
    for (int k = 0; k < ItemsPerCycle; k++) begin
      if (k < int'(slot_count_q)) begin
        item_join[int'(item_wr_q[HdrItemsShift-1:0])+k] = slot_q[k];
      end
    end
  end

  // Write each full row, and the last partial row as the pass finishes
  assign item_row_full = running_q &&
                         (3'(item_wr_q[HdrItemsShift-1:0]) + slot_count_q >= 3'(HdrItemsPerCycle));
  assign item_row_wr = !start_i &&
                       (item_row_full || (finish_q && item_wr_q[HdrItemsShift-1:0] != '0));

  always_ff @(posedge clk_i) begin
    slot_q <= slot;
    if (item_row_full) begin
      item_row_q <= item_join[JoinItems-1:HdrItemsPerCycle];
    end else begin
      item_row_q <= item_join[HdrItemsPerCycle-1:0];
    end
  end

  always_comb begin
    for (int b = 0; b < HdrItemsPerCycle; b++) begin
      item_rd_o[b] = scratch_rd_data[b*$bits(cl_item_t)+:$bits(cl_item_t)];
    end
  end

  assign done_o          = !running_q;
  assign pairs_written_o = pairs_written_q;
  assign item_count_o    = item_wr_q;
  assign cl_freq_o       = cl_freq_q;
  assign body_bits_o     = body_bits_q;

  `ABZ_ASSERT(ItemsPerCycle_A, slot_count <= 3'(ItemsPerCycle))
  `ABZ_ASSERT(ItemsFit_A, item_wr_q <= SymBufPtrW'(SymBufDepth))
  `ABZ_STATIC_ASSERT(RowItemsPower_A, HdrItemsPerCycle == 2 ** $clog2(HdrItemsPerCycle))
  `ABZ_STATIC_ASSERT(
      RowItemsRange_A,
      ItemsPerCycle <= HdrItemsPerCycle && SymBufRows * HdrItemsPerCycle == SymBufDepth)
  `ABZ_ASSERT(FlushOnce_A, flush_q |=> !flush_q)
  `ABZ_ASSERT(StartIdle_A, start_i |-> !running_q)
  `ABZ_ASSERT(
      ScratchOneWrite_A,
      !(freq_wr_i && freq_sym_i[0] && (dist_wr_q || item_row_wr)) && !(dist_wr_q && item_row_wr))
  `ABZ_ASSERT(ScratchOneRead_A, !(issue && item_rd_en_i))
  `ABZ_ASSERT(FlushRowAlone_A, finish_q |-> slot_count_q == '0)

endmodule
