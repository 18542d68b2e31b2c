// Decompressor

`include "abz_assert.svh"

module abz_inflate
  import abz_pkg::*;
  import abz_inflate_pkg::*;
#(
    parameter int unsigned HistBytes = HistoryBytes,
    parameter int unsigned TabLanes  = TabBanks,
    parameter int unsigned SortLanes = TabSortLanes,
    parameter int unsigned ClLanes   = ClPerCycle
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      job_valid_i,
    output logic      job_ready_o,
    input  djob_t     job_i,
    input  logic      src_valid_i,
    output logic      src_ready_o,
    input  beat_t     src_i,
    output logic      dict_req_valid_o,
    input  logic      dict_req_ready_i,
    output dict_ref_t dict_req_o,
    input  logic      dict_valid_i,
    output logic      dict_ready_o,
    input  beat_t     dict_i,
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output beat_t     out_o,
    output logic      done_valid_o,
    input  logic      done_ready_i,
    output job_done_t done_o,
    input  ecc_inj_t  hist_ecc_inj_i,
    output ecc_evt_t  hist_ecc_evt_o,
    input  logic      tab_par_inj_i,
    output logic      tab_par_evt_o,
    output logic      ctx_req_valid_o,
    input  logic      ctx_req_ready_i,
    output ctx_req_t  ctx_req_o,
    output logic      ctx_valid_o,
    input  logic      ctx_ready_i,
    output beat_t     ctx_o
);

  `ABZ_ASSERT_RESET_SEEN
  localparam int unsigned FillW = $clog2(BeatBytes);
  localparam int unsigned CksumWait = 3;
  localparam int unsigned SeedDepth = 4;

  // Seeds and context of a job, from its take until its result
  typedef struct packed {
    logic [31:0] crc32;
    logic [31:0] adler32;
    logic [63:0] total_len;
    addr_t       ctx_addr;
  } seed_t;

  // Take a job only while the decoder is idle, which keeps the rule that a job's whole source is
  // taken before the next job is, and hold it in a register when the decoder cannot start it at
  // once. job_ready_o then depends on no field of job_i.
  logic                            held_q;
  djob_t                           held_job_q;
  djob_t                           dec_job;
  logic                            dec_valid;
  logic                            dec_ready;
  logic                            dec_take;
  logic                            dec_idle;
  seed_t                           seed_in;
  seed_t                           seed;
  logic                            seed_room;
  logic                            seed_valid;
  logic                            seed_pop;
  logic  [$clog2(SeedDepth+1)-1:0] seed_count;

  assign job_ready_o = !held_q && dec_idle;
  assign dec_job     = held_q ? held_job_q : job_i;
  assign dec_valid   = (held_q || job_valid_i) && seed_room;
  assign dec_take    = dec_valid && dec_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= 1'b0;
      held_job_q <= '0;
    end else if (job_valid_i && job_ready_o && !dec_take) begin
      held_q     <= 1'b1;
      held_job_q <= job_i;
    end else if (dec_take) begin
      held_q <= 1'b0;
    end
  end

  // Only a cont job carries seeds. Every other job starts a stream, whatever its fields hold.
  always_comb begin
    seed_in = '{
        crc32: 32'd0,
        adler32: 32'd1,
        total_len: 64'd0,
        ctx_addr: dec_job.stream.ctx_addr
    };
    if (dec_job.stream.cont) begin
      seed_in.crc32     = dec_job.stream.crc32;
      seed_in.adler32   = dec_job.stream.adler32;
      seed_in.total_len = dec_job.stream.total_len;
    end
  end

  abz_fifo #(
      .T    (seed_t),
      .Depth(SeedDepth)
  ) u_seed_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dec_take),
      .in_ready_o (seed_room),
      .in_data_i  (seed_in),
      .out_valid_o(seed_valid),
      .out_ready_i(seed_pop),
      .out_data_o (seed),
      .count_o    (seed_count)
  );

  logic      ending_q;
  logic      tok_valid;
  logic      tok_ready;
  token_t    tok;
  logic      chunk_valid;
  logic      chunk_ready;
  chunk_t    chunk;

  // Dictionary request of each job taken with one, and its open stream
  logic      dict_req_valid_q;
  dict_ref_t dict_req_q;
  logic      dict_busy_q;
  logic      dict_take;

  assign dict_take = dec_take && dec_job.dict.len != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dict_req_valid_q <= 1'b0;
      dict_req_q       <= '0;
      dict_busy_q      <= 1'b0;
    end else begin
      if (dict_take) begin
        dict_req_valid_q <= 1'b1;
        dict_req_q       <= dec_job.dict;
        dict_busy_q      <= 1'b1;
      end else if (dict_req_ready_i) begin
        dict_req_valid_q <= 1'b0;
      end
      if (dict_valid_i && dict_ready_o && dict_i.last) dict_busy_q <= 1'b0;
    end
  end

  assign dict_req_valid_o = dict_req_valid_q;
  assign dict_req_o       = dict_req_q;

  abz_inf_dec #(
      .TabLanes (TabLanes),
      .SortLanes(SortLanes),
      .ClLanes  (ClLanes)
  ) u_dec (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_valid_i  (dec_valid),
      .job_ready_o  (dec_ready),
      .job_i        (dec_job),
      .idle_o       (dec_idle),
      .dict_busy_i  (dict_busy_q),
      .src_valid_i  (src_valid_i),
      .src_ready_o  (src_ready_o),
      .src_i        (src_i),
      .tok_valid_o  (tok_valid),
      .tok_ready_i  (tok_ready),
      .tok_o        (tok),
      .tab_par_inj_i(tab_par_inj_i),
      .tab_par_evt_o(tab_par_evt_o)
  );

  abz_inf_copy #(
      .HistBytes(HistBytes)
  ) u_copy (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tok_valid_i    (tok_valid),
      .tok_ready_o    (tok_ready),
      .tok_i          (tok),
      .dict_valid_i   (dict_valid_i),
      .dict_ready_o   (dict_ready_o),
      .dict_i         (dict_i),
      .chunk_valid_o  (chunk_valid),
      .chunk_ready_i  (chunk_ready),
      .chunk_o        (chunk),
      .hist_ecc_inj_i (hist_ecc_inj_i),
      .hist_ecc_evt_o (hist_ecc_evt_o),
      .drained_i      (!ending_q),
      .ctx_addr_i     (seed.ctx_addr),
      .ctx_req_valid_o(ctx_req_valid_o),
      .ctx_req_ready_i(ctx_req_ready_i),
      .ctx_req_o      (ctx_req_o),
      .ctx_valid_o    (ctx_valid_o),
      .ctx_ready_i    (ctx_ready_i),
      .ctx_o          (ctx_o)
  );

  // Packer and completion
  logic      [ AxiDataW-1:0] acc_q;
  logic      [    FillW-1:0] fill_q;
  len_t                      produced_q;
  logic      [          1:0] wait_q;
  err_e                      end_err_q;
  len_t                      end_consumed_q;
  logic      [         31:0] end_check_q;
  logic      [         31:0] end_isize_q;
  framing_e                  end_framing_q;
  tag_t                      end_tag_q;
  logic                      end_open_q;
  logic                      end_ended_q;
  logic      [          2:0] end_bit_count_q;
  logic      [          6:0] end_bits_q;
  logic      [ DictLenW-1:0] end_hist_len_q;
  logic      [         31:0] end_hist_adler32_q;
  logic                      open_q;
  logic      [         31:0] isize;
  logic      [          1:0] out_count;
  logic      [          1:0] done_count;
  logic                      beat_push;
  beat_t                     beat;
  logic                      beat_ready;
  logic                      done_push;
  job_done_t                 done;
  logic                      done_fifo_ready;
  logic                      ck_clear;
  logic                      ck_valid;
  logic                      ck_valid_q;
  logic      [         63:0] ck_data_q;
  logic      [          3:0] ck_nbytes_q;
  logic      [         31:0] crc32;
  logic      [         31:0] adler32;
  logic      [AxiDataW+63:0] merged;
  logic                      full_beat;
  err_e                      final_err;

  always_comb begin
    merged      = {64'd0, acc_q} | ({{AxiDataW{1'b0}}, chunk.data} << {fill_q, 3'd0});
    full_beat   = (FillW + 1)'(fill_q) + (FillW + 1)'(chunk.nbytes) >= (FillW + 1)'(BeatBytes);
    chunk_ready = !ending_q && !chunk.last ? (!full_beat || beat_ready) : !ending_q;
    ck_valid    = chunk_valid && chunk_ready && !chunk.last && chunk.nbytes != '0;

    // Trailer check once the checksums have settled. ISIZE counts the whole stream.
    isize       = seed.total_len[31:0] + produced_q;
    final_err   = end_err_q;
    if (end_err_q == ErrNone && !end_open_q) begin
      if (end_framing_q == FrameZlib && adler32 != end_check_q) final_err = ErrChecksum;
      if (end_framing_q == FrameGzip && crc32 != end_check_q) final_err = ErrChecksum;
      else if (end_framing_q == FrameGzip && isize != end_isize_q) final_err = ErrIsize;
    end

    beat_push = 1'b0;
    beat      = '0;
    done_push = 1'b0;
    if (chunk_valid && chunk_ready && !chunk.last && full_beat) begin
      beat_push   = 1'b1;
      beat.data   = merged[AxiDataW-1:0];
      beat.nbytes = BeatCntW'(BeatBytes);
      beat.err    = ErrNone;
    end
    if (ending_q && wait_q == 2'(CksumWait - 1) && beat_ready && done_fifo_ready) begin
      beat_push   = 1'b1;
      beat.data   = acc_q;
      beat.nbytes = BeatCntW'(fill_q);
      beat.last   = 1'b1;
      beat.err    = final_err;
      done_push   = 1'b1;
    end

    done.tag = end_tag_q;
    done.err = final_err;
    done.bytes_consumed = end_consumed_q;
    done.bytes_produced = produced_q;
    done.crc32 = crc32;
    done.adler32 = adler32;
    done.stream = '{
        total_len: seed.total_len + 64'(produced_q),
        hist_len: end_hist_len_q,
        hist_adler32: end_hist_adler32_q,
        ended: end_ended_q,
        bit_count: end_bit_count_q,
        bits: end_bits_q
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q              <= '0;
      fill_q             <= '0;
      produced_q         <= '0;
      ending_q           <= 1'b0;
      wait_q             <= '0;
      end_err_q          <= ErrNone;
      end_consumed_q     <= '0;
      end_check_q        <= '0;
      end_isize_q        <= '0;
      end_framing_q      <= FrameRaw;
      end_tag_q          <= '0;
      end_open_q         <= 1'b0;
      end_ended_q        <= 1'b0;
      end_bit_count_q    <= '0;
      end_bits_q         <= '0;
      end_hist_len_q     <= '0;
      end_hist_adler32_q <= '0;
    end else begin
      if (chunk_valid && chunk_ready) begin
        if (chunk.last) begin
          ending_q           <= 1'b1;
          wait_q             <= '0;
          end_err_q          <= chunk.err;
          end_consumed_q     <= chunk.consumed;
          end_check_q        <= chunk.check;
          end_isize_q        <= chunk.isize;
          end_framing_q      <= chunk.framing;
          end_tag_q          <= chunk.tag;
          end_open_q         <= chunk.open;
          end_ended_q        <= chunk.ended;
          end_bit_count_q    <= chunk.bit_count;
          end_bits_q         <= chunk.bits;
          end_hist_len_q     <= chunk.hist_len;
          end_hist_adler32_q <= chunk.hist_adler32;
        end else begin
          acc_q      <= full_beat ? AxiDataW'(merged[AxiDataW+:64]) : merged[AxiDataW-1:0];
          fill_q     <= FillW'(fill_q + FillW'(chunk.nbytes));
          produced_q <= produced_q + len_t'(chunk.nbytes);
        end
      end
      if (ending_q && wait_q != 2'(CksumWait - 1)) wait_q <= wait_q + 2'd1;
      if (done_push) begin
        ending_q   <= 1'b0;
        acc_q      <= '0;
        fill_q     <= '0;
        produced_q <= '0;
      end
    end
  end

  // Register the checksum input, because the history read, SECDED decode and merge leave no
  // time for the CRC input stage in the same cycle. The last data word then settles in crc32
  // one wait cycle later, which CksumWait still covers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ck_valid_q  <= 1'b0;
      ck_data_q   <= '0;
      ck_nbytes_q <= '0;
    end else begin
      ck_valid_q <= ck_valid;
      if (ck_valid) begin
        ck_data_q   <= chunk.data;
        ck_nbytes_q <= chunk.nbytes;
      end
    end
  end

  // Start each job's checksums from its seeds once the job before has its result
  assign ck_clear = seed_valid && !open_q;
  assign seed_pop = done_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (done_push) begin
      open_q <= 1'b0;
    end else if (ck_clear) begin
      open_q <= 1'b1;
    end
  end

  abz_cksum u_cksum (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (ck_clear),
      .crc32_seed_i  (seed.crc32),
      .adler32_seed_i(seed.adler32),
      .valid_i       (ck_valid_q),
      .data_i        (ck_data_q),
      .nbytes_i      (ck_nbytes_q),
      .crc32_o       (crc32),
      .adler32_o     (adler32)
  );

  // Two-entry FIFOs stay in flops, because abz_fifo_ram holds its first three entries there too
  abz_fifo #(
      .T    (beat_t),
      .Depth(2)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_push),
      .in_ready_o (beat_ready),
      .in_data_i  (beat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (out_count)
  );

  abz_fifo #(
      .T    (job_done_t),
      .Depth(2)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (done_push),
      .in_ready_o (done_fifo_ready),
      .in_data_i  (done),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o (done_o),
      .count_o    (done_count)
  );

  // Checks
  `ABZ_ASSERT_HANDSHAKE(InfOutHold_A, out_valid_o, out_ready_i, out_o)
  `ABZ_ASSERT_HANDSHAKE(InfDoneHold_A, done_valid_o, done_ready_i, done_o)
  `ABZ_ASSERT_HANDSHAKE(InfSrcHold_A, src_valid_i, src_ready_o, src_i)
  `ABZ_ASSERT_HANDSHAKE(InfDictReqHold_A, dict_req_valid_o, dict_req_ready_i, dict_req_o)
  `ABZ_ASSERT_HANDSHAKE(InfDictHold_A, dict_valid_i, dict_ready_o, dict_i)
  `ABZ_ASSERT(InfDictOneOpen_A, dict_take |-> !dict_busy_q)
  `ABZ_ASSERT(InfDictRequested_A, dict_valid_i |-> dict_busy_q)
  `ABZ_ASSERT(InfBeatRoom_A, beat_push |-> beat_ready)
  `ABZ_ASSERT(InfDoneRoom_A, done_push |-> done_fifo_ready)
  `ABZ_ASSERT(InfFullBeats_A, beat_push && !beat.last |-> beat.nbytes == BeatCntW'(BeatBytes))
  `ABZ_ASSERT(InfChunkBound_A, chunk_valid |-> chunk.nbytes <= 4'd8)
  `ABZ_ASSERT(InfOutFifoBound_A, out_count <= 2'd2)
  `ABZ_ASSERT(InfDoneFifoBound_A, done_count <= 2'd2)
  `ABZ_ASSERT(InfDoneAfterLast_A, done_push |-> beat_push && beat.last)
  `ABZ_ASSERT(InfFillBound_A, ending_q |-> wait_q < 2'(CksumWait))
  `ABZ_ASSERT(InfCksumDrained_A, ending_q |-> !ck_valid_q)
  `ABZ_STATIC_ASSERT(InfCksumWait_A, CksumWait >= 2 && CksumWait <= 4)
  `ABZ_ASSERT_HANDSHAKE(InfJobHold_A, job_valid_i, job_ready_o, job_i)
  `ABZ_ASSERT_HANDSHAKE(InfCtxReqHold_A, ctx_req_valid_o, ctx_req_ready_i, ctx_req_o)
  `ABZ_ASSERT_HANDSHAKE(InfCtxHold_A, ctx_valid_o, ctx_ready_i, ctx_o)
  `ABZ_ASSERT(InfSeedBound_A, seed_count <= ($clog2(SeedDepth + 1))'(SeedDepth))
  `ABZ_ASSERT(InfCksumSeeded_A, ck_valid |-> open_q || ck_clear)
  `ABZ_ASSERT(InfDoneSeeded_A, done_push |-> open_q && seed_valid)

endmodule
