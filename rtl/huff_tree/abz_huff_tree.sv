// Huffman tree builder

module abz_huff_tree
  import abz_pkg::*;
  import abz_huff_tree_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  blk_valid_i,
    output logic                  blk_ready_o,
    input  blk_info_t             blk_i,
    output logic                  hist_rd_en_o,
    output logic      [      8:0] hist_rd_ll_sym_o,
    output logic      [      4:0] hist_rd_dist_sym_o,
    input  logic      [FreqW-1:0] hist_rd_ll_cnt_i,
    input  logic      [FreqW-1:0] hist_rd_dist_cnt_i,
    output logic                  hist_release_o,
    input  logic      [      1:0] cb_full_i,
    output logic                  cb_wr_valid_o,
    output cb_wr_t                cb_wr_o,
    output logic                  cb_done_valid_o,
    output cb_done_t              cb_done_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned EntryW = $clog2(NumLitLen + 1);
  localparam int unsigned DrainDepth = 4;
  localparam logic [DistSymW-1:0] NoDistSym = DistSymW'(31);

  typedef enum logic [3:0] {
    StIdle,
    StRead,
    StBuild,
    StPass,
    StClLoad,
    StClBuild,
    StHeader,
    StFinish
  } state_e;

  typedef struct packed {
    logic [PairW-1:0] pair;
    code_t [1:0]      codes;
  } pair_entry_t;

  state_e                                                  state_q;
  state_e                                                  state_d;
  blk_info_t                                               blk_q;
  logic                                                    bank_q;
  logic                                                    bank_free_q;

  // Histogram read
  logic        [          LitLenSymW-1:0]                  rd_sym_q;
  logic        [                     2:0]                  ret_valid_q;
  logic        [                     2:0][ LitLenSymW-1:0] ret_sym_q;
  logic                                                    ret_valid;
  logic        [               FreqW-1:0]                  ll_cnt_q;
  logic        [               FreqW-1:0]                  dist_cnt_q;
  logic        [          LitLenSymW-1:0]                  ret_sym;
  logic                                                    ret_has_dist;
  logic                                                    ret_last;
  logic        [          LitLenSymW-1:0]                  ll_high_q;
  logic        [            DistSymW-1:0]                  dist_high_q;
  logic                                                    fixed_valid_q;
  logic                                                    fixed_sum_valid_q;
  logic        [          BlockBitsW-1:0]                  fixed_sum_q;
  logic        [                     1:0][      FreqW+4:0] fixed_product_q;
  logic        [          BlockBitsW-1:0]                  fixed_bits_q;

  // Builds
  logic                                                    build_start;
  logic                                                    build_go;
  logic                                                    ll_done;
  logic                                                    dist_done;
  logic                                                    cl_done;
  logic        [                 RankW:0]                  ll_used;
  logic        [                 RankW:0]                  dist_used;
  logic        [                 RankW:0]                  cl_used;
  logic        [           MaxCodeBits:1][MaxCodeBits-1:0] ll_first_code;
  logic        [           MaxCodeBits:1][MaxCodeBits-1:0] dist_first_code;
  logic        [         MaxClCodeBits:1][MaxCodeBits-1:0] cl_first_code;
  logic        [                     1:0][ LitLenSymW-1:0] ll_rd_sym;
  logic        [                     1:0][   CodeLenW-1:0] ll_rd_len;
  logic        [                     1:0][   DistSymW-1:0] dist_rd_sym;
  logic        [                     1:0][   CodeLenW-1:0] dist_rd_len;
  logic        [              ClSymW-1:0]                  cl_rd_sym;
  logic        [            CodeLenW-1:0]                  cl_rd_len;
  logic                                                    cl_start;
  logic                                                    cl_load;
  logic        [              ClSymW-1:0]                  cl_load_sym_q;
  logic                                                    cl_go;
  logic                                                    cl_first_cycle_q;

  // Pass and header
  logic                                                    pass_start;
  logic                                                    pass_done;
  logic        [            LitLenSymW:0]                  ll_count;
  logic        [              DistSymW:0]                  dist_count;
  logic        [               PairW-1:0]                  pairs_written;
  logic        [          SymBufPtrW-1:0]                  item_count;
  logic                                                    item_rd_en;
  logic        [          SymBufRowW-1:0]                  item_rd_row;
  cl_item_t    [    HdrItemsPerCycle-1:0]                  item_rd;
  logic        [          NumCodeLen-1:0][     CountW-1:0] cl_freq;
  logic        [          BlockBitsW-1:0]                  body_bits;
  logic                                                    hdr_start;
  logic                                                    hdr_done;
  logic                                                    word_valid;
  logic        [                     5:0]                  word_addr;
  logic        [            HdrWordW-1:0]                  word;
  logic        [            HdrBitsW-1:0]                  hdr_bits;

  // Distance code walk
  logic                                                    dist_walk_on_q;
  logic        [              DistSymW:0]                  dist_walk_sym_q;
  logic        [            DistSymW-1:0]                  dist_walk_rd_sym;
  logic        [           MaxCodeBits:1][MaxCodeBits-1:0] dist_walk_next_q;
  logic                                                    dist_walk_valid_q;
  logic        [            DistSymW-1:0]                  dist_walk_addr_q;
  code_t                                                   dist_walk_code_q;
  logic        [            CodeLenW-1:0]                  dist_walk_len;
  logic                                                    dist_walk_wr;
  logic                                                    dist_walk_load;
  logic                                                    dist_walk_done;

  // Code table drain
  logic        [               PairW-1:0]                  drain_ptr_q;
  logic        [               PairW-1:0]                  drain_pair_q;
  logic                                                    drain_rd;
  logic                                                    drain_pending_q;
  logic        [            DrainDepth:0]                  drain_space;
  code_t       [                     1:0]                  code_rd_data;
  logic                                                    drain_in_ready;
  logic                                                    drain_out_valid;
  logic                                                    drain_out_pop;
  pair_entry_t                                             drain_out;
  logic        [$clog2(DrainDepth+1)-1:0]                  drain_count;
  logic                                                    drain_half_q;
  logic        [              EntryW-1:0]                  drained_q;
  logic                                                    entry_wr;
  logic                                                    done_pulse;

  // Take a block when idle
  // The reset term keeps ready low while in reset and lets a block in on the first cycle after.
  assign blk_ready_o        = rst_ni && (state_q == StIdle);

  // Read every symbol once, literal/length and distance together
  assign hist_rd_en_o       = (state_q == StRead);
  assign hist_rd_ll_sym_o   = rd_sym_q;
  assign hist_rd_dist_sym_o = (rd_sym_q < LitLenSymW'(NumDist)) ? DistSymW'(rd_sym_q) : NoDistSym;

  assign ret_valid          = ret_valid_q[2];
  assign ret_sym            = ret_sym_q[2];
  assign ret_has_dist       = ret_sym < LitLenSymW'(NumDist);
  assign ret_last           = ret_valid && ret_sym == LitLenSymW'(NumLitLen - 1);

  // Release the bank as the last count arrives, a cycle before it is used
  assign hist_release_o     = ret_valid_q[1] && ret_sym_q[1] == LitLenSymW'(NumLitLen - 1);

  // Sequence the block
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (blk_valid_i) begin
          state_d = StRead;
        end
      end
      StRead: begin
        if (rd_sym_q == LitLenSymW'(NumLitLen - 1)) begin
          state_d = StBuild;
        end
      end
      StBuild: begin
        if (ll_done && dist_done) begin
          state_d = StPass;
        end
      end
      StPass: begin
        if (pass_done) begin
          state_d = StClLoad;
        end
      end
      StClLoad: begin
        if (cl_load_sym_q == ClSymW'(NumCodeLen - 1)) begin
          state_d = StClBuild;
        end
      end
      StClBuild: begin
        if (cl_done && bank_free_q) begin
          state_d = StHeader;
        end
      end
      StHeader: begin
        if (hdr_done && drained_q == EntryW'(NumLitLen) && dist_walk_done) begin
          state_d = StFinish;
        end
      end
      StFinish: state_d = StIdle;
      default:  state_d = StIdle;
    endcase
  end

  assign build_start = (state_q == StIdle) && blk_valid_i;
  assign build_go    = ret_last;
  assign pass_start  = (state_q == StBuild) && (state_d == StPass);
  assign cl_start    = (state_q == StPass) && (state_d == StClLoad);
  assign cl_load     = (state_q == StClLoad);
  assign cl_go       = (state_q == StClBuild) && cl_first_cycle_q;
  assign hdr_start   = (state_q == StClBuild) && (state_d == StHeader);
  assign done_pulse  = (state_q == StFinish);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= StIdle;
      blk_q             <= '0;
      bank_q            <= 1'b0;
      bank_free_q       <= 1'b0;
      rd_sym_q          <= '0;
      ret_valid_q       <= '0;
      ret_sym_q         <= '0;
      ll_high_q         <= '0;
      dist_high_q       <= '0;
      fixed_valid_q     <= 1'b0;
      fixed_sum_valid_q <= 1'b0;
      fixed_sum_q       <= '0;
      fixed_bits_q      <= '0;
      cl_load_sym_q     <= '0;
    end else begin
      state_q <= state_d;
      if (build_start) begin
        blk_q        <= blk_i;
        rd_sym_q     <= '0;
        ll_high_q    <= '0;
        dist_high_q  <= '0;
        fixed_bits_q <= BlockBitsW'(3);
      end
      if (state_q == StRead) begin
        rd_sym_q <= rd_sym_q + 1'b1;
      end
      ret_valid_q <= {ret_valid_q[1:0], hist_rd_en_o};
      ret_sym_q   <= {ret_sym_q[1:0], rd_sym_q};

      // Track the highest symbols in use
      if (ret_valid && ll_cnt_q != '0) begin
        ll_high_q <= ret_sym;
      end
      if (ret_valid && ret_has_dist && dist_cnt_q != '0) begin
        dist_high_q <= DistSymW'(ret_sym);
      end

      // Add up the fixed-code size
      fixed_valid_q     <= ret_valid;
      fixed_sum_valid_q <= fixed_valid_q;
      if (fixed_valid_q) begin
        fixed_sum_q <= BlockBitsW'(fixed_product_q[0]) + BlockBitsW'(fixed_product_q[1]);
      end
      if (fixed_sum_valid_q) begin
        fixed_bits_q <= fixed_bits_q + fixed_sum_q;
      end

      if (cl_start) begin
        cl_load_sym_q <= '0;
      end else if (cl_load) begin
        cl_load_sym_q <= cl_load_sym_q + 1'b1;
      end

      // Hold the bank once its flag is seen clear
      if (done_pulse) begin
        bank_q      <= !bank_q;
        bank_free_q <= 1'b0;
      end else if (state_q != StIdle && !cb_full_i[bank_q]) begin
        bank_free_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cl_first_cycle_q <= 1'b0;
    end else begin
      cl_first_cycle_q <= cl_load && (state_d == StClBuild);
    end
  end

  // Register the counts before the sorters see them
  always_ff @(posedge clk_i) begin
    ll_cnt_q   <= hist_rd_ll_cnt_i;
    dist_cnt_q <= hist_rd_dist_cnt_i;
  end

  always_ff @(posedge clk_i) begin
    fixed_product_q[0] <= (FreqW + 5)'(ll_cnt_q) * (FreqW + 5)'(ll_fixed_len(
        ret_sym
    ) + 4'(ll_extra_bits(
        ret_sym
    )));
    fixed_product_q[1] <= ret_has_dist ? (FreqW + 5)'(dist_cnt_q) *
                          (FreqW + 5)'(5'd5 + 5'(dist_extra_bits(
        DistSymW'(ret_sym)
    ))) : '0;
    if (!ret_valid) begin
      fixed_product_q <= '0;
    end
  end

  abz_huff_build #(
      .Symbols(NumLitLen),
      .Limit  (MaxCodeBits),
      .NumRd  (2)
  ) u_ll_build (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (build_start),
      .load_valid_i (ret_valid),
      .load_sym_i   (ret_sym),
      .load_weight_i(ll_cnt_q),
      .build_i      (build_go),
      .done_o       (ll_done),
      .used_o       (ll_used),
      .first_code_o (ll_first_code),
      .rd_sym_i     (ll_rd_sym),
      .rd_len_o     (ll_rd_len)
  );

  abz_huff_build #(
      .Symbols(NumDist),
      .Limit  (MaxCodeBits),
      .NumRd  (3)
  ) u_dist_build (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (build_start),
      .load_valid_i (ret_valid && ret_has_dist),
      .load_sym_i   (DistSymW'(ret_sym)),
      .load_weight_i(dist_cnt_q),
      .build_i      (build_go),
      .done_o       (dist_done),
      .used_o       (dist_used),
      .first_code_o (dist_first_code),
      .rd_sym_i     ({dist_walk_rd_sym, dist_rd_sym}),
      .rd_len_o     ({dist_walk_len, dist_rd_len})
  );

  assign ll_count   = (ll_high_q < LitLenSymW'(EobSym)) ? (LitLenSymW + 1)'(EobSym + 1)
                                                        : (LitLenSymW + 1)'(ll_high_q) + 1'b1;
  assign dist_count = (DistSymW + 1)'(dist_high_q) + 1'b1;

  abz_huff_pass u_pass (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .freq_wr_i      (ret_valid),
      .freq_sym_i     (ret_sym),
      .freq_ll_i      (ll_cnt_q),
      .freq_dist_i    (dist_cnt_q),
      .start_i        (pass_start),
      .ll_count_i     (ll_count),
      .dist_count_i   (dist_count),
      .done_o         (pass_done),
      .ll_rd_sym_o    (ll_rd_sym),
      .ll_rd_len_i    (ll_rd_len),
      .dist_rd_sym_o  (dist_rd_sym),
      .dist_rd_len_i  (dist_rd_len),
      .ll_first_code_i(ll_first_code),
      .pairs_written_o(pairs_written),
      .code_rd_en_i   (drain_rd),
      .code_rd_pair_i (drain_ptr_q),
      .code_rd_data_o (code_rd_data),
      .item_count_o   (item_count),
      .item_rd_en_i   (item_rd_en),
      .item_rd_row_i  (item_rd_row),
      .item_rd_o      (item_rd),
      .cl_freq_o      (cl_freq),
      .body_bits_o    (body_bits)
  );

  abz_huff_build #(
      .Symbols(NumCodeLen),
      .Limit  (MaxClCodeBits),
      .NumRd  (1)
  ) u_cl_build (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (cl_start),
      .load_valid_i (cl_load),
      .load_sym_i   (cl_load_sym_q),
      .load_weight_i(WeightW'(cl_freq[cl_load_sym_q])),
      .build_i      (cl_go),
      .done_o       (cl_done),
      .used_o       (cl_used),
      .first_code_o (cl_first_code),
      .rd_sym_i     (cl_rd_sym),
      .rd_len_o     (cl_rd_len)
  );

  abz_huff_hdr u_hdr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (hdr_start),
      .cl_rd_sym_o    (cl_rd_sym),
      .cl_rd_len_i    (cl_rd_len),
      .cl_first_code_i(cl_first_code),
      .hlit_i         (5'(ll_count - (LitLenSymW + 1)'(EobSym + 1))),
      .hdist_i        (5'(dist_count - 1'b1)),
      .item_count_i   (item_count),
      .item_rd_en_o   (item_rd_en),
      .item_rd_row_o  (item_rd_row),
      .item_rd_i      (item_rd),
      .word_valid_o   (word_valid),
      .word_addr_o    (word_addr),
      .word_o         (word),
      .done_o         (hdr_done),
      .hdr_bits_o     (hdr_bits)
  );

  // Write the distance codes as soon as their tree is done
  // The distance tree is done long before the literal/length tree, so its 30 entries take bank
  // cycles that the literal/length codes cannot use yet.
  assign dist_walk_wr = dist_walk_valid_q && bank_free_q && !word_valid;
  assign dist_walk_load = dist_walk_on_q && (dist_walk_sym_q != (DistSymW + 1)'(NumDist)) &&
                          (!dist_walk_valid_q || dist_walk_wr);
  assign dist_walk_done = dist_walk_on_q && (dist_walk_sym_q == (DistSymW + 1)'(NumDist)) &&
                          !dist_walk_valid_q;

  // Look up the symbol that the walk will hold next, because the lookup is registered
  // The lookup stops at the last symbol, because the walk ends one past it.
  logic [DistSymW:0] dist_walk_next;

  always_comb begin
    dist_walk_next = dist_walk_sym_q;
    if (build_start) begin
      dist_walk_next = '0;
    end else if (dist_walk_load) begin
      dist_walk_next = dist_walk_sym_q + 1'b1;
    end
    dist_walk_rd_sym = (dist_walk_next < (DistSymW + 1)'(NumDist)) ? DistSymW'(dist_walk_next)
                                                                   : DistSymW'(NumDist - 1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_walk_on_q    <= 1'b0;
      dist_walk_sym_q   <= '0;
      dist_walk_next_q  <= '0;
      dist_walk_valid_q <= 1'b0;
      dist_walk_addr_q  <= '0;
      dist_walk_code_q  <= '0;
    end else if (build_start) begin
      dist_walk_on_q    <= 1'b0;
      dist_walk_sym_q   <= '0;
      dist_walk_valid_q <= 1'b0;
    end else begin
      if (!dist_walk_on_q && dist_done && state_q != StIdle) begin
        dist_walk_on_q   <= 1'b1;
        dist_walk_next_q <= dist_first_code;
      end
      if (dist_walk_load) begin
        dist_walk_valid_q <= 1'b1;
        dist_walk_addr_q  <= DistSymW'(dist_walk_sym_q);
        dist_walk_sym_q   <= dist_walk_sym_q + 1'b1;
        dist_walk_code_q  <= '0;
        if (dist_walk_len != '0) begin
          dist_walk_code_q.len <= dist_walk_len;
          dist_walk_code_q.code <= reverse_code(dist_walk_next_q[dist_walk_len], dist_walk_len);
          dist_walk_next_q[dist_walk_len] <= dist_walk_next_q[dist_walk_len] + 1'b1;
        end
      end else if (dist_walk_wr) begin
        dist_walk_valid_q <= 1'b0;
      end
    end
  end

  // Read code pairs as the pass writes them
  assign drain_space = (DrainDepth + 1)'(DrainDepth) - (DrainDepth + 1)'(drain_count) -
                       (DrainDepth + 1)'(drain_pending_q);
  assign drain_rd    = (state_q == StPass || state_q == StClLoad || state_q == StClBuild ||
                        state_q == StHeader) && (drain_ptr_q < pairs_written) &&
                       (drain_space > '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_ptr_q     <= '0;
      drain_pending_q <= 1'b0;
      drain_half_q    <= 1'b0;
      drained_q       <= '0;
    end else begin
      drain_pending_q <= drain_rd;
      if (pass_start) begin
        drain_ptr_q  <= '0;
        drain_half_q <= 1'b0;
        drained_q    <= '0;
      end else begin
        if (drain_rd) begin
          drain_ptr_q <= drain_ptr_q + 1'b1;
        end
        if (entry_wr) begin
          drain_half_q <= !drain_half_q;
          drained_q    <= drained_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_rd) begin
      drain_pair_q <= drain_ptr_q;
    end
  end

  abz_fifo #(
      .T    (pair_entry_t),
      .Depth(DrainDepth)
  ) u_drain (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (drain_pending_q),
      .in_ready_o (drain_in_ready),
      .in_data_i  ('{pair: drain_pair_q, codes: code_rd_data}),
      .out_valid_o(drain_out_valid),
      .out_ready_i(drain_out_pop),
      .out_data_o (drain_out),
      .count_o    (drain_count)
  );

  // Write header words first, code entries in the free cycles
  assign entry_wr      = drain_out_valid && bank_free_q && !word_valid && !dist_walk_valid_q;
  assign drain_out_pop = entry_wr && drain_half_q;

  always_comb begin
    cb_wr_valid_o = word_valid || dist_walk_wr || entry_wr;
    cb_wr_o       = '0;
    cb_wr_o.bank  = bank_q;
    if (word_valid) begin
      cb_wr_o.kind = CbHeader;
      cb_wr_o.addr = 9'(word_addr);
      cb_wr_o.data = word;
    end else if (dist_walk_valid_q) begin
      cb_wr_o.kind = CbDist;
      cb_wr_o.addr = 9'(dist_walk_addr_q);
      cb_wr_o.data = HdrWordW'(dist_walk_code_q);
    end else begin
      cb_wr_o.kind = CbLitLen;
      cb_wr_o.addr = {drain_out.pair[7:0], drain_half_q};
      cb_wr_o.data = HdrWordW'(drain_out.codes[drain_half_q]);
    end
  end

  // Report the finished bank
  assign cb_done_valid_o      = done_pulse;
  assign cb_done_o.bank       = bank_q;
  assign cb_done_o.blk        = blk_q;
  assign cb_done_o.hdr_bits   = hdr_bits;
  assign cb_done_o.fixed_bits = fixed_bits_q;
  assign cb_done_o.dyn_bits   = BlockBitsW'(3) + BlockBitsW'(hdr_bits) + body_bits;

  // Protocol and invariants
  `ABZ_ASSERT(WriteClearBank_A, cb_wr_valid_o |-> !cb_full_i[cb_wr_o.bank])
  `ABZ_ASSERT(DoneClearBank_A, cb_done_valid_o |-> !cb_full_i[cb_done_o.bank])
  `ABZ_ASSERT(DonePulse_A, cb_done_valid_o |=> !cb_done_valid_o)
  `ABZ_ASSERT(ReadOnlyWhenReading_A, hist_rd_en_o |-> state_q == StRead)
  `ABZ_ASSERT(ReleaseOnce_A, hist_release_o |=> !hist_release_o)
  `ABZ_ASSERT(DrainFits_A, drain_pending_q |-> drain_in_ready)
  `ABZ_ASSERT(ClComplete_A, cl_done && state_q == StClBuild |-> cl_used >= 2)
  `ABZ_ASSERT(LlUsed_A, ll_done && state_q == StBuild |-> ll_used >= 1)
  `ABZ_ASSERT(DistWithinAlphabet_A,
              dist_done && state_q == StBuild |-> dist_used <= (RankW + 1)'(NumDist))
  `ABZ_ASSERT_HANDSHAKE(BlkHold_A, blk_valid_i, blk_ready_o, blk_i)
  `ABZ_ASSERT_KNOWN(WriteKnown_A, cb_wr_valid_o)
  `ABZ_ASSERT(SymbolsInOrder_A, hist_rd_en_o && rd_sym_q != '0 |-> $past(hist_rd_en_o) && $past
                                (rd_sym_q) == rd_sym_q - 1'b1)
  `ABZ_ASSERT(WritesInBlock_A, cb_wr_valid_o |-> state_q != StIdle && state_q != StRead)
  `ABZ_ASSERT(DistEntriesOnce_A, dist_walk_load |-> dist_walk_sym_q < (DistSymW + 1)'(NumDist))
  `ABZ_ASSERT(EntriesOnce_A, entry_wr |-> drained_q < EntryW'(NumLitLen))

  // Scenarios worth seeing
  `ABZ_COVER(BankWait_C, state_q == StClBuild && cl_done && !bank_free_q)
  `ABZ_COVER(HeaderBeatsEntry_C, word_valid && drain_out_valid && bank_free_q)
  `ABZ_COVER(LoneLitLen_C, ll_done && state_q == StBuild && ll_used == 1)
  `ABZ_COVER(NoDistance_C, dist_done && state_q == StBuild && dist_used == 0)

endmodule
