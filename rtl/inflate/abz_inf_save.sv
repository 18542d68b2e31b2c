// History save

`include "abz_assert.svh"

module abz_inf_save
  import abz_pkg::*;
  import abz_inflate_pkg::*;
#(
    parameter  int unsigned HistBytes = HistoryBytes,
    localparam int unsigned HistAddrW = $clog2(HistBytes),
    localparam int unsigned RowW      = $clog2(HistBytes / 16)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           start_i,
    input  logic     [HistAddrW-1:0]       end_i,
    input  logic     [ DictLenW-1:0]       len_i,
    input  logic     [         63:0]       tail_i,
    input  tag_t                           tag_i,
    input  addr_t                          addr_i,
    output logic                           busy_o,
    output logic                           done_o,
    output logic     [         31:0]       adler32_o,
    output logic                           uncorrectable_o,
    output logic                           rd_active_o,
    output logic     [     RowW-1:0]       rd_row_o,
    input  logic     [          1:0][63:0] rd_data_i,
    input  logic     [          1:0]       rd_corrected_i,
    input  logic     [          1:0]       rd_uncorrectable_i,
    output ecc_evt_t                       ecc_evt_o,
    output logic                           ctx_req_valid_o,
    input  logic                           ctx_req_ready_i,
    output ctx_req_t                       ctx_req_o,
    output logic                           ctx_valid_o,
    input  logic                           ctx_ready_i,
    output beat_t                          ctx_o
);

  `ABZ_ASSERT_RESET_SEEN
  localparam int unsigned LineBytes = 16;
  localparam int unsigned StepW = RowW + 2;
  localparam int unsigned SumSettle = 2;
  localparam int unsigned AdlerMod = 65521;
  localparam int unsigned AdlerW = 17;

  typedef enum logic [2:0] {
    SaveIdle,
    SaveReq,
    SaveRun,
    SaveEmpty,
    SaveSettle
  } save_state_e;

  typedef logic [AdlerW-1:0] adler_t;

  save_state_e                        state_q;
  save_state_e                        state_d;

  // Extent of the save, in 16-byte lines of the history
  logic        [       RowW-1:0]      base_q;
  logic        [            3:0]      lead_q;
  logic        [      StepW-1:0]      lines_q;
  logic        [      StepW-1:0]      chunks_q;
  logic        [            4:0]      last_n_q;
  logic        [            1:0]      first_used_q;
  logic        [            1:0]      last_used_q;
  logic        [           63:0]      tail_q;
  logic        [            2:0]      tail_n_q;
  logic                               tail_hi_q;
  ctx_req_t                           req_q;
  logic        [  HistAddrW-1:0]      start_addr;
  logic        [    HistAddrW:0]      span;
  logic        [            4:0]      end_in_line;

  // Pipeline: RAM output, line pair, chunk
  logic                               go;
  logic                               enter;
  logic        [      StepW-1:0]      issue_q;
  logic                               d_valid_q;
  logic        [      StepW-1:0]      d_step_q;
  logic        [  LineBytes-1:0][7:0] line;
  logic        [            1:0]      used;
  logic                               l_valid_q;
  logic        [      StepW-1:0]      l_step_q;
  logic        [  LineBytes-1:0][7:0] line_q;
  logic        [  LineBytes-1:0][7:0] prev_q;
  logic        [2*LineBytes-1:0][7:0] pair;
  logic                               c_valid_q;
  logic                               c_last_q;
  logic        [            4:0]      c_n_q;
  logic        [  LineBytes-1:0][7:0] chunk_q;
  logic                               uncorr_q;
  ecc_evt_t                           evt_q;

  // Beats
  logic        [  LineBytes-1:0][7:0] half_q;
  logic                               half_valid_q;
  logic                               beat_push;
  beat_t                              beat;
  logic                               beat_room;
  logic        [            1:0]      beat_count;

  // Checksum
  logic                               s_valid_q;
  logic        [            4:0]      s_n_q;
  logic        [           11:0]      s_sum_q;
  logic        [           15:0]      s_weighted_q;
  logic        [  LineBytes-1:0][7:0] aligned;
  logic        [           11:0]      sum_d;
  logic        [           15:0]      weighted_d;
  adler_t                             a_q;
  adler_t                             b_q;
  logic        [           21:0]      b_sum;
  logic        [            1:0]      settle_q;

  // Fold 2^16 into 15, which keeps a sum under 2^17
  function automatic adler_t adler_fold(input logic [21:0] value);
    return adler_t'(value[15:0]) + adler_t'({value[21:16], 4'd0}) - adler_t'(value[21:16]);
  endfunction

  function automatic logic [15:0] adler_final(input adler_t value);
    adler_t reduced;
    reduced = value;
    if (reduced >= adler_t'(AdlerMod)) reduced = reduced - adler_t'(AdlerMod);
    if (reduced >= adler_t'(AdlerMod)) reduced = reduced - adler_t'(AdlerMod);
    return reduced[15:0];
  endfunction

  // Place the extent: the history ends at end_i, and its last partial word is still in tail_i
  always_comb begin
    start_addr  = end_i - HistAddrW'(len_i);
    span        = (HistAddrW + 1)'(start_addr[3:0]) + (HistAddrW + 1)'(len_i);
    end_in_line = 5'(span[3:0]) + ((span[3:0] == '0) ? 5'd16 : 5'd0);
  end

  // Sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SaveIdle: if (start_i) state_d = SaveReq;
      SaveReq: begin
        if (ctx_req_ready_i) state_d = (req_q.len == '0) ? SaveEmpty : SaveRun;
      end
      SaveEmpty: if (beat_room) state_d = SaveSettle;
      SaveRun: if (go && c_valid_q && c_last_q) state_d = SaveSettle;
      SaveSettle: if (settle_q == '0) state_d = SaveIdle;
      default: state_d = SaveIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SaveIdle;
      base_q       <= '0;
      lead_q       <= '0;
      lines_q      <= '0;
      chunks_q     <= '0;
      last_n_q     <= '0;
      first_used_q <= '0;
      last_used_q  <= '0;
      tail_q       <= '0;
      tail_n_q     <= '0;
      tail_hi_q    <= 1'b0;
      req_q        <= '0;
      settle_q     <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == SaveIdle && start_i) begin
        base_q       <= start_addr[HistAddrW-1:4];
        lead_q       <= start_addr[3:0];
        lines_q      <= StepW'((span + (HistAddrW + 1)'(15)) >> 4);
        chunks_q     <= StepW'(((HistAddrW + 1)'(len_i) + (HistAddrW + 1)'(15)) >> 4);
        last_n_q     <= 5'(len_i[3:0]) + ((len_i[3:0] == '0) ? 5'd16 : 5'd0);
        first_used_q <= {1'b1, start_addr[3] == 1'b0};
        last_used_q  <= {end_in_line > 5'd8, 1'b1};
        tail_q       <= tail_i;
        tail_n_q     <= end_i[2:0];
        tail_hi_q    <= end_i[3];
        req_q        <= '{tag: tag_i, addr: addr_i, len: len_i};
      end
      if (state_d == SaveSettle && state_q != SaveSettle) begin
        settle_q <= 2'(SumSettle);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 2'd1;
      end
    end
  end

  assign busy_o          = state_q != SaveIdle;
  assign done_o          = state_q == SaveSettle && settle_q == '0;
  assign ctx_req_valid_o = state_q == SaveReq;
  assign ctx_req_o       = req_q;

  // Move every stage together while the beat FIFO has room, and read the next line as a step
  // enters the RAM output stage. A held stage reads its own line again.
  assign go              = beat_room;
  assign enter           = state_q == SaveRun && issue_q <= chunks_q && (go || !d_valid_q);
  assign rd_active_o     = state_q == SaveRun;
  assign rd_row_o        = base_q + RowW'(enter ? issue_q : d_step_q);

  // Put the partial last word in place of its stale RAM copy
  always_comb begin
    logic last_line;
    last_line = d_step_q == lines_q - StepW'(1);
    line      = {rd_data_i[1], rd_data_i[0]};
    if (last_line && tail_n_q != '0) begin
      for (int unsigned k = 0; k < 8; k++) begin
        if (3'(k) < tail_n_q) line[8*tail_hi_q+k] = tail_q[8*k+:8];
      end
    end
    used = 2'b11;
    if (d_step_q == '0) used = used & first_used_q;
    if (last_line) used = used & last_used_q;
    if (last_line && tail_n_q != '0) used[tail_hi_q] = 1'b0;
    if (d_step_q >= lines_q) used = '0;
  end

  assign pair = {line_q, prev_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q      <= '0;
      d_valid_q    <= 1'b0;
      d_step_q     <= '0;
      l_valid_q    <= 1'b0;
      l_step_q     <= '0;
      line_q       <= '0;
      prev_q       <= '0;
      c_valid_q    <= 1'b0;
      c_last_q     <= 1'b0;
      c_n_q        <= '0;
      chunk_q      <= '0;
      half_q       <= '0;
      half_valid_q <= 1'b0;
      uncorr_q     <= 1'b0;
      evt_q        <= '0;
    end else begin
      evt_q <= '0;
      if (state_q == SaveIdle) begin
        issue_q      <= '0;
        d_valid_q    <= 1'b0;
        l_valid_q    <= 1'b0;
        c_valid_q    <= 1'b0;
        half_valid_q <= 1'b0;
        if (start_i) uncorr_q <= 1'b0;
      end else begin
        if (enter) begin
          issue_q  <= issue_q + StepW'(1);
          d_step_q <= issue_q;
        end
        if (go || !d_valid_q) d_valid_q <= enter;

        if (go) begin
          // Take the line, counting ECC results only for words that hold saved bytes
          l_valid_q <= d_valid_q;
          if (d_valid_q) begin
            line_q              <= line;
            prev_q              <= line_q;
            l_step_q            <= d_step_q;
            evt_q.corrected     <= |(rd_corrected_i & used);
            evt_q.uncorrectable <= |(rd_uncorrectable_i & used);
            if (|(rd_uncorrectable_i & used)) uncorr_q <= 1'b1;
          end

          // Form chunk k from lines k and k + 1
          c_valid_q <= l_valid_q && l_step_q != '0;
          if (l_valid_q) begin
            chunk_q  <= pair[lead_q+:LineBytes];
            c_last_q <= l_step_q == chunks_q;
            c_n_q    <= (l_step_q == chunks_q) ? last_n_q : 5'd16;
          end

          // Pair the chunks into beats
          if (c_valid_q) begin
            if (c_last_q || half_valid_q) half_valid_q <= 1'b0;
            else half_valid_q <= 1'b1;
            if (!half_valid_q) half_q <= chunk_q;
          end
        end
      end
    end
  end

  always_comb begin
    beat      = '0;
    beat_push = 1'b0;
    if (state_q == SaveEmpty && beat_room) begin
      beat_push = 1'b1;
      beat.last = 1'b1;
    end
    if (state_q == SaveRun && go && c_valid_q && (c_last_q || half_valid_q)) begin
      beat_push   = 1'b1;
      beat.last   = c_last_q;
      beat.nbytes = BeatCntW'(c_n_q) + (half_valid_q ? BeatCntW'(LineBytes) : '0);
      beat.data   = half_valid_q ? {chunk_q, half_q} : AxiDataW'(chunk_q);
    end
    beat.err = ErrNone;
  end

  abz_fifo #(
      .T    (beat_t),
      .Depth(2)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_push),
      .in_ready_o (beat_room),
      .in_data_i  (beat),
      .out_valid_o(ctx_valid_o),
      .out_ready_i(ctx_ready_i),
      .out_data_o (ctx_o),
      .count_o    (beat_count)
  );

  // Adler-32 of 16 bytes a cycle. The chunk is shifted up so that the zero bytes below it add
  // nothing, as in the checksum unit.
  always_comb begin
    aligned    = chunk_q << (8 * (5'd16 - c_n_q));
    sum_d      = '0;
    weighted_d = '0;
    for (int unsigned p = 0; p < LineBytes; p++) begin
      sum_d      = sum_d + 12'(aligned[p]);
      weighted_d = weighted_d + 16'(aligned[p]) * 16'(LineBytes - p);
    end
  end

  assign b_sum = 22'(b_q) + 22'(a_q) * 22'(s_n_q) + 22'(s_weighted_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_q    <= 1'b0;
      s_n_q        <= '0;
      s_sum_q      <= '0;
      s_weighted_q <= '0;
      a_q          <= adler_t'(1);
      b_q          <= '0;
    end else begin
      s_valid_q <= state_q == SaveRun && go && c_valid_q;
      if (state_q == SaveRun && go && c_valid_q) begin
        s_n_q        <= c_n_q;
        s_sum_q      <= sum_d;
        s_weighted_q <= weighted_d;
      end
      if (state_q == SaveIdle) begin
        a_q <= adler_t'(1);
        b_q <= '0;
      end else if (s_valid_q) begin
        a_q <= adler_fold(22'(a_q) + 22'(s_sum_q));
        b_q <= adler_fold(b_sum);
      end
    end
  end

  assign adler32_o       = {adler_final(b_q), adler_final(a_q)};
  assign uncorrectable_o = uncorr_q;
  assign ecc_evt_o       = evt_q;

  // Checks
  `ABZ_ASSERT_HANDSHAKE(SaveReqHold_A, ctx_req_valid_o, ctx_req_ready_i, ctx_req_o)
  `ABZ_ASSERT_HANDSHAKE(SaveBeatHold_A, ctx_valid_o, ctx_ready_i, ctx_o)
  `ABZ_ASSERT(SaveStartIdle_A, start_i |-> state_q == SaveIdle)
  `ABZ_ASSERT(SaveLenBound_A, start_i |-> 32'(len_i) <= HistBytes)
  `ABZ_ASSERT(SaveBeatRoom_A, beat_push |-> beat_room)
  `ABZ_ASSERT(SaveBeatBound_A, beat_count <= 2'd2)
  `ABZ_ASSERT(SaveFullBeats_A, beat_push && !beat.last |-> beat.nbytes == BeatCntW'(BeatBytes))
  `ABZ_ASSERT(SaveSettled_A, done_o |-> !s_valid_q && !c_valid_q)
  `ABZ_ASSERT(SaveAdlerBound_A, a_q < adler_t'(2 * AdlerMod) && b_q < adler_t'(2 * AdlerMod))
  `ABZ_STATIC_ASSERT(SaveLineRows_A, HistBytes >= 32 && HistBytes <= HistoryBytes)
  `ABZ_COVER(SaveFullHistory_C, start_i && 32'(len_i) == HistBytes)
  `ABZ_COVER(SaveWraps_C, start_i && 32'(len_i) == HistBytes && end_i != '0)
  `ABZ_COVER(SaveEmpty_C, state_q == SaveEmpty && beat_room)

endmodule
