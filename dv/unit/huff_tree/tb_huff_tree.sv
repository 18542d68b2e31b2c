// Huffman tree builder unit testbench

module tb_huff_tree;

  import abz_pkg::*;
  import abz_model_pkg::*;

  localparam int unsigned WatchdogCycles = 300_000;
  localparam int unsigned FullAlphabetLimit = 1500;
  localparam int unsigned FullAlphabetBudget = 1100;
  localparam int unsigned NumRandomCases = 60;

  // Code-length lengths of a histogram whose code-length tree is deeper than 7 levels
  localparam string ClDeepLengths = {
    "7b7b7b7b7b7b7b7b7b7b7b7b7b767b767b767b767b767b767b767b767b7678888888888888888888",
    "8887b76787b76787b76787b76787b76787b7c678bc678bc678bceeee678bce6789999bce6789bcdd",
    "dddddddddde6789aaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaaa",
    "aaaaaaaaaaaaaaaaaaaaaabcde"
  };

  // Counts of a text block whose distance tree once came out one bit short on symbol 14
  localparam int unsigned SoakLl[NumLitLen] = '{
      46, 22, 17, 11, 8, 5, 2, 4, 4, 2, 5, 10, 4, 4, 3, 5, 4, 5, 6, 7,
      6, 5, 11, 4, 4, 6, 6, 6, 5, 4, 4, 4, 6, 8, 7, 5, 6, 4, 5, 6,
      4, 6, 5, 8, 9, 6, 5, 5, 4, 3, 3, 5, 4, 3, 5, 11, 5, 5, 5, 5,
      6, 5, 4, 5, 6, 8, 14, 8, 8, 7, 8, 6, 7, 6, 7, 5, 4, 9, 5, 3,
      3, 4, 5, 4, 4, 3, 4, 3, 7, 5, 3, 4, 3, 3, 4, 3, 5, 4, 5, 12,
      4, 5, 6, 6, 7, 6, 7, 6, 5, 5, 12, 9, 7, 7, 6, 8, 6, 5, 6, 6,
      6, 13, 7, 7, 7, 6, 5, 8, 6, 6, 7, 4, 6, 3, 4, 5, 3, 5, 5, 6,
      6, 7, 7, 9, 8, 7, 6, 6, 5, 4, 5, 6, 7, 9, 6, 7, 7, 8, 7, 8,
      6, 8, 7, 7, 6, 7, 5, 5, 6, 5, 7, 7, 6, 3, 2, 2, 3, 3, 5, 4,
      4, 5, 7, 5, 6, 7, 5, 8, 8, 5, 6, 6, 5, 5, 6, 4, 5, 3, 4, 3,
      4, 3, 3, 2, 2, 1, 2, 2, 2, 3, 1, 2, 2, 1, 1, 2, 1, 2, 1, 1,
      3, 1, 1, 4, 1, 1, 1, 2, 2, 1, 3, 2, 1, 2, 1, 3, 3, 1, 2, 2,
      1, 2, 4, 1, 2, 1, 1, 2, 2, 1, 1, 2, 1, 3, 2, 2, 1, 0, 8, 2,
      4, 0, 1, 2, 1, 6, 3, 3, 2, 6, 6, 7, 6, 13, 10, 11, 11, 18, 23, 18,
      16, 31, 24, 2, 0, 0
  };
  localparam int unsigned SoakDist[NumDist] = '{
      0, 0, 0, 0, 1, 1, 3, 4, 7, 6, 16, 13, 25, 19, 39, 16, 16, 5, 7, 5,
      11, 6, 13, 2, 3, 4, 7, 5, 0, 0
  };

  typedef struct {
    string       name;
    int unsigned ll[NumLitLen];
    int unsigned dists[NumDist];
    int unsigned hold;
    bit          full_alphabet;
    blk_info_t   info;
  } tree_case_t;

  logic                  clk_i;
  logic                  rst_ni;
  logic                  blk_valid;
  logic                  blk_ready;
  blk_info_t             blk;
  logic                  hist_rd_en;
  logic      [      8:0] hist_rd_ll_sym;
  logic      [      4:0] hist_rd_dist_sym;
  logic      [FreqW-1:0] hist_rd_ll_cnt;
  logic      [FreqW-1:0] hist_rd_dist_cnt;
  logic                  hist_release;
  logic      [      1:0] cb_full;
  logic                  cb_wr_valid;
  cb_wr_t                cb_wr;
  logic                  cb_done_valid;
  cb_done_t              cb_done;

  abz_huff_tree u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .blk_valid_i       (blk_valid),
      .blk_ready_o       (blk_ready),
      .blk_i             (blk),
      .hist_rd_en_o      (hist_rd_en),
      .hist_rd_ll_sym_o  (hist_rd_ll_sym),
      .hist_rd_dist_sym_o(hist_rd_dist_sym),
      .hist_rd_ll_cnt_i  (hist_rd_ll_cnt),
      .hist_rd_dist_cnt_i(hist_rd_dist_cnt),
      .hist_release_o    (hist_release),
      .cb_full_i         (cb_full),
      .cb_wr_valid_o     (cb_wr_valid),
      .cb_wr_o           (cb_wr),
      .cb_done_valid_o   (cb_done_valid),
      .cb_done_o         (cb_done)
  );

  // Start the clock after reset is asserted, so the design never sees a clock edge before it
  initial begin
    clk_i = 1'b0;
    #2;
    forever #1 clk_i = !clk_i;
  end

  int unsigned               cycle;
  int unsigned               errors;
  tree_case_t                cases          [        $];
  tree_case_t                pending        [        $];
  bit                        reading;
  int unsigned               next_read;
  bit                        released;
  int unsigned               start_cycle;
  int unsigned               blocks_done;
  int unsigned               total_blocks;
  int unsigned               expected_bank;
  abz_tree_model             model;
  int unsigned               ll_model       [      286];
  int unsigned               dist_model     [       30];

  // Fake token buffer state
  int unsigned               hist_ll_q      [NumLitLen];
  int unsigned               hist_dist_q    [  NumDist];
  logic          [ 1:0]      ret_valid_q;
  logic          [ 1:0][8:0] ret_ll_sym_q;
  logic          [ 1:0][4:0] ret_dist_sym_q;

  // Fake code bank state
  code_t                     bank_ll        [        2] [NumLitLen];
  code_t                     bank_dist      [        2] [  NumDist];
  logic          [63:0]      bank_hdr       [        2] [       64];
  int unsigned               wr_ll          [        2] [NumLitLen];
  int unsigned               wr_dist        [        2] [  NumDist];
  int unsigned               wr_hdr         [        2] [       64];
  int unsigned               release_at     [        2];
  int unsigned               hold_cycles    [        2];

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  always @(posedge clk_i) cycle <= cycle + 1;

  // Answer histogram reads two cycles later, clearing on read
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      ret_valid_q <= '0;
    end else begin
      ret_valid_q      <= {ret_valid_q[0], hist_rd_en};
      ret_ll_sym_q     <= {ret_ll_sym_q[0], hist_rd_ll_sym};
      ret_dist_sym_q   <= {ret_dist_sym_q[0], hist_rd_dist_sym};
      hist_rd_ll_cnt   <= 'x;
      hist_rd_dist_cnt <= 'x;
      if (ret_valid_q[0]) begin
        hist_rd_ll_cnt <= FreqW'(hist_ll_q[ret_ll_sym_q[0]]);
        hist_ll_q[ret_ll_sym_q[0]] = 0;
        if (ret_dist_sym_q[0] < NumDist) begin
          hist_rd_dist_cnt <= FreqW'(hist_dist_q[ret_dist_sym_q[0]]);
          hist_dist_q[ret_dist_sym_q[0]] = 0;
        end
      end
      if (hist_rd_en) begin
        if (!reading) begin
          fail("histogram read outside a block");
        end else begin
          if (hist_rd_ll_sym != 9'(next_read)) begin
            fail($sformatf("literal/length read %0d, expected %0d", hist_rd_ll_sym, next_read));
          end
          if (next_read < NumDist && hist_rd_dist_sym != 5'(next_read)) begin
            fail($sformatf("distance read %0d, expected %0d", hist_rd_dist_sym, next_read));
          end
          if (next_read >= NumDist && hist_rd_dist_sym != 5'd31) begin
            fail($sformatf("distance symbol %0d on strobe %0d", hist_rd_dist_sym, next_read));
          end
          next_read++;
          if (next_read == NumLitLen) begin
            reading = 1'b0;
          end
        end
      end
      if (hist_release) begin
        if (released || reading || next_read != NumLitLen) begin
          fail("histogram released early or twice");
        end
        released = 1'b1;
      end
    end
  end

  // Count the special paths the cases must reach
  // The state numbers follow the enum order in the design, because Verilator cannot reference
  // enum items through a hierarchical path.
  localparam int BuildExcess = 5;
  localparam int BuildLimit = 6;
  localparam int TreeClBuild = 5;

  int unsigned ll_limited;
  int unsigned dist_limited;
  int unsigned cl_limited;
  int unsigned bulk_moves;
  int unsigned split_moves;
  int unsigned bank_waits;
  int unsigned rank_backlog;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (int'(u_dut.u_ll_build.state_q) == BuildExcess &&
          u_dut.u_ll_build.u_replay.excess_d != 0) begin
        ll_limited++;
      end
      if (int'(u_dut.u_dist_build.state_q) == BuildExcess &&
          u_dut.u_dist_build.u_replay.excess_d != 0) begin
        dist_limited++;
      end
      if (int'(u_dut.u_cl_build.state_q) == BuildExcess &&
          u_dut.u_cl_build.u_replay.excess_d != 0) begin
        cl_limited++;
      end
      if (int'(u_dut.u_ll_build.state_q) == BuildLimit &&
          !u_dut.u_ll_build.u_replay.limit_apply_q && u_dut.u_ll_build.u_replay.excess_q != 0) begin
        if (u_dut.u_ll_build.u_replay.bl_count_q[14] != 0) bulk_moves++;
        else split_moves++;
      end
      if (int'(u_dut.u_cl_build.state_q) == BuildLimit &&
          !u_dut.u_cl_build.u_replay.limit_apply_q && u_dut.u_cl_build.u_replay.excess_q != 0) begin
        if (u_dut.u_cl_build.u_replay.bl_count_q[6] != 0) bulk_moves++;
        else split_moves++;
      end
      if (int'(u_dut.state_q) == TreeClBuild && u_dut.cl_done && !u_dut.bank_free_q) begin
        bank_waits++;
      end
      if (int'(u_dut.u_ll_build.u_rank.next_rank_q) + int'(u_dut.u_ll_build.sort_pop) -
          int'(u_dut.u_ll_build.u_rank.copy_next_q) - int'(u_dut.u_ll_build.u_rank.copy_rd) >
          rank_backlog) begin
        rank_backlog = int'(u_dut.u_ll_build.u_rank.next_rank_q) +
                       int'(u_dut.u_ll_build.sort_pop) -
                       int'(u_dut.u_ll_build.u_rank.copy_next_q) -
                       int'(u_dut.u_ll_build.u_rank.copy_rd);
      end
    end
  end

  // Hand one block over and wait until its bank is finished
  task automatic drive(tree_case_t c, bit at_once);
    if (!at_once) begin
      repeat ($urandom_range(0, 3)) @(posedge clk_i);
    end
    blk_valid <= 1'b1;
    c.info             = '0;
    c.info.tag         = tag_t'(blocks_done);
    c.info.hist_bank   = 1'($urandom_range(0, 1));
    c.info.final_block = cases.size() == 0;
    c.info.err         = ($urandom_range(0, 9) == 0) ? ErrEccUncorr : ErrNone;
    c.info.framing     = framing_e'($urandom_range(0, 2));
    c.info.raw_len     = 17'($urandom_range(1, 65536));
    c.info.tokens      = 15'($urandom_range(1, 16384));
    blk <= c.info;
    forever begin
      @(negedge clk_i);
      if (blk_ready && rst_ni) break;
    end
    @(posedge clk_i);
    blk_valid <= 1'b0;
    if (reading) begin
      fail("block taken while the previous histogram is unread");
    end
    foreach (c.ll[s]) hist_ll_q[s] = c.ll[s];
    foreach (c.dists[d]) hist_dist_q[d] = c.dists[d];
    reading     = 1'b1;
    released    = 1'b0;
    next_read   = 0;
    start_cycle = cycle;
    pending.push_back(c);
    $display("[%0d] block %0d: %s", cycle, blocks_done, c.name);
    wait (pending.size() == 0);
  endtask

  // Forget the block in flight when the design is reset
  task automatic clear_state();
    pending.delete();
    reading       = 1'b0;
    released      = 1'b0;
    expected_bank = 0;
    for (int b = 0; b < 2; b++) begin
      for (int s = 0; s < NumLitLen; s++) wr_ll[b][s] = 0;
      for (int d = 0; d < NumDist; d++) wr_dist[b][d] = 0;
      for (int w = 0; w < 64; w++) wr_hdr[b][w] = 0;
    end
  endtask

  // Record bank writes
  always @(posedge clk_i) begin
    if (rst_ni && cb_wr_valid) begin
      if (cb_full[cb_wr.bank]) begin
        fail($sformatf("write to full bank %0d", cb_wr.bank));
      end
      if (cb_wr.bank != expected_bank[0]) begin
        fail($sformatf("write to bank %0d, expected %0d", cb_wr.bank, expected_bank[0]));
      end
      unique case (cb_wr.kind)
        CbLitLen: begin
          if (cb_wr.addr >= NumLitLen) begin
            fail($sformatf("literal/length entry %0d", cb_wr.addr));
          end else begin
            bank_ll[cb_wr.bank][cb_wr.addr] = code_t'(cb_wr.data[18:0]);
            wr_ll[cb_wr.bank][cb_wr.addr]++;
            if (cb_wr.data[63:19] != '0) fail("code entry with upper bits set");
          end
        end
        CbDist: begin
          if (cb_wr.addr >= NumDist) begin
            fail($sformatf("distance entry %0d", cb_wr.addr));
          end else begin
            bank_dist[cb_wr.bank][cb_wr.addr] = code_t'(cb_wr.data[18:0]);
            wr_dist[cb_wr.bank][cb_wr.addr]++;
            if (cb_wr.data[63:19] != '0) fail("code entry with upper bits set");
          end
        end
        CbHeader: begin
          if (cb_wr.addr >= 64) begin
            fail($sformatf("header word %0d", cb_wr.addr));
          end else begin
            bank_hdr[cb_wr.bank][cb_wr.addr] = cb_wr.data;
            wr_hdr[cb_wr.bank][cb_wr.addr]++;
          end
        end
        default: fail("unknown bank write kind");
      endcase
    end
  end

  // Take each finished bank, check it, and hold it full for a while
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cb_full <= '0;
      release_at[0] = 0;
      release_at[1] = 0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (cb_full[b] && cycle >= release_at[b]) begin
          cb_full[b] <= 1'b0;
        end
      end
      if (cb_done_valid) begin
        tree_case_t  c;
        int unsigned took;
        if (pending.size() == 0) begin
          fail("bank finished with no block outstanding");
        end else begin
          c    = pending.pop_front();
          took = cycle - start_cycle;
          if (cb_done.bank != expected_bank[0]) begin
            fail($sformatf("finished bank %0d, expected %0d", cb_done.bank, expected_bank[0]));
          end
          if (!released) begin
            fail("bank finished before the histogram was released");
          end
          check_block(c, cb_done);
          if (c.full_alphabet) begin
            $display("[%0d]   full alphabet took %0d cycles (limit %0d, design budget %0d)", cycle,
                     took, FullAlphabetLimit, FullAlphabetBudget);
            if (took > FullAlphabetLimit) begin
              fail($sformatf("full alphabet took %0d cycles", took));
            end
          end else begin
            $display("[%0d]   done in %0d cycles", cycle, took);
          end
          blocks_done++;
          expected_bank++;
          cb_full[cb_done.bank] <= 1'b1;
          release_at[cb_done.bank] = cycle + 1 + c.hold;
          for (int s = 0; s < NumLitLen; s++) wr_ll[cb_done.bank][s] = 0;
          for (int d = 0; d < NumDist; d++) wr_dist[cb_done.bank][d] = 0;
          for (int w = 0; w < 64; w++) wr_hdr[cb_done.bank][w] = 0;
        end
      end
    end
  end

  // Canonical codes from lengths, bit-reversed as stored
  function automatic void canonical(input int unsigned len[], output int unsigned code[]);
    int unsigned count [16];
    int unsigned next  [16];
    int unsigned value;
    code = new[len.size()];
    foreach (count[i]) count[i] = 0;
    foreach (len[i]) if (len[i] != 0) count[len[i]]++;
    value   = 0;
    next[0] = 0;
    for (int b = 1; b < 16; b++) begin
      value   = (value + ((b > 1) ? count[b-1] : 0)) << 1;
      next[b] = value;
    end
    foreach (len[i]) begin
      code[i] = 0;
      if (len[i] != 0) begin
        for (int k = 0; k < int'(len[i]); k++) begin
          code[i][k] = next[len[i]][len[i]-1-k];
        end
        next[len[i]]++;
      end
    end
  endfunction

  // Kraft sum, limit and canonical form of one stored tab
  function automatic void check_table(string name, code_t tab[], int unsigned limit);
    int unsigned     len   [];
    int unsigned     code  [];
    longint unsigned kraft;
    int unsigned     used;
    len   = new[tab.size()];
    kraft = 0;
    used  = 0;
    foreach (tab[i]) begin
      len[i] = tab[i].len;
      if (len[i] > limit) fail($sformatf("%s symbol %0d length %0d", name, i, len[i]));
      if (len[i] != 0) begin
        used++;
        kraft += longint'(1) << (15 - len[i]);
      end
    end
    if (used >= 2 && kraft != (longint'(1) << 15)) begin
      fail($sformatf("%s Kraft sum %0d/32768 with %0d symbols", name, kraft, used));
    end
    if (used == 1 && kraft != (longint'(1) << 14)) begin
      fail($sformatf("%s lone symbol is not 1 bit", name));
    end
    canonical(len, code);
    foreach (tab[i]) begin
      if (int'(tab[i].code) != int'(code[i])) begin
        fail($sformatf("%s symbol %0d code %h, canonical %h", name, i, tab[i].code, code[i]));
      end
    end
  endfunction

  // Read the stored header back into lengths
  function automatic void decode_header(bit hdr[$], output int unsigned ll_len[NumLitLen],
                                        output int unsigned dist_len[NumDist]);
    int unsigned pos;
    int unsigned hlit;
    int unsigned hdist;
    int unsigned hclen;
    int unsigned cl_len[];
    int unsigned cl_code[];
    int unsigned seq[$];
    int unsigned order[19] = '{16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15};
    longint unsigned kraft;
    pos    = 0;
    hlit   = take(hdr, pos, 5) + 257;
    hdist  = take(hdr, pos, 5) + 1;
    hclen  = take(hdr, pos, 4) + 4;
    cl_len = new[19];
    foreach (cl_len[i]) cl_len[i] = 0;
    for (int i = 0; i < int'(hclen); i++) cl_len[order[i]] = take(hdr, pos, 3);
    kraft = 0;
    foreach (cl_len[i]) if (cl_len[i] != 0) kraft += longint'(1) << (7 - cl_len[i]);
    if (kraft != 128) fail($sformatf("code-length code Kraft sum %0d/128", kraft));
    canonical(cl_len, cl_code);
    while (seq.size() < hlit + hdist && pos < hdr.size()) begin
      int sym;
      sym = -1;
      for (int l = 1; l <= 7 && sym < 0; l++) begin
        foreach (cl_len[s]) begin
          if (cl_len[s] == l && sym < 0) begin
            bit match;
            match = 1'b1;
            for (int k = 0; k < l; k++) begin
              if (pos + k >= hdr.size() || hdr[pos+k] != cl_code[s][k]) match = 1'b0;
            end
            if (match) begin
              sym = s;
              pos += l;
            end
          end
        end
      end
      if (sym < 0) begin
        fail("header symbol does not decode");
        break;
      end
      if (sym < 16) begin
        seq.push_back(sym);
      end else if (sym == 16) begin
        int unsigned n = take(hdr, pos, 2) + 3;
        if (seq.size() == 0) fail("repeat with no previous length");
        else repeat (n) seq.push_back(seq[$]);
      end else if (sym == 17) begin
        repeat (take(hdr, pos, 3) + 3) seq.push_back(0);
      end else begin
        repeat (take(hdr, pos, 7) + 11) seq.push_back(0);
      end
    end
    if (seq.size() != hlit + hdist)
      fail($sformatf("header codes %0d lengths, expected %0d", seq.size(), hlit + hdist));
    if (pos != hdr.size()) fail($sformatf("header decode used %0d of %0d bits", pos, hdr.size()));
    foreach (ll_len[i]) ll_len[i] = (i < hlit && i < seq.size()) ? seq[i] : 0;
    foreach (dist_len[i]) dist_len[i] = (i < hdist && hlit + i < seq.size()) ? seq[hlit+i] : 0;
  endfunction

  function automatic int unsigned take(bit hdr[$], inout int unsigned pos, input int unsigned n);
    int unsigned value = 0;
    for (int k = 0; k < int'(n); k++) begin
      if (pos < hdr.size()) value[k] = hdr[pos];
      pos++;
    end
    return value;
  endfunction

  function automatic int unsigned ll_extra(int unsigned s);
    if (s < 265 || s == 285) return 0;
    return (s - 261) / 4;
  endfunction

  function automatic int unsigned dist_extra(int unsigned d);
    return (d < 4) ? 0 : d / 2 - 1;
  endfunction

  function automatic int unsigned ll_fixed(int unsigned s);
    if (s < 144) return 8;
    if (s < 256) return 9;
    if (s < 280) return 7;
    return 8;
  endfunction

  // Compare one finished bank with the model and with the rules
  function automatic void check_block(tree_case_t c, cb_done_t done);
    bit              hdr_model  [        $];
    bit              hdr_dut    [        $];
    int unsigned     ll_dec     [NumLitLen];
    int unsigned     dist_dec   [  NumDist];
    code_t           ll_tab     [       ];
    code_t           dist_tab   [       ];
    int unsigned     words;
    longint unsigned fixed_bits;
    longint unsigned dyn_bits;
    int unsigned     mismatches;
    int              b;
    b = done.bank;

    // Every entry once
    foreach (wr_ll[b][s])
    if (wr_ll[b][s] != 1)
      fail($sformatf("literal/length entry %0d written %0d times", s, wr_ll[b][s]));
    foreach (wr_dist[b][d])
    if (wr_dist[b][d] != 1)
      fail($sformatf("distance entry %0d written %0d times", d, wr_dist[b][d]));
    words = (done.hdr_bits + 63) / 64;
    for (int w = 0; w < 64; w++) begin
      if (wr_hdr[b][w] != ((w < int'(words)) ? 1 : 0)) begin
        fail($sformatf("header word %0d written %0d times (%0d words)", w, wr_hdr[b][w], words));
      end
    end
    if (done.blk != c.info) fail("block info not passed through");

    // Stored header bits
    for (int i = 0; i < int'(words) * 64; i++) begin
      if (i < int'(done.hdr_bits)) hdr_dut.push_back(bank_hdr[b][i/64][i%64]);
      else if (bank_hdr[b][i/64][i%64]) fail($sformatf("header bit %0d set past the end", i));
    end

    // Rules checked on the stored tables
    ll_tab   = new[NumLitLen];
    dist_tab = new[NumDist];
    foreach (ll_tab[s]) ll_tab[s] = bank_ll[b][s];
    foreach (dist_tab[d]) dist_tab[d] = bank_dist[b][d];
    check_table("literal/length", ll_tab, 15);
    check_table("distance", dist_tab, 15);
    foreach (c.ll[s])
    if ((c.ll[s] != 0) != (ll_tab[s].len != 0)) fail($sformatf("literal/length symbol %0d use", s));
    foreach (c.dists[d])
    if ((c.dists[d] != 0) != (dist_tab[d].len != 0)) fail($sformatf("distance symbol %0d use", d));
    decode_header(hdr_dut, ll_dec, dist_dec);
    foreach (ll_dec[s])
    if (ll_dec[s] != ll_tab[s].len)
      fail($sformatf(
           "header gives literal/length %0d length %0d, tab %0d", s, ll_dec[s], ll_tab[s].len));
    foreach (dist_dec[d])
    if (dist_dec[d] != dist_tab[d].len)
      fail($sformatf(
           "header gives distance %0d length %0d, tab %0d", d, dist_dec[d], dist_tab[d].len));

    // Exact sizes
    fixed_bits = 3;
    dyn_bits   = 3 + done.hdr_bits;
    foreach (c.ll[s]) begin
      fixed_bits += longint'(c.ll[s]) * (ll_fixed(s) + ll_extra(s));
      dyn_bits += longint'(c.ll[s]) * (ll_tab[s].len + ll_extra(s));
    end
    foreach (c.dists[d]) begin
      fixed_bits += longint'(c.dists[d]) * (5 + dist_extra(d));
      dyn_bits += longint'(c.dists[d]) * (dist_tab[d].len + dist_extra(d));
    end
    if (done.fixed_bits != BlockBitsW'(fixed_bits))
      fail($sformatf("fixed_bits %0d, expected %0d", done.fixed_bits, fixed_bits));
    if (done.dyn_bits != BlockBitsW'(dyn_bits))
      fail($sformatf("dyn_bits %0d, expected %0d", done.dyn_bits, dyn_bits));

    // Reference model
    model.header(c.ll, c.dists, hdr_model, ll_model, dist_model);
    mismatches = 0;
    foreach (ll_model[s]) begin
      if (ll_model[s] != ll_tab[s].len) begin
        if (mismatches < 8)
          fail($sformatf("literal/length %0d length %0d, model %0d", s, ll_tab[s].len, ll_model[s]
               ));
        mismatches++;
      end
    end
    foreach (dist_model[d]) begin
      if (dist_model[d] != dist_tab[d].len) begin
        if (mismatches < 8)
          fail($sformatf("distance %0d length %0d, model %0d", d, dist_tab[d].len, dist_model[d]));
        mismatches++;
      end
    end
    if (hdr_model.size() != done.hdr_bits) begin
      fail($sformatf("hdr_bits %0d, model %0d", done.hdr_bits, hdr_model.size()));
    end else begin
      foreach (hdr_model[i]) begin
        if (hdr_model[i] != hdr_dut[i]) begin
          fail($sformatf("header bit %0d differs from the model", i));
          break;
        end
      end
    end

    // Whole bank as the model gives it
    model.block(c.ll, c.dists);
    foreach (model.ll_entry[s]) begin
      if (model.ll_entry[s] != ll_tab[s]) begin
        fail($sformatf("literal/length %0d entry %h, model %h", s, ll_tab[s], model.ll_entry[s]));
        break;
      end
    end
    foreach (model.dist_entry[d]) begin
      if (model.dist_entry[d] != dist_tab[d]) begin
        fail($sformatf("distance %0d entry %h, model %h", d, dist_tab[d], model.dist_entry[d]));
        break;
      end
    end
    if (model.hdr_words.size() != words) begin
      fail($sformatf("%0d header words, model %0d", words, model.hdr_words.size()));
    end else begin
      foreach (model.hdr_words[w]) begin
        if (model.hdr_words[w] != bank_hdr[b][w]) begin
          fail($sformatf("header word %0d %h, model %h", w, bank_hdr[b][w], model.hdr_words[w]));
        end
      end
    end
    if (done.fixed_bits != BlockBitsW'(model.fixed_bits) ||
        done.dyn_bits != BlockBitsW'(model.dyn_bits)) begin
      fail($sformatf(
           "sizes %0d/%0d, model %0d/%0d",
           done.fixed_bits,
           done.dyn_bits,
           model.fixed_bits,
           model.dyn_bits
           ));
    end
    $display("[%0d]   checked: hdr_bits %0d fixed_bits %0d dyn_bits %0d", cycle, done.hdr_bits,
             done.fixed_bits, done.dyn_bits);
  endfunction

  // Case builders
  function automatic tree_case_t blank(string name);
    tree_case_t c;
    c.name = name;
    foreach (c.ll[s]) c.ll[s] = 0;
    foreach (c.dists[d]) c.dists[d] = 0;
    c.ll[EobSym]    = 1;
    c.hold          = $urandom_range(0, 40);
    c.full_alphabet = 1'b0;
    return c;
  endfunction

  function automatic int unsigned skewed_count(int unsigned shape);
    unique case (shape)
      0: return $urandom_range(1, 4);
      1: return $urandom_range(1, 300);
      2: return 1 << $urandom_range(0, 12);
      default: return $urandom_range(1, 3000);
    endcase
  endfunction

  // Keep totals within what one block can count
  function automatic void fit(ref tree_case_t c);
    longint unsigned total;
    forever begin
      total = 0;
      foreach (c.ll[s]) total += c.ll[s];
      if (total <= 65537) break;
      foreach (c.ll[s]) if (c.ll[s] > 1) c.ll[s] = c.ll[s] / 2;
    end
    forever begin
      total = 0;
      foreach (c.dists[d]) total += c.dists[d];
      if (total <= 16384) break;
      foreach (c.dists[d]) if (c.dists[d] > 1) c.dists[d] = c.dists[d] / 2;
    end
  endfunction

  function automatic tree_case_t random_case(int unsigned index);
    tree_case_t  c;
    int unsigned ll_density;
    int unsigned dist_density;
    int unsigned shape;
    c            = blank($sformatf("random %0d", index));
    ll_density   = $urandom_range(0, 100);
    dist_density = $urandom_range(0, 100);
    shape        = $urandom_range(0, 3);
    foreach (c.ll[s]) begin
      if (s != EobSym && $urandom_range(0, 99) < ll_density) c.ll[s] = skewed_count(shape);
    end
    foreach (c.dists[d]) begin
      if ($urandom_range(0, 99) < dist_density) c.dists[d] = skewed_count(shape);
    end
    fit(c);
    return c;
  endfunction

  // Every literal/length symbol used, most once and eight on a Fibonacci chain 60 x F(5..12),
  // which puts the single-count symbols at depth 17. The distance counts follow F(1..17).
  function automatic tree_case_t fibonacci_case();
    tree_case_t  c;
    int unsigned a;
    int unsigned b;
    int unsigned t;
    c = blank("Fibonacci-like, all 286 literal/length and 30 distance symbols");
    foreach (c.ll[s]) c.ll[s] = 1;
    a = 5;
    b = 8;
    for (int i = 0; i < 8; i++) begin
      c.ll[32+29*i] = 60 * a;
      t             = a + b;
      a             = b;
      b             = t;
    end
    a = 1;
    b = 1;
    for (int d = 0; d < NumDist; d++) begin
      c.dists[d] = (d < 17) ? a : 600;
      t          = a + b;
      a          = b;
      b          = t;
    end
    c.full_alphabet = 1'b1;
    return c;
  endfunction

  function automatic tree_case_t cl_deep_case();
    tree_case_t c;
    c = blank("code-length tree needs the 7-bit limit");
    for (int s = 0; s <= EobSym; s++) begin
      string       digit;
      int unsigned len;
      digit   = ClDeepLengths.substr(s, s);
      len     = digit.atohex();
      c.ll[s] = 1 << (15 - len);
    end
    return c;
  endfunction

  function automatic tree_case_t full_random_case();
    tree_case_t c;
    c = blank("full alphabet, random counts");
    foreach (c.ll[s]) if (s != EobSym) c.ll[s] = $urandom_range(1, 200);
    foreach (c.dists[d]) c.dists[d] = $urandom_range(1, 400);
    fit(c);
    c.full_alphabet = 1'b1;
    return c;
  endfunction

  function automatic tree_case_t soak_case();
    tree_case_t c;
    c = blank("text block of the top-level soak, distance 14 used 39 times");
    foreach (c.ll[s]) c.ll[s] = SoakLl[s];
    foreach (c.dists[d]) c.dists[d] = SoakDist[d];
    return c;
  endfunction

  // Every symbol once, so the first half of the merge takes two leaves a step and the most ranks
  // wait for their copy
  function automatic tree_case_t flat_case();
    tree_case_t c;
    c.name = "every symbol once";
    foreach (c.ll[s]) c.ll[s] = 1;
    foreach (c.dists[d]) c.dists[d] = 1;
    c.hold          = 0;
    c.full_alphabet = 1'b1;
    c.info          = '0;
    return c;
  endfunction

  initial begin
    tree_case_t c;
    model  = new();
    cycle  = 0;
    errors = 0;
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    blk_valid     = 1'b0;
    blk           = '0;
    reading       = 1'b0;
    blocks_done   = 0;
    expected_bank = 0;

    // Directed cases
    cases.push_back(blank("end-of-block only, no distance code"));
    c        = blank("one literal and end-of-block, no distance code");
    c.ll[65] = 300;
    cases.push_back(c);
    c = blank("literals and one distance code");
    for (int s = 0; s < 40; s++) c.ll[s*3] = s + 1;
    c.ll[260]   = 7;
    c.dists[12] = 7;
    cases.push_back(c);
    c           = blank("one distance code, distance 29");
    c.ll[285]   = 5;
    c.ll[97]    = 9;
    c.dists[29] = 5;
    cases.push_back(c);
    c          = blank("two distance codes");
    c.ll[258]  = 3;
    c.ll[0]    = 3;
    c.dists[0] = 2;
    c.dists[1] = 1;
    cases.push_back(c);
    cases.push_back(fibonacci_case());
    cases.push_back(cl_deep_case());
    cases.push_back(full_random_case());

    // Back-to-back blocks while the encoder holds each bank full
    for (int i = 0; i < 4; i++) begin
      c      = random_case(100 + i);
      c.name = $sformatf("back-to-back %0d, bank held full", i);
      c.hold = 2500;
      cases.push_back(c);
    end

    // Random histograms
    for (int i = 0; i < NumRandomCases; i++) begin
      c = random_case(i);
      if (i % 7 == 3) c.hold = $urandom_range(500, 3000);
      cases.push_back(c);
    end

    total_blocks = cases.size();
    repeat (5) @(posedge clk_i);
    rst_ni = 1'b1;
    $display("[%0d] reset released, %0d blocks queued", cycle, total_blocks);

    fork
      begin
        while (cases.size() != 0) drive(cases.pop_front(), 1'b0);

        // Reset in the middle of a block
        c      = random_case(200);
        c.name = "interrupted by reset";
        fork
          drive(c, 1'b0);
          repeat ($urandom_range(50, 900)) @(posedge clk_i);
        join_any
        disable fork;
        rst_ni    <= 1'b0;
        blk_valid <= 1'b0;
        repeat (3) @(posedge clk_i);
        clear_state();
        $display("[%0d] reset in mid-block", cycle);

        // Offer a block in the first cycle after reset
        c      = random_case(201);
        c.name = "taken in the first cycle after reset";
        blk_valid <= 1'b1;
        rst_ni    <= 1'b1;
        drive(c, 1'b1);
        for (int i = 0; i < 3; i++) begin
          c      = random_case(202 + i);
          c.name = $sformatf("after reset %0d", i);
          drive(c, 1'b0);
        end

        // Run the flat and soak cases last, so every earlier case keeps its random draws
        drive(flat_case(), 1'b0);
        drive(soak_case(), 1'b0);

        // One distance code right after all 30, so 29 ranks of the last block go unused
        drive(flat_case(), 1'b0);
        c           = blank("one distance code after all 30");
        c.ll[65]    = 20;
        c.ll[260]   = 6;
        c.dists[7]  = 6;
        drive(c, 1'b0);
        repeat (20) @(posedge clk_i);
      end
      begin
        repeat (WatchdogCycles) @(posedge clk_i);
        fail("watchdog expired");
      end
    join_any
    disable fork;

    $display("[%0d] limited trees: %0d literal/length, %0d distance, %0d code-length", cycle,
             ll_limited, dist_limited, cl_limited);
    $display("[%0d] limit steps: %0d bulk, %0d split; %0d cycles waiting for a bank", cycle,
             bulk_moves, split_moves, bank_waits);
    if (ll_limited == 0 || dist_limited == 0 || cl_limited == 0)
      fail("a length limit was never used");
    if (bulk_moves == 0 || split_moves == 0) fail("a limit step was never taken");
    if (bank_waits == 0) fail("the builder never waited for a bank");
    $display("[%0d] largest rank backlog %0d, ring holds %0d", cycle, rank_backlog,
             2 * ((NumLitLen / 2 + 2) / 2));
    if (rank_backlog != 2 * ((NumLitLen / 2 + 2) / 2)) fail("the rank ring was never filled");

    $display("[%0d] %0d blocks checked, %0d errors", cycle, blocks_done, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_huff_tree: %0d errors", errors);
    end
  end

endmodule
