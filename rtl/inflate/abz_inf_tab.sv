// Literal/length decode table

`include "abz_assert.svh"

module abz_inf_tab
  import abz_pkg::*;
  import abz_inflate_pkg::*;
#(
    parameter int unsigned FillLanes = TabBanks,
    parameter int unsigned SortLanes = TabSortLanes
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        start_i,
    input  logic       [               8:0]             nsyms_i,
    input  logic       [NumLitLenFixed-1:0][       3:0] lens_i,
    input  logic       [     MaxCodeBits:1][LlCntW-1:0] counts_i,
    input  logic                                        par_inj_i,
    output logic                                        done_o,
    output err_e                                        err_o,
    input  logic                                        rd_en_i,
    input  logic       [      TabAddrW-1:0]             rd_addr_i,
    output tab_entry_t                                  rd_entry_o,
    output logic                                        rd_par_err_o
);

  `ABZ_ASSERT_RESET_SEEN
  localparam int unsigned BankW = $clog2(FillLanes);
  localparam int unsigned BankRows = TabEntries / FillLanes;
  localparam int unsigned BankRowW = $clog2(BankRows);
  localparam int unsigned LimitLanes = 3;
  localparam int unsigned RankW = 9;
  localparam int unsigned SortRows = (NumLitLenFixed + FillLanes - 1) / FillLanes;
  localparam int unsigned PosW15 = 16;
  localparam int unsigned Words = PrimaryEntries / FillLanes;
  localparam int unsigned WordW = $clog2(Words);
  localparam int unsigned Stages = 4;

  typedef enum logic [2:0] {
    TabIdle,
    TabLimits,
    TabSort,
    TabPrimary,
    TabSub,
    TabDrain,
    TabDone
  } tab_state_e;

  typedef logic [RankW-1:0] rank_t;
  typedef logic [PosW15-1:0] pos_t;

  tab_state_e                               state_q;
  tab_state_e                               state_d;
  err_e                                     err_q;
  logic                                     inj_armed_q;
  logic                                     inj_build_q;

  // Canonical layout per length, positions in units of 2^-15 of the code space
  logic       [  MaxCodeBits:1][PosW15-1:0] start15_q;
  logic       [  MaxCodeBits:1][PosW15-1:0] end15_q;
  logic       [  MaxCodeBits:1][ RankW-1:0] offs_q;
  logic       [  MaxCodeBits:1][ RankW-1:0] next_rank_q;
  logic       [     SpaceW-1:0]             first_q;
  logic       [      RankW-1:0]             offs_run_q;
  logic       [            3:0]             len_q;

  // Symbols in canonical order, banked by the low rank bits. Flops, as the sort writes SortLanes
  // ranks anywhere in the array and the fill reads two FillLanes windows in every cycle.
  logic       [            8:0]             sorted_q        [SortRows][FillLanes];
  logic       [      RankW-1:0]             sort_idx_q;
  logic       [            8:0]             nsyms_q;
  logic       [    SortLanes:0]             sort_in_range_q;
  logic       [  SortLanes-1:0][       3:0] sort_len_q;

  // Sweep position
  logic       [      WordW-1:0]             word_q;
  logic       [PrimaryBits-1:0]             prefix_q;
  logic       [   SubBitsW-1:0]             sub_bits;
  logic       [            5:0]             sub_x_q;
  logic       [   TabAddrW-1:0]             sub_base_q;
  logic       [   TabAddrW-1:0]             sub_alloc_q;

  // Locate the code that covers a position
  function automatic void locate(input pos_t pos, output logic [3:0] len, output rank_t rank,
                                 output logic covered);
    covered = 1'b0;
    len     = '0;
    rank    = '0;
    for (int unsigned l = 1; l <= MaxCodeBits; l++) begin
      if (!covered && pos < end15_q[l]) begin
        covered = 1'b1;
        len     = 4'(l);
        rank    = offs_q[l] + rank_t'((pos - start15_q[l]) >> (MaxCodeBits - l));
      end
    end
  endfunction

  // Length of the code that covers a position
  function automatic logic [3:0] locate_len(input pos_t pos);
    logic [3:0] len;
    len = '0;
    for (int unsigned l = MaxCodeBits; l >= 1; l--) begin
      if (pos < end15_q[l]) len = 4'(l);
    end
    return len;
  endfunction

  // Read one rank per lane, consecutive from start
  function automatic logic [FillLanes-1:0][8:0] window(input rank_t start);
    logic [  FillLanes-1:0][8:0] bank_sym;
    logic [  FillLanes-1:0][8:0] result;
    logic [      BankW-1:0]      delta;
    logic [RankW-BankW-1:0]      row;
    for (int unsigned b = 0; b < FillLanes; b++) begin
      delta       = BankW'(b) - start[BankW-1:0];
      row         = (RankW - BankW)'((start + rank_t'(delta)) >> BankW);
      bank_sym[b] = (row < (RankW - BankW)'(SortRows)) ? sorted_q[row][b] : '0;
    end
    for (int unsigned j = 0; j < FillLanes; j++) begin
      result[j] = bank_sym[BankW'(start[BankW-1:0]+BankW'(j))];
    end
    return result;
  endfunction

  // Limits, three lengths a cycle. The start cycle takes the first three, from counts that
  // must be in place when the build starts.
  logic [           3:0]             lim_len;
  logic [LimitLanes-1:0][PosW15-1:0] lim_start;
  logic [LimitLanes-1:0][PosW15-1:0] lim_end;
  logic [LimitLanes-1:0][ RankW-1:0] lim_offs;
  logic [    SpaceW-1:0]             lim_first;
  logic [     RankW-1:0]             lim_offs_next;
  logic [    SpaceW-1:0]             kraft;
  logic                              kraft_over;
  logic                              kraft_under;

  always_comb begin
    logic [            SpaceW-1:0] first_plus;
    logic [SpaceW+MaxCodeBits-1:0] start_wide;
    logic [SpaceW+MaxCodeBits-1:0] end_wide;
    logic [                   3:0] l;
    lim_len       = start_i ? 4'd1 : len_q;
    lim_first     = start_i ? '0 : first_q;
    lim_offs_next = start_i ? '0 : offs_run_q;
    kraft         = '0;
    for (int unsigned k = 0; k < LimitLanes; k++) begin
      l = lim_len + 4'(k);
      first_plus = lim_first + SpaceW'(counts_i[l]);
      start_wide = (SpaceW + MaxCodeBits)'(lim_first) << (4'(MaxCodeBits) - l);
      end_wide = (SpaceW + MaxCodeBits)'(first_plus) << (4'(MaxCodeBits) - l);
      // Positions saturate, which only matters for sets already rejected
      lim_start[k] = (start_wide > (SpaceW + MaxCodeBits)'(1 << MaxCodeBits)) ?
                     pos_t'(1 << MaxCodeBits) : pos_t'(start_wide);
      lim_end[k]   = (end_wide > (SpaceW + MaxCodeBits)'(1 << MaxCodeBits)) ?
                     pos_t'(1 << MaxCodeBits) : pos_t'(end_wide);
      lim_offs[k] = lim_offs_next;
      lim_offs_next = lim_offs_next + rank_t'(counts_i[l]);
      lim_first = first_plus << 1;
      kraft = first_plus;
    end
    kraft_over = kraft > SpaceW'(1 << MaxCodeBits);
    kraft_under = (kraft < SpaceW'(1 << MaxCodeBits)) && (kraft != '0) &&
                  !((kraft == SpaceW'(1 << (MaxCodeBits - 1))) && (counts_i[1] == LlCntW'(1)));
  end

  // Lanes of the next sort step that are below the symbol count, in bit SortLanes whether another
  // step follows, and the lengths of the lanes. Both are formed a cycle ahead, on the count taken
  // at start, to keep the compare and the 288-way length select off the rank path. The first
  // step is formed in the limits cycles, when the lengths are already final.
  logic  [  SortLanes:0]      sort_in_range_d;
  logic  [SortLanes-1:0][3:0] sort_len_d;
  rank_t                      sort_next_idx;

  always_comb begin
    sort_next_idx = (state_q == TabSort) ? sort_idx_q + rank_t'(SortLanes) : '0;
    for (int unsigned i = 0; i <= SortLanes; i++) begin
      sort_in_range_d[i] = (10'(sort_next_idx) + 10'(i)) < 10'(nsyms_q);
    end
    for (int unsigned i = 0; i < SortLanes; i++) begin
      sort_len_d[i] = sort_in_range_d[i] ? lens_i[sort_next_idx+rank_t'(i)] : 4'd0;
    end
  end

  // Sort lanes
  logic  [SortLanes-1:0][3:0] sort_len;
  logic  [SortLanes-1:0]      sort_valid;
  rank_t [SortLanes-1:0]      sort_rank;
  rank_t [MaxCodeBits:1]      next_rank_d;

  always_comb begin
    next_rank_d = next_rank_q;
    for (int unsigned i = 0; i < SortLanes; i++) begin
      sort_len[i]   = sort_len_q[i];
      sort_valid[i] = (state_q == TabSort) && (sort_len[i] != 4'd0);
      sort_rank[i]  = '0;
      if (sort_valid[i]) begin
        sort_rank[i]             = next_rank_d[sort_len[i]];
        next_rank_d[sort_len[i]] = next_rank_d[sort_len[i]] + rank_t'(1);
      end
    end
  end

  // Fill pipeline, stage 1: locate the first code of every lane
  logic [FillLanes-1:0]               s0_valid;
  logic [FillLanes-1:0][TabAddrW-1:0] s0_addr;
  pos_t [FillLanes-1:0]               s0_pos;
  logic                               s0_primary;

  always_comb begin
    s0_primary = (state_q == TabPrimary);
    for (int unsigned j = 0; j < FillLanes; j++) begin
      if (s0_primary) begin
        s0_valid[j] = 1'b1;
        s0_addr[j]  = TabAddrW'({word_q, BankW'(j)});
        s0_pos[j]   = pos_t'({word_q, BankW'(j)}) << (MaxCodeBits - PrimaryBits);
      end else begin
        s0_valid[j] = (state_q == TabSub) && ((7'(sub_x_q) + 7'(j)) < (7'd1 << sub_bits));
        s0_addr[j] = TabAddrW'(PrimaryEntries) + sub_base_q + TabAddrW'(sub_x_q) + TabAddrW'(j);
        s0_pos[j]   = (pos_t'(prefix_q) << (MaxCodeBits - PrimaryBits)) |
                      pos_t'((pos_t'(sub_x_q) + pos_t'(j)) << (3'(MaxSubBits) - sub_bits));
      end
    end
  end

  logic                                s1_primary_q;
  logic  [FillLanes-1:0]               s1_valid_q;
  logic  [FillLanes-1:0][TabAddrW-1:0] s1_addr_q;
  pos_t  [FillLanes-1:0]               s1_pos_q;
  logic  [FillLanes-1:0][         3:0] s1_len_q;
  rank_t [FillLanes-1:0]               s1_rank_q;
  logic  [FillLanes-1:0]               s1_cov_q;
  logic  [FillLanes-1:0][SubBitsW-1:0] s1_sub_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_primary_q <= 1'b0;
      s1_valid_q   <= '0;
    end else begin
      s1_primary_q <= s0_primary && !start_i;
      s1_valid_q   <= ((state_q == TabPrimary || state_q == TabSub) && !start_i) ? s0_valid : '0;
    end
  end

  logic  [FillLanes-1:0][         3:0] s0_len;
  rank_t [FillLanes-1:0]               s0_rank;
  logic  [FillLanes-1:0]               s0_cov;
  logic  [FillLanes-1:0][SubBitsW-1:0] s0_sub_bits;

  always_comb begin
    for (int unsigned j = 0; j < FillLanes; j++) begin
      logic [3:0] last_len;
      locate(s0_pos[j], s0_len[j], s0_rank[j], s0_cov[j]);
      last_len       = locate_len(s0_pos[j] | pos_t'((1 << (MaxCodeBits - PrimaryBits)) - 1));
      s0_sub_bits[j] = (last_len > 4'(PrimaryBits)) ? SubBitsW'(last_len - 4'(PrimaryBits)) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_len_q      <= s0_len;
    s1_rank_q     <= s0_rank;
    s1_cov_q      <= s0_cov;
    s1_sub_bits_q <= s0_sub_bits;
    s1_addr_q     <= s0_addr;
    s1_pos_q      <= s0_pos;
  end

  // Stage 2: first symbol, secondary base, pair position
  logic [FillLanes-1:0][         8:0] window_first;
  logic [FillLanes-1:0][         8:0] s1_sym;
  logic [FillLanes-1:0]               s1_long;
  logic [FillLanes-1:0][TabAddrW-1:0] s1_sub_base;
  logic [ TabAddrW-1:0]               s1_alloc_sum;
  logic [FillLanes-1:0]               s1_pair_ok;
  pos_t [FillLanes-1:0]               s1_pair_pos;

  // Secondary sizes are summed as a tree, because a chain of eight adders does not fit the cycle
  logic [FillLanes-1:0][TabAddrW-1:0] s1_sub_size;
  logic [FillLanes-1:0][TabAddrW-1:0] s1_before;

  always_comb begin
    for (int unsigned j = 0; j < FillLanes; j++) begin
      s1_long[j]     = s1_primary_q && s1_cov_q[j] && (s1_len_q[j] > 4'(PrimaryBits));
      s1_sub_size[j] = (s1_valid_q[j] && s1_long[j]) ? (TabAddrW'(1) << s1_sub_bits_q[j]) : '0;
    end
    s1_before = '0;
    for (int unsigned j = 1; j < FillLanes; j++) begin
      for (int unsigned k = 0; k < j; k++) s1_before[j] = s1_before[j] + s1_sub_size[k];
    end
  end

  always_comb begin
    window_first = window(s1_rank_q[0]);
    s1_alloc_sum = sub_alloc_q + s1_before[FillLanes-1] + s1_sub_size[FillLanes-1];
    for (int unsigned j = 0; j < FillLanes; j++) begin
      s1_sym[j] = window_first[BankW'(s1_rank_q[j]-s1_rank_q[0])];
      s1_sub_base[j] = sub_alloc_q + s1_before[j];
      s1_pair_ok[j]  = s1_primary_q && s1_cov_q[j] && (s1_len_q[j] < 4'(PrimaryBits)) &&
                       !s1_sym[j][8];
      s1_pair_pos[j] = pos_t'(PrimaryBits'(s1_pos_q[j][PosW15-2:MaxCodeBits-PrimaryBits] <<
                                           s1_len_q[j])) << (MaxCodeBits - PrimaryBits);
    end
  end

  logic [FillLanes-1:0]               s2_valid_q;
  logic [FillLanes-1:0][TabAddrW-1:0] s2_addr_q;
  logic [FillLanes-1:0][         3:0] s2_len_q;
  logic [FillLanes-1:0]               s2_cov_q;
  logic [FillLanes-1:0][         8:0] s2_sym_q;
  logic [FillLanes-1:0]               s2_long_q;
  logic [FillLanes-1:0][TabAddrW-1:0] s2_sub_base_q;
  logic [FillLanes-1:0][SubBitsW-1:0] s2_sub_bits_q;
  logic [FillLanes-1:0]               s2_pair_ok_q;
  pos_t [FillLanes-1:0]               s2_pair_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= '0;
    end else begin
      s2_valid_q <= start_i ? '0 : s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_addr_q     <= s1_addr_q;
    s2_len_q      <= s1_len_q;
    s2_cov_q      <= s1_cov_q;
    s2_sym_q      <= s1_sym;
    s2_long_q     <= s1_long;
    s2_sub_base_q <= s1_sub_base;
    s2_sub_bits_q <= s1_sub_bits_q;
    s2_pair_ok_q  <= s1_pair_ok;
    s2_pair_pos_q <= s1_pair_pos;
  end

  // Stage 3: locate the second code
  logic  [FillLanes-1:0]               s3_valid_q;
  logic  [FillLanes-1:0][TabAddrW-1:0] s3_addr_q;
  logic  [FillLanes-1:0][         3:0] s3_len_q;
  logic  [FillLanes-1:0]               s3_cov_q;
  logic  [FillLanes-1:0][         8:0] s3_sym_q;
  logic  [FillLanes-1:0]               s3_long_q;
  logic  [FillLanes-1:0][TabAddrW-1:0] s3_sub_base_q;
  logic  [FillLanes-1:0][SubBitsW-1:0] s3_sub_bits_q;
  logic  [FillLanes-1:0]               s3_pair_ok_q;
  logic  [FillLanes-1:0][         3:0] s3_len2_q;
  rank_t [FillLanes-1:0]               s3_rank2_q;
  logic  [FillLanes-1:0]               s3_cov2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= '0;
    end else begin
      s3_valid_q <= start_i ? '0 : s2_valid_q;
    end
  end

  logic  [FillLanes-1:0][3:0] s2_len2;
  rank_t [FillLanes-1:0]      s2_rank2;
  logic  [FillLanes-1:0]      s2_cov2;

  always_comb begin
    for (int unsigned j = 0; j < FillLanes; j++) begin
      locate(s2_pair_pos_q[j], s2_len2[j], s2_rank2[j], s2_cov2[j]);
    end
  end

  always_ff @(posedge clk_i) begin
    s3_len2_q     <= s2_len2;
    s3_rank2_q    <= s2_rank2;
    s3_cov2_q     <= s2_cov2;
    s3_addr_q     <= s2_addr_q;
    s3_len_q      <= s2_len_q;
    s3_cov_q      <= s2_cov_q;
    s3_sym_q      <= s2_sym_q;
    s3_long_q     <= s2_long_q;
    s3_sub_base_q <= s2_sub_base_q;
    s3_sub_bits_q <= s2_sub_bits_q;
    s3_pair_ok_q  <= s2_pair_ok_q;
  end

  // Stage 4: second symbol and the entry
  logic       [FillLanes-1:0][8:0] window_second;
  rank_t                           second_start;
  tab_entry_t [FillLanes-1:0]      s3_entry;

  always_comb begin
    second_start  = (s3_pair_ok_q[0] && (s3_len_q[0] <= 4'(PrimaryBits - BankW))) ? s3_rank2_q[0] : '0;
    window_second = window(second_start);
    for (int unsigned j = 0; j < FillLanes; j++) begin
      logic [8:0] sym2;
      logic       pair;
      logic [4:0] len_code;
      sym2 = window_second[BankW'(s3_rank2_q[j]-second_start)];
      pair     = s3_pair_ok_q[j] && s3_cov2_q[j] &&
                 ((5'(s3_len_q[j]) + 5'(s3_len2_q[j])) <= 5'(PrimaryBits)) && !sym2[8] &&
                 ((s3_rank2_q[j] - second_start) < rank_t'(FillLanes));
      len_code = s3_sym_q[j][4:0] - 5'd1;
      s3_entry[j] = '0;
      if (!s3_cov_q[j]) begin
        s3_entry[j].kind  = EntBad;
        s3_entry[j].nbits = 5'd1;
      end else if (s3_long_q[j]) begin
        s3_entry[j].kind    = EntSub;
        s3_entry[j].nbits   = 5'(PrimaryBits);
        s3_entry[j].payload = 20'({s3_sub_bits_q[j], s3_sub_base_q[j]});
      end else if (!s3_sym_q[j][8]) begin
        s3_entry[j].kind          = pair ? EntLit2 : EntLit1;
        s3_entry[j].nbits         = pair ? 5'(s3_len_q[j]) + 5'(s3_len2_q[j]) : 5'(s3_len_q[j]);
        s3_entry[j].payload[7:0]  = s3_sym_q[j][7:0];
        s3_entry[j].payload[19:8] = pair ? {s3_len_q[j], sym2[7:0]} : 12'd0;
      end else if (s3_sym_q[j] == 9'(EobSym)) begin
        s3_entry[j].kind  = EntEob;
        s3_entry[j].nbits = 5'(s3_len_q[j]);
      end else if (s3_sym_q[j] < 9'(NumLitLen)) begin
        s3_entry[j].kind           = EntLen;
        s3_entry[j].nbits          = 5'(s3_len_q[j]);
        s3_entry[j].payload[8:0]   = length_base(len_code);
        s3_entry[j].payload[11:9]  = length_extra(len_code);
        s3_entry[j].payload[16:12] = 5'(s3_len_q[j]) + 5'(length_extra(len_code));
      end else begin
        s3_entry[j].kind  = EntBad;
        s3_entry[j].nbits = 5'(s3_len_q[j]);
      end
    end
  end

  logic [FillLanes-1:0]               s4_valid_q;
  logic [FillLanes-1:0][TabAddrW-1:0] s4_addr_q;
  logic [FillLanes-1:0][TabWordW-1:0] s4_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= '0;
    end else begin
      s4_valid_q <= start_i ? '0 : s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < FillLanes; j++) begin
      s4_addr_q[j] <= s3_addr_q[j];
      s4_word_q[j] <= {(^s3_entry[j]) ^ inj_build_q, s3_entry[j]};
    end
  end

  // Table banks; lanes hold consecutive addresses, so every bank takes at most one
  logic [FillLanes-1:0]               bank_wr;
  logic [FillLanes-1:0][BankRowW-1:0] bank_addr;
  logic [FillLanes-1:0][TabWordW-1:0] bank_wdata;
  logic [FillLanes-1:0][TabWordW-1:0] bank_rdata;
  logic [    BankW-1:0]               rd_bank_q;
  logic [ TabWordW-1:0]               rd_word;

  always_comb begin
    for (int unsigned b = 0; b < FillLanes; b++) begin
      logic [BankW-1:0] lane;
      lane          = BankW'(b) - s4_addr_q[0][BankW-1:0];
      bank_wr[b]    = s4_valid_q[lane];
      bank_addr[b]  = bank_wr[b] ? s4_addr_q[lane][TabAddrW-1:BankW] : rd_addr_i[TabAddrW-1:BankW];
      bank_wdata[b] = s4_word_q[lane];
    end
  end

  for (genvar b = 0; b < FillLanes; b++) begin : gen_bank
    abz_ram_1rw #(
        .Width(TabWordW),
        .Depth(BankRows)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (bank_wr[b] || rd_en_i),
        .we_i   (bank_wr[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= '0;
    end else if (rd_en_i) begin
      rd_bank_q <= rd_addr_i[BankW-1:0];
    end
  end

  assign rd_word      = bank_rdata[rd_bank_q];
  assign rd_entry_o   = tab_entry_t'(rd_word[TabEntryW-1:0]);
  assign rd_par_err_o = ^rd_word;

  // Sequencer
  logic [PrimaryBits:0] first_long;
  logic [PrimaryBits:0] long_end;
  logic [          3:0] setup_len;
  logic [          6:0] sub_size;
  logic [          3:0] drain_q;

  always_comb begin
    first_long = (PrimaryBits + 1)'(end15_q[PrimaryBits] >> (MaxCodeBits - PrimaryBits));
    long_end   = (PrimaryBits + 1)'((end15_q[MaxCodeBits] + pos_t'(31)) >>
                                    (MaxCodeBits - PrimaryBits));
    setup_len = locate_len((pos_t'(prefix_q) << (MaxCodeBits - PrimaryBits)) | pos_t'(31));
    sub_bits = SubBitsW'(setup_len - 4'(PrimaryBits));
    sub_size = 7'd1 << sub_bits;
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      TabIdle: ;
      TabLimits: begin
        if (len_q == 4'(MaxCodeBits - LimitLanes + 1)) begin
          state_d = (kraft_over || kraft_under) ? TabDone : TabSort;
        end
      end
      TabSort: begin
        if (!sort_in_range_q[SortLanes]) state_d = TabPrimary;
      end
      TabPrimary: begin
        if (word_q == WordW'(Words - 1)) begin
          state_d = (first_long < long_end) ? TabSub : TabDrain;
        end
      end
      TabSub: begin
        if ((7'(sub_x_q) + 7'(FillLanes)) >= sub_size) begin
          state_d = ((PrimaryBits + 1)'(prefix_q) + 1'b1 < long_end) ? TabSub : TabDrain;
        end
      end
      TabDrain: begin
        if (drain_q == 4'(Stages - 1)) state_d = TabDone;
      end
      TabDone: ;
      default: state_d = TabIdle;
    endcase
    if (start_i) state_d = TabLimits;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= TabIdle;
      err_q           <= ErrNone;
      inj_armed_q     <= 1'b0;
      inj_build_q     <= 1'b0;
      len_q           <= 4'd1;
      first_q         <= '0;
      offs_run_q      <= '0;
      start15_q       <= '0;
      end15_q         <= '0;
      offs_q          <= '0;
      next_rank_q     <= '0;
      sort_idx_q      <= '0;
      nsyms_q         <= '0;
      sort_in_range_q <= '0;
      sort_len_q      <= '0;
      word_q          <= '0;
      prefix_q        <= '0;
      sub_x_q         <= '0;
      sub_base_q      <= '0;
      sub_alloc_q     <= '0;
      drain_q         <= '0;
    end else begin
      state_q         <= state_d;
      sort_in_range_q <= sort_in_range_d;
      sort_len_q      <= sort_len_d;
      if (par_inj_i) inj_armed_q <= 1'b1;

      // Step the build. A start skips every step, because a step of an abandoned build would
      // otherwise overwrite what the start sets up for the new one.
      if (!start_i) begin
        // A restart drops the fill in flight, so allocation starts over with the primary sweep
        if (s1_primary_q) sub_alloc_q <= s1_alloc_sum;
        if (state_q == TabSort && state_d == TabPrimary) sub_alloc_q <= '0;
        if (state_q == TabLimits && len_q == 4'(MaxCodeBits - LimitLanes + 1)) begin
          err_q <= kraft_over ? ErrLitOversub : (kraft_under ? ErrLitIncomplete : ErrNone);
        end
        if (state_q == TabDone && state_d == TabDone) inj_build_q <= 1'b0;

        unique case (state_q)
          TabSort: begin
            sort_idx_q  <= sort_idx_q + rank_t'(SortLanes);
            next_rank_q <= next_rank_d;
          end
          TabPrimary: begin
            word_q     <= word_q + 1'b1;
            prefix_q   <= first_long[PrimaryBits-1:0];
            sub_base_q <= '0;
          end
          TabSub: begin
            sub_x_q <= sub_x_q + 6'(FillLanes);
            if ((7'(sub_x_q) + 7'(FillLanes)) >= sub_size) begin
              prefix_q   <= prefix_q + 1'b1;
              sub_base_q <= sub_base_q + TabAddrW'(sub_size);
              sub_x_q    <= '0;
            end
          end
          TabDrain: drain_q <= drain_q + 4'd1;
          default:  ;
        endcase
      end

      // Lay out three lengths a cycle, from the start cycle on
      if (start_i || state_q == TabLimits) begin
        for (int unsigned k = 0; k < LimitLanes; k++) begin
          start15_q[lim_len+4'(k)]   <= lim_start[k];
          end15_q[lim_len+4'(k)]     <= lim_end[k];
          offs_q[lim_len+4'(k)]      <= lim_offs[k];
          next_rank_q[lim_len+4'(k)] <= lim_offs[k];
        end
        offs_run_q <= lim_offs_next;
        first_q    <= lim_first;
        len_q      <= lim_len + 4'(LimitLanes);
      end

      // Start the build
      if (start_i) begin
        err_q       <= ErrNone;
        inj_build_q <= inj_armed_q || par_inj_i;
        inj_armed_q <= 1'b0;
        sort_idx_q  <= '0;
        nsyms_q     <= nsyms_i;
        word_q      <= '0;
        prefix_q    <= '0;
        sub_base_q  <= '0;
        sub_alloc_q <= '0;
        sub_x_q     <= '0;
        drain_q     <= '0;
      end
    end
  end

  // Sorted symbols
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < SortLanes; i++) begin
      if (sort_valid[i]) begin
        sorted_q[sort_rank[i][RankW-1:BankW]][sort_rank[i][BankW-1:0]] <= 9'(sort_idx_q + rank_t'(i));
      end
    end
  end

  assign done_o = (state_q == TabDone);
  assign err_o  = err_q;

  // Checks
  `ABZ_ASSERT(TabNoReadWhileBuilding_A, rd_en_i |-> state_q == TabDone || state_q == TabIdle)
  `ABZ_ASSERT(
      TabSubFits_A,
      state_q == TabSub |-> int'(sub_base_q) + int'(sub_size) <= int'(TabEntries - PrimaryEntries))
  `ABZ_ASSERT(TabSortRank_A, state_q == TabSort |-> next_rank_q[1] <= rank_t'(NumLitLenFixed))
  `ABZ_ASSERT(TabStartRanks_A, start_i |=> next_rank_q[LimitLanes:1] == offs_q[LimitLanes:1])
  `ABZ_ASSERT(TabStartSteps_A,
              start_i |=> sort_idx_q == '0 && word_q == '0 && sub_x_q == '0 && drain_q == '0)
  `ABZ_ASSERT(TabStartAlloc_A, start_i |=> sub_alloc_q == '0 && err_q == ErrNone)
  `ABZ_ASSERT(TabSortStart_A, $rose(state_q == TabSort) |-> next_rank_q == offs_q)
  `ABZ_ASSERT_KNOWN(TabStateKnown_A, state_q)
  `ABZ_STATIC_ASSERT(TabLanesPow2_A, FillLanes == 2 ** $clog2(FillLanes))
  `ABZ_STATIC_ASSERT(TabTwoLanes_A, FillLanes >= 2)
  `ABZ_STATIC_ASSERT(TabLimitSteps_A, MaxCodeBits > LimitLanes)

  for (genvar i = 0; i <= SortLanes; i++) begin : gen_sort_check
    `ABZ_ASSERT(
        TabSortRange_A,
        state_q == TabSort |-> sort_in_range_q[i] == ((10'(sort_idx_q) + 10'(i)) < 10'(nsyms_q)))
  end

  // A new header clears the lengths under a build that the decoder has given up, and restarts
  // the build, so the lengths read a cycle ahead are checked only while the lengths hold
  for (genvar i = 0; i < SortLanes; i++) begin : gen_sort_len_check
    `ABZ_ASSERT(TabSortLen_A,
                state_q == TabSort && sort_in_range_q[i] && $stable(
                    lens_i
                ) |-> sort_len_q[i] == lens_i[sort_idx_q+rank_t'(i)])
    `ABZ_ASSERT(TabSortLenIdle_A, state_q == TabSort && !sort_in_range_q[i] |-> sort_len_q[i] == '0)
  end

  for (genvar j = 0; j < FillLanes; j++) begin : gen_pair_check
    `ABZ_ASSERT(
        TabPairFits_A,
        s3_valid_q[j] && s3_entry[j].kind == EntLit2 |-> s3_entry[j].nbits <= 5'(PrimaryBits))
  end

endmodule
