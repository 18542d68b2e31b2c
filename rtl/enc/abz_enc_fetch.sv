// Encoder match prefetch

`include "abz_assert.svh"

module abz_enc_fetch
  import abz_pkg::*;
  import abz_enc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Block whose matches are fetched
    input logic                 start_i,
    input logic                 stop_i,
    input logic [MatchPtrW-1:0] base_i,
    input logic [  TokCntW-1:0] tokens_i,
    input logic [ MatchAddrW:0] rows_i,

    // Match ring
    output logic                      match_rd_en_o,
    output logic     [MatchAddrW-1:0] match_rd_addr_o,
    input  tok_row_t                  match_rd_data_i,
    input  logic                      match_rd_uncorr_i,

    // Oldest matches
    input  logic         [               1:0] pop_i,
    output fetch_entry_t [MaxMatchStarts-1:0] head_o,
    output logic         [   FetchCountW-1:0] count_o,
    output logic                              active_o,
    output logic                              all_seen_o,
    output logic                              err_o,
    output logic                              busy_o,
    output logic         [      MatchAddrW:0] rows_read_o
);

  `ABZ_ASSERT_RESET_SEEN
  // Keep the queue in flops, because it pops three matches and appends four in one cycle
  fetch_entry_t [ FetchDepth-1:0] fifo_q;
  logic         [FetchCountW-1:0] count_q;
  logic         [   MatchAddrW:0] row_q;
  logic                           active_q;
  logic                           rd_pipe_q;
  logic                           rd_data_valid_q;
  tok_row_t                       rd_data_q;
  logic         [            2:0] rd_n;
  logic         [            2:0] rd_n_q;
  logic         [            2:0] rd_data_n_q;
  logic                           rd_uncorr_q;
  logic                           err_q;
  logic                           match_rd;

  // Read a row only while the queue can take it and every row already in flight, and stop after
  // an uncorrectable row because the block is then abandoned
  assign match_rd = active_q && !err_q && (row_q < rows_i) &&
      (count_q + FetchCountW'(RowTokens) *
       (FetchCountW'(rd_pipe_q) + FetchCountW'(rd_data_valid_q) + 1'b1) <= FetchCountW'(FetchDepth));
  assign match_rd_en_o = match_rd;
  assign match_rd_addr_o = MatchAddrW'(base_i + MatchPtrW'(row_q));

  assign head_o = fifo_q[MaxMatchStarts-1:0];
  assign count_o = count_q;
  assign active_o = active_q;
  assign all_seen_o = active_q && (row_q == rows_i) && !rd_pipe_q && !rd_data_valid_q;
  assign err_o = err_q;
  assign busy_o = rd_pipe_q || rd_data_valid_q;
  assign rows_read_o = row_q;

  // Tokens in the last row of a block may be fewer than four
  always_comb begin
    logic [TokCntW-1:0] fetched;
    fetched = TokCntW'(row_q) << $clog2(RowTokens);
    rd_n = ((tokens_i - fetched) >= TokCntW'(RowTokens)) ? 3'(RowTokens) : 3'(tokens_i - fetched);
  end

  // Fetch state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q        <= 1'b0;
      row_q           <= '0;
      rd_pipe_q       <= 1'b0;
      rd_data_valid_q <= 1'b0;
      rd_uncorr_q     <= 1'b0;
      rd_n_q          <= '0;
      rd_data_n_q     <= '0;
      err_q           <= 1'b0;
    end else begin
      rd_pipe_q       <= match_rd;
      rd_data_valid_q <= rd_pipe_q;
      rd_uncorr_q     <= rd_pipe_q && match_rd_uncorr_i;
      rd_n_q          <= rd_n;
      rd_data_n_q     <= rd_n_q;
      if (match_rd) begin
        row_q <= row_q + 1'b1;
      end
      if (rd_uncorr_q) begin
        err_q <= 1'b1;
      end
      if (start_i) begin
        active_q <= 1'b1;
        row_q    <= '0;
      end else if (stop_i) begin
        active_q <= 1'b0;
        row_q    <= '0;
        err_q    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rd_data_q <= match_rd_data_i;
  end

  // Shift out popped matches and append the returned row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (stop_i) begin
      count_q <= '0;
    end else begin
      count_q <= count_q - FetchCountW'(pop_i) + (rd_data_valid_q ? FetchCountW'(rd_data_n_q) : '0);
    end
  end

  fetch_entry_t [FetchDepth+MaxMatchStarts-1:0] fifo_ext;

  assign fifo_ext = {(MaxMatchStarts * $bits(fetch_entry_t))'(0), fifo_q};

  always_ff @(posedge clk_i) begin
    logic [FetchCountW-1:0] keep;
    keep = count_q - FetchCountW'(pop_i);
    for (int unsigned i = 0; i < FetchDepth; i++) begin
      if (FetchCountW'(i) < keep) begin
        fifo_q[i] <= fifo_ext[i+32'(pop_i)];
      end else begin
        for (int unsigned r = 0; r < RowTokens; r++) begin
          if (FetchCountW'(i) == keep + FetchCountW'(r)) begin
            fifo_q[i].tok  <= rd_data_q[r];
            fifo_q[i].stop <= BlkPosW'(rd_data_q[r].start) + BlkPosW'(rd_data_q[r].len);
          end
        end
      end
    end
  end

  // Checks
  `ABZ_ASSERT(FetchRoom_A, count_q <= FetchCountW'(FetchDepth))
  `ABZ_ASSERT(FetchPop_A, FetchCountW'(pop_i) <= count_q)
  `ABZ_ASSERT(FetchStopEmpty_A, stop_i && active_q && !err_q |-> count_q == '0 && all_seen_o)
  `ABZ_ASSERT(FetchStopIdle_A, stop_i |-> !busy_o)
  `ABZ_ASSERT(FetchStartIdle_A, start_i |-> !active_q && count_q == '0)
  `ABZ_ASSERT(FetchRows_A, row_q <= rows_i || !active_q)

endmodule
