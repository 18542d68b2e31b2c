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

  localparam int unsigned HistBanks = 2;
  localparam int unsigned LitSyms = 256;
  localparam int unsigned LitAddrW = 8;

  logic                init_done_q;
  logic [LitAddrW-1:0] init_addr_q;

  assign init_done_o = init_done_q;

  // Literal counting, read as the group is taken and written one cycle later
  logic [    Lanes-1:0]                            cnt_rd_en;
  logic [    Lanes-1:0][LitAddrW-1:0]              cnt_addr;
  logic [    Lanes-1:0]                            cnt_hit;
  logic [    Lanes-1:0]                            c1_valid_q;
  logic [    Lanes-1:0][LitAddrW-1:0]              c1_addr_q;
  logic [    Lanes-1:0]                            c1_hit_q;
  logic                                            c1_bank_q;
  logic [    Lanes-1:0][ LitCntW-1:0]              c1_wr_data;
  logic [    Lanes-1:0][ LitCntW-1:0]              c1_wr_data_q;
  logic [HistBanks-1:0][   Lanes-1:0][LitCntW-1:0] lit_rd_data;

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      cnt_rd_en[i] = cnt_valid_i && cnt_lit_i[i];
      cnt_addr[i]  = cnt_bytes_i[8*i+:8];
      cnt_hit[i]   = c1_valid_q[i] && (c1_bank_q == cnt_bank_i) && (c1_addr_q[i] == cnt_addr[i]);
    end
  end

  // Take the value being written this cycle when the read missed it
  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      c1_wr_data[i] = (c1_hit_q[i] ? c1_wr_data_q[i] : lit_rd_data[c1_bank_q][i]) + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= '0;
      c1_hit_q   <= '0;
      c1_bank_q  <= 1'b0;
    end else begin
      c1_valid_q <= cnt_rd_en;
      c1_hit_q   <= cnt_hit;
      c1_bank_q  <= cnt_bank_i;
    end
  end

  always_ff @(posedge clk_i) begin
    c1_addr_q    <= cnt_addr;
    c1_wr_data_q <= c1_wr_data;
  end

  // Clear the counters after reset before the first group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_addr_q <= '0;
    end else if (!init_done_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      init_done_q <= (init_addr_q == LitAddrW'(LitSyms - 1));
    end
  end

  // Histogram reads from the tree builder, cleared as they are read
  logic hist_lit;
  assign hist_lit = hist_rd_en_i && (hist_rd_ll_sym_i < LitLenSymW'(LitSyms));

  for (genvar b = 0; b < HistBanks; b++) begin : g_bank
    for (genvar i = 0; i < Lanes; i++) begin : g_lane
      logic                rd_en;
      logic [LitAddrW-1:0] rd_addr;
      logic                wr_en;
      logic [LitAddrW-1:0] wr_addr;
      logic [ LitCntW-1:0] wr_data;

      always_comb begin
        rd_en   = 1'b0;
        rd_addr = cnt_addr[i];
        wr_en   = 1'b0;
        wr_addr = c1_addr_q[i];
        wr_data = c1_wr_data[i];
        if (cnt_rd_en[i] && (cnt_bank_i == 1'(b))) begin
          rd_en = 1'b1;
        end else if (hist_lit && (rd_bank_i == 1'(b))) begin
          rd_en   = 1'b1;
          rd_addr = hist_rd_ll_sym_i[LitAddrW-1:0];
        end
        if (!init_done_q) begin
          wr_en   = 1'b1;
          wr_addr = init_addr_q;
          wr_data = '0;
        end else if (c1_valid_q[i] && (c1_bank_q == 1'(b))) begin
          wr_en = 1'b1;
        end else if (hist_lit && (rd_bank_i == 1'(b))) begin
          wr_en   = 1'b1;
          wr_addr = hist_rd_ll_sym_i[LitAddrW-1:0];
          wr_data = '0;
        end
      end

      abz_ram_1r1w #(
          .Width(LitCntW),
          .Depth(LitSyms)
      ) u_lit_cnt (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .wr_en_i  (wr_en),
          .wr_addr_i(wr_addr),
          .wr_data_i(wr_data),
          .rd_en_i  (rd_en),
          .rd_addr_i(rd_addr),
          .rd_data_o(lit_rd_data[b][i])
      );

      `ABZ_ASSERT(CountAndReadApart_A,
                  !((cnt_rd_en[i] || c1_valid_q[i]) && hist_lit && (rd_bank_i == 1'(b)) &&
                    ((cnt_rd_en[i] && cnt_bank_i == 1'(b)) ||
                     (c1_valid_q[i] && c1_bank_q == 1'(b)))))
    end
  end

  // Length and distance counters
  logic [     HistBanks-1:0][ LenSyms-1:0][FreqW-1:0] len_cnt_q;
  logic [     HistBanks-1:0][ NumDist-1:0][FreqW-1:0] dist_cnt_q;
  logic [MaxMatchStarts-1:0]                          c1_tok_valid_q;
  logic [MaxMatchStarts-1:0][ LenSymW-1:0]            c1_len_sym_q;
  logic [MaxMatchStarts-1:0][DistSymW-1:0]            c1_dist_sym_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_tok_valid_q <= '0;
      c1_len_sym_q   <= '0;
      c1_dist_sym_q  <= '0;
    end else begin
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
        hr_ll_cnt = hr_ll_cnt + FreqW'(lit_rd_data[hr_bank_q][i]);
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

endmodule
