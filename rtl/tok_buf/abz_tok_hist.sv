// Token buffer symbol counters

`include "abz_assert.svh"

module abz_tok_hist
  import abz_pkg::*;
  import abz_enc_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // Groups as they are taken
    input logic                           cnt_valid_i,
    input logic                           cnt_bank_i,
    input logic      [         Lanes-1:0] cnt_lit_i,
    input logic      [       Lanes*8-1:0] cnt_bytes_i,
    input logic      [MaxMatchStarts-1:0] cnt_match_i,
    input lz_match_t [MaxMatchStarts-1:0] cnt_starts_i,

    // Tree builder reads of the bank it owns
    input  logic                  rd_bank_i,
    input  logic                  hist_rd_en_i,
    input  logic [LitLenSymW-1:0] hist_rd_ll_sym_i,
    input  logic [  DistSymW-1:0] hist_rd_dist_sym_i,
    output logic [     FreqW-1:0] hist_rd_ll_cnt_o,
    output logic [     FreqW-1:0] hist_rd_dist_cnt_o,
    input  logic                  hist_release_i
);

  `ABZ_ASSERT_RESET_SEEN
  localparam int unsigned HistBanks = 2;
  localparam int unsigned LitSyms = 256;
  localparam int unsigned LitAddrW = 8;
  localparam int unsigned RowCounts = 4;
  localparam int unsigned LitSlotW = $clog2(RowCounts);
  localparam int unsigned LitRows = LitSyms / RowCounts;
  localparam int unsigned LitRowAddrW = $clog2(LitRows);
  localparam int unsigned LitRowW = RowCounts * LitCntW;

  logic                init_done_q;
  logic [LitAddrW-1:0] init_addr_q;

  assign init_done_o = init_done_q;

  // Clear the counters after reset before the first group
  // Every counter address is walked, so each word is cleared four times and reset still takes
  // 256 cycles as specified.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_addr_q <= '0;
    end else if (!init_done_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      init_done_q <= (init_addr_q == LitAddrW'(LitSyms - 1));
    end
  end

  // Decode the literal requests
  logic [    Lanes-1:0]                            cnt_rd_en;
  logic [    Lanes-1:0][LitAddrW-1:0]              cnt_addr;
  logic                                            hist_lit;
  logic [HistBanks-1:0][   Lanes-1:0][LitCntW-1:0] lit_cnt;

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      cnt_rd_en[i] = cnt_valid_i && cnt_lit_i[i];
      cnt_addr[i]  = cnt_bytes_i[8*i+:8];
    end
  end

  assign hist_lit = hist_rd_en_i && (hist_rd_ll_sym_i < LitLenSymW'(LitSyms));

  // Keep four counters to a word in one RAM per bank and lane
  // Each count or tree-builder read writes its word back a cycle after reading it. The RAM
  // returns the old word when the next request reads the row being written, so the counter
  // written in that cycle is patched into the word read.
  for (genvar b = 0; b < HistBanks; b++) begin : g_bank
    for (genvar i = 0; i < Lanes; i++) begin : g_lane
      logic                                req_count;
      logic                                req_clear;
      logic                                req;
      logic [   LitAddrW-1:0]              req_addr;
      logic                                req_same_row;
      logic                                c1_valid_q;
      logic                                c1_count_q;
      logic [   LitAddrW-1:0]              c1_addr_q;
      logic                                c1_fwd_q;
      logic [   LitSlotW-1:0]              c1_fwd_slot_q;
      logic [    LitCntW-1:0]              c1_fwd_cnt_q;
      logic [    LitRowW-1:0]              ram_row;
      logic [  RowCounts-1:0][LitCntW-1:0] row;
      logic [  RowCounts-1:0][LitCntW-1:0] new_row;
      logic [    LitCntW-1:0]              cnt_old;
      logic [    LitCntW-1:0]              cnt_new;
      logic                                wr_en;
      logic [LitRowAddrW-1:0]              wr_addr;
      logic [    LitRowW-1:0]              wr_data;

      // Take a count or a tree-builder read for this bank
      always_comb begin
        req_count = cnt_rd_en[i] && (cnt_bank_i == 1'(b));
        req_clear = hist_lit && (rd_bank_i == 1'(b));
        req = req_count || req_clear;
        req_addr = req_count ? cnt_addr[i] : hist_rd_ll_sym_i[LitAddrW-1:0];
        req_same_row = c1_valid_q && (req_addr[LitAddrW-1:LitSlotW] ==
                                      c1_addr_q[LitAddrW-1:LitSlotW]);
      end

      // Patch the word and update one counter
      always_comb begin
        row = ram_row;
        if (c1_fwd_q) begin
          row[c1_fwd_slot_q] = c1_fwd_cnt_q;
        end
        cnt_old                          = row[c1_addr_q[LitSlotW-1:0]];
        cnt_new                          = c1_count_q ? cnt_old + 1'b1 : '0;
        new_row                          = row;
        new_row[c1_addr_q[LitSlotW-1:0]] = cnt_new;
      end

      assign lit_cnt[b][i] = cnt_old;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          c1_valid_q <= 1'b0;
          c1_count_q <= 1'b0;
          c1_fwd_q   <= 1'b0;
        end else begin
          c1_valid_q <= req;
          c1_count_q <= req_count;
          c1_fwd_q   <= req && req_same_row;
        end
      end

      always_ff @(posedge clk_i) begin
        c1_addr_q     <= req_addr;
        c1_fwd_slot_q <= c1_addr_q[LitSlotW-1:0];
        c1_fwd_cnt_q  <= cnt_new;
      end

      // Write back, or clear during initialization
      always_comb begin
        wr_en   = !init_done_q || c1_valid_q;
        wr_addr = init_done_q ? c1_addr_q[LitAddrW-1:LitSlotW] : init_addr_q[LitAddrW-1:LitSlotW];
        wr_data = init_done_q ? LitRowW'(new_row) : '0;
      end

      abz_ram_1r1w #(
          .Width   (LitRowW),
          .Depth   (LitRows),
          .HoldData(1'b0)
      ) u_lit_cnt (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .wr_en_i  (wr_en),
          .wr_addr_i(wr_addr),
          .wr_data_i(wr_data),
          .rd_en_i  (req),
          .rd_addr_i(req_addr[LitAddrW-1:LitSlotW]),
          .rd_data_o(ram_row)
      );

`ifndef SYNTHESIS
      // Keep a reference copy of the counters to check every word read
      logic [  LitCntW-1:0]              shadow_q   [LitSyms];
      logic [RowCounts-1:0][LitCntW-1:0] shadow_row;

      always_ff @(posedge clk_i) begin
        if (!init_done_q) begin
          shadow_q[init_addr_q] <= '0;
        end else if (c1_valid_q) begin
          shadow_q[c1_addr_q] <= cnt_new;
        end
      end

      always_comb begin
        for (int unsigned s = 0; s < RowCounts; s++) begin
          shadow_row[s] = shadow_q[{c1_addr_q[LitAddrW-1:LitSlotW], LitSlotW'(s)}];
        end
      end

      `ABZ_ASSERT(RowMatchesShadow_A, c1_valid_q |-> row == shadow_row)
`endif

      // Check bank ownership and counter range
      `ABZ_ASSERT(CountOrClear_A, !(req_count && req_clear))
      `ABZ_ASSERT(KindAfterKind_A, req && c1_valid_q |-> req_count == c1_count_q)
      `ABZ_ASSERT(NoRequestInInit_A, req |-> init_done_q)
      `ABZ_ASSERT(CountNoWrap_A, c1_valid_q && c1_count_q |-> cnt_old != '1)

      // Record back-to-back updates of one word
      `ABZ_COVER(CountSameRow_C,
                 req_count && req_same_row && c1_count_q &&
                 (req_addr[LitSlotW-1:0] != c1_addr_q[LitSlotW-1:0]))
      `ABZ_COVER(CountSameCounter_C,
                 req_count && c1_valid_q && c1_count_q && (req_addr == c1_addr_q))
      `ABZ_COVER(ClearSameRow_C, req_clear && req_same_row && !c1_count_q)
    end
  end

  // Length and distance counters
  // They stay in flops because the three starts of a group can update three of them at once.
  logic [     HistBanks-1:0][ LenSyms-1:0][FreqW-1:0] len_cnt_q;
  logic [     HistBanks-1:0][ NumDist-1:0][FreqW-1:0] dist_cnt_q;
  logic                                               c1_bank_q;
  logic [MaxMatchStarts-1:0]                          c1_tok_valid_q;
  logic [MaxMatchStarts-1:0][ LenSymW-1:0]            c1_len_sym_q;
  logic [MaxMatchStarts-1:0][DistSymW-1:0]            c1_dist_sym_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_bank_q      <= 1'b0;
      c1_tok_valid_q <= '0;
      c1_len_sym_q   <= '0;
      c1_dist_sym_q  <= '0;
    end else begin
      c1_bank_q <= cnt_bank_i;
      for (int unsigned j = 0; j < MaxMatchStarts; j++) begin
        c1_tok_valid_q[j] <= cnt_valid_i && cnt_match_i[j];
        c1_len_sym_q[j]   <= len_code(cnt_starts_i[j].len).index;
        c1_dist_sym_q[j]  <= dist_code(cnt_starts_i[j].distance).sym;
      end
    end
  end

  // Count the hits on each symbol among the three starts
  logic [LenSyms-1:0][1:0] len_hits;
  logic [NumDist-1:0][1:0] dist_hits;

  always_comb begin
    for (int unsigned s = 0; s < LenSyms; s++) begin
      len_hits[s] = '0;
      for (int unsigned j = 0; j < MaxMatchStarts; j++) begin
        len_hits[s] = len_hits[s] + 2'(c1_tok_valid_q[j] && (c1_len_sym_q[j] == LenSymW'(s)));
      end
    end
    for (int unsigned s = 0; s < NumDist; s++) begin
      dist_hits[s] = '0;
      for (int unsigned j = 0; j < MaxMatchStarts; j++) begin
        dist_hits[s] = dist_hits[s] + 2'(c1_tok_valid_q[j] && (c1_dist_sym_q[j] == DistSymW'(s)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_cnt_q  <= '0;
      dist_cnt_q <= '0;
    end else begin
      for (int unsigned b = 0; b < HistBanks; b++) begin
        if (hist_release_i && (rd_bank_i == 1'(b))) begin
          len_cnt_q[b]  <= '0;
          dist_cnt_q[b] <= '0;
        end else if (c1_bank_q == 1'(b)) begin
          for (int unsigned s = 0; s < LenSyms; s++) begin
            len_cnt_q[b][s] <= len_cnt_q[b][s] + FreqW'(len_hits[s]);
          end
          for (int unsigned s = 0; s < NumDist; s++) begin
            dist_cnt_q[b][s] <= dist_cnt_q[b][s] + FreqW'(dist_hits[s]);
          end
        end
      end
    end
  end

  // Histogram read pipeline, counts two cycles after the request
  logic                  hr_valid_q;
  logic                  hr_lit_q;
  logic                  hr_bank_q;
  logic [LitLenSymW-1:0] hr_ll_sym_q;
  logic [  DistSymW-1:0] hr_dist_sym_q;
  logic [     FreqW-1:0] hr_ll_cnt;
  logic [     FreqW-1:0] hr_dist_cnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hr_valid_q    <= 1'b0;
      hr_lit_q      <= 1'b0;
      hr_bank_q     <= 1'b0;
      hr_ll_sym_q   <= '0;
      hr_dist_sym_q <= '0;
    end else begin
      hr_valid_q    <= hist_rd_en_i;
      hr_lit_q      <= hist_lit;
      hr_bank_q     <= rd_bank_i;
      hr_ll_sym_q   <= hist_rd_ll_sym_i;
      hr_dist_sym_q <= hist_rd_dist_sym_i;
    end
  end

  always_comb begin
    hr_ll_cnt   = '0;
    hr_dist_cnt = '0;
    if (hr_lit_q) begin
      for (int unsigned i = 0; i < Lanes; i++) begin
        hr_ll_cnt = hr_ll_cnt + FreqW'(lit_cnt[hr_bank_q][i]);
      end
    end else if (hr_ll_sym_q == LitLenSymW'(EobSym)) begin
      hr_ll_cnt = FreqW'(1);
    end else if (hr_ll_sym_q < LitLenSymW'(NumLitLen)) begin
      hr_ll_cnt = len_cnt_q[hr_bank_q][LenSymW'(hr_ll_sym_q-LitLenSymW'(EobSym+1))];
    end
    if (hr_dist_sym_q < DistSymW'(NumDist)) begin
      hr_dist_cnt = dist_cnt_q[hr_bank_q][hr_dist_sym_q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_rd_ll_cnt_o   <= '0;
      hist_rd_dist_cnt_o <= '0;
    end else if (hr_valid_q) begin
      hist_rd_ll_cnt_o   <= hr_ll_cnt;
      hist_rd_dist_cnt_o <= hr_dist_cnt;
    end
  end

  // Checks
  logic [LitAddrW:0] lit_reads_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lit_reads_q <= '0;
    end else if (hist_release_i) begin
      lit_reads_q <= '0;
    end else if (hist_lit) begin
      lit_reads_q <= lit_reads_q + 1'b1;
    end
  end

  `ABZ_ASSERT(HistReadAll_A, hist_release_i |-> lit_reads_q == (LitAddrW + 1)'(LitSyms))
  `ABZ_ASSERT(CountOnlyAfterInit_A, cnt_valid_i |-> init_done_q)

  // Check that a counter word is used only in the cycle after its read, because the counter
  // RAMs keep no read word
  for (genvar b = 0; b < HistBanks; b++) begin : g_row_check
    for (genvar i = 0; i < Lanes; i++) begin : g_lane
      `ABZ_ASSERT(RowUsedAfterRead_A,
                  (init_done_q && g_bank[b].g_lane[i].wr_en) || (hr_lit_q && (hr_bank_q == 1'(b)))
                  |-> g_bank[b].g_lane[i].c1_valid_q)
    end
  end

endmodule
