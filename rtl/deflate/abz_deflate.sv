// Compressor

`include "abz_assert.svh"

module abz_deflate
  import abz_pkg::*;
  import abz_enc_pkg::*;
  import abz_lz_match_pkg::save_res_t;
(
    input logic clk_i,
    input logic rst_ni,

    // Jobs and their source bytes
    input  logic  job_valid_i,
    output logic  job_ready_o,
    input  cjob_t job_i,
    input  logic  src_valid_i,
    output logic  src_ready_o,
    input  beat_t src_i,

    // Compressed stream and job results
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output beat_t     out_o,
    output logic      done_valid_o,
    input  logic      done_ready_i,
    output job_done_t done_o,

    // History of each job that saves its stream context
    output logic     ctx_req_valid_o,
    input  logic     ctx_req_ready_i,
    output ctx_req_t ctx_req_o,
    output logic     ctx_valid_o,
    input  logic     ctx_ready_i,
    output beat_t    ctx_o,

    // Integrity
    input  ecc_inj_t win_ecc_inj_i,
    input  ecc_inj_t hash_ecc_inj_i,
    input  ecc_inj_t link_ecc_inj_i,
    input  ecc_inj_t raw_ecc_inj_i,
    input  ecc_inj_t match_ecc_inj_i,
    output ecc_evt_t win_ecc_evt_o,
    output ecc_evt_t hash_ecc_evt_o,
    output ecc_evt_t raw_ecc_evt_o,
    output ecc_evt_t match_ecc_evt_o
);

  `ABZ_ASSERT_RESET_SEEN
  localparam int unsigned JobDepth = 4;
  localparam int unsigned SumDepth = 8;
  localparam int unsigned SumCntW = $clog2(SumDepth + 1);
  localparam int unsigned SumDelay = 2;
  // More jobs than this never lie between the match finder's input and the encoder's flush, so a
  // job is never held back for want of room
  localparam int unsigned DictDepth = 16;
  localparam int unsigned DictCntW = $clog2(DictDepth + 1);
  // The match finder reports a job's dictionary sum while at most about six jobs wait for theirs
  localparam int unsigned HeadDepth = 8;
  // Jobs between the group stream's job end and the encoder's result, beyond the sum queue and the
  // encoder's four result slots
  localparam int unsigned EndDepth = 16;
  localparam int unsigned EndCntW = $clog2(EndDepth + 1);

  // Send each job to the match finder and the token buffer together
  logic                           lz_job_valid;
  logic                           lz_job_ready;
  logic                           jq_in_ready;
  logic                           jq_valid;
  logic                           jq_ready;
  cjob_t                          jq_data;
  logic  [$clog2(JobDepth+1)-1:0] jq_count;
  logic                           dict_room;
  logic                           head_room;
  logic                           fork_room;

  assign fork_room    = jq_in_ready && dict_room && head_room;
  assign job_ready_o  = lz_job_ready && fork_room;
  assign lz_job_valid = job_valid_i && fork_room;

  abz_fifo #(
      .T    (cjob_t),
      .Depth(JobDepth)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_valid_i && lz_job_ready && dict_room && head_room),
      .in_ready_o (jq_in_ready),
      .in_data_i  (job_i),
      .out_valid_o(jq_valid),
      .out_ready_i(jq_ready),
      .out_data_o (jq_data),
      .count_o    (jq_count)
  );

  // Match finder
  logic             grp_valid;
  logic             grp_ready;
  lz_group_t        grp;
  logic             tb_grp_ready;
  logic             dict_sum_valid;
  logic             dict_sum_used;
  logic             dict_sum_fail;
  logic      [31:0] dict_sum;
  logic             save_valid;
  logic             save_ready;
  save_res_t        save;

  abz_lz_match u_lz_match (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_valid_i     (lz_job_valid),
      .job_ready_o     (lz_job_ready),
      .job_i           (job_i),
      .src_valid_i     (src_valid_i),
      .src_ready_o     (src_ready_o),
      .src_i           (src_i),
      .grp_valid_o     (grp_valid),
      .grp_ready_i     (grp_ready),
      .grp_o           (grp),
      .dict_sum_valid_o(dict_sum_valid),
      .dict_sum_used_o (dict_sum_used),
      .dict_sum_fail_o (dict_sum_fail),
      .dict_sum_o      (dict_sum),
      .ctx_req_valid_o (ctx_req_valid_o),
      .ctx_req_ready_i (ctx_req_ready_i),
      .ctx_req_o       (ctx_req_o),
      .ctx_valid_o     (ctx_valid_o),
      .ctx_ready_i     (ctx_ready_i),
      .ctx_o           (ctx_o),
      .save_valid_o    (save_valid),
      .save_ready_i    (save_ready),
      .save_o          (save),
      .win_ecc_inj_i   (win_ecc_inj_i),
      .hash_ecc_inj_i  (hash_ecc_inj_i),
      .link_ecc_inj_i  (link_ecc_inj_i),
      .win_ecc_evt_o   (win_ecc_evt_o),
      .hash_ecc_evt_o  (hash_ecc_evt_o)
  );

  // Source checksums on the group stream
  logic                grp_take;
  logic                grp_job_end;
  logic                job_first_q;
  len_t                job_bytes_q;
  logic [SumDelay-1:0] sum_dly_q;
  len_t [SumDelay-1:0] sum_bytes_q;
  logic [        31:0] crc32;
  logic [        31:0] adler32;
  logic [        31:0] crc32_seed;
  logic [        31:0] adler32_seed;
  logic                sum_in_ready;
  logic [ SumCntW-1:0] sum_count;
  logic [ SumCntW-1:0] sum_pending;
  logic                sum_room;
  logic [ EndCntW-1:0] end_count;
  logic                end_room;

  assign grp_job_end  = grp.job_last || (grp.err != ErrNone);
  assign sum_pending  = SumCntW'(sum_dly_q[0]) + SumCntW'(sum_dly_q[1]);
  assign sum_room     = (sum_count + sum_pending) < SumCntW'(SumDepth);
  assign end_room     = (end_count + EndCntW'(sum_pending)) < EndCntW'(EndDepth);
  assign grp_ready    = tb_grp_ready && sum_room && end_room;
  assign grp_take     = grp_valid && grp_ready;

  // Take the seeds of a cont job only, so that a job whose stream fields are all zero still
  // starts from the plain values
  assign crc32_seed   = jq_data.stream.cont ? jq_data.stream.crc32 : 32'd0;
  assign adler32_seed = jq_data.stream.cont ? jq_data.stream.adler32 : 32'd1;

  abz_cksum u_cksum (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (grp_take && job_first_q),
      .crc32_seed_i  (crc32_seed),
      .adler32_seed_i(adler32_seed),
      .valid_i       (grp_take),
      .data_i        (grp.bytes),
      .nbytes_i      (4'(grp.nbytes)),
      .crc32_o       (crc32),
      .adler32_o     (adler32)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_first_q <= 1'b1;
      job_bytes_q <= '0;
      sum_dly_q   <= '0;
      sum_bytes_q <= '0;
    end else begin
      sum_dly_q      <= {sum_dly_q[0], grp_take && grp_job_end};
      sum_bytes_q[1] <= sum_bytes_q[0];
      sum_bytes_q[0] <= (job_first_q ? '0 : job_bytes_q) + len_t'(grp.nbytes);
      if (grp_take) begin
        job_first_q <= grp_job_end;
        job_bytes_q <= (job_first_q ? '0 : job_bytes_q) + len_t'(grp.nbytes);
      end
    end
  end

  // Stream length and save flag of each job, kept for its result
  typedef struct packed {
    logic        save;
    logic [63:0] total_len;
  } job_end_t;

  logic     [63:0] total_seed_q;
  logic            end_save_q;
  job_end_t        end_in_q;
  logic            end_in_ready;
  logic            end_valid;
  logic            end_ready;
  job_end_t        end_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_seed_q <= '0;
      end_save_q   <= 1'b0;
      end_in_q     <= '0;
    end else begin
      if (grp_take && grp_job_end) begin
        total_seed_q <= jq_data.stream.cont ? jq_data.stream.total_len : '0;
        end_save_q   <= jq_data.stream.save;
      end
      if (sum_dly_q[0]) begin
        end_in_q.save      <= end_save_q;
        end_in_q.total_len <= total_seed_q + 64'(sum_bytes_q[0]);
      end
    end
  end

  abz_fifo #(
      .T    (job_end_t),
      .Depth(EndDepth)
  ) u_end_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sum_dly_q[1]),
      .in_ready_o (end_in_ready),
      .in_data_i  (end_in_q),
      .out_valid_o(end_valid),
      .out_ready_i(end_ready),
      .out_data_o (end_head),
      .count_o    (end_count)
  );

  // Job summaries wait here for the encoder to reach the job end
  job_sum_t sum_in;
  logic     sum_valid;
  logic     sum_ready;
  job_sum_t sum;

  always_comb begin
    sum_in.crc32          = crc32;
    sum_in.adler32        = adler32;
    sum_in.bytes_consumed = sum_bytes_q[1];
  end

  abz_fifo #(
      .T    (job_sum_t),
      .Depth(SumDepth)
  ) u_sum_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sum_dly_q[1]),
      .in_ready_o (sum_in_ready),
      .in_data_i  (sum_in),
      .out_valid_o(sum_valid),
      .out_ready_i(sum_ready),
      .out_data_o (sum),
      .count_o    (sum_count)
  );

  // Stream fields of each job wait here for its dictionary sum
  typedef struct packed {
    effort_t     effort;
    logic        cont;
    logic        more;
    logic [31:0] hist_adler32;
    logic [63:0] total_len;
  } job_stream_t;

  job_stream_t                           head_in;
  logic                                  head_valid;
  job_stream_t                           head;
  logic        [$clog2(HeadDepth+1)-1:0] head_count;
  logic        [                   31:0] primed_sum;

  assign head_in = '{
          effort: job_i.effort,
          cont: job_i.stream.cont,
          more: job_i.stream.more,
          hist_adler32: job_i.stream.hist_adler32,
          total_len: job_i.stream.cont ? job_i.stream.total_len : '0
      };

  abz_fifo #(
      .T    (job_stream_t),
      .Depth(HeadDepth)
  ) u_head_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_valid_i && job_ready_o),
      .in_ready_o (head_room),
      .in_data_i  (head_in),
      .out_valid_o(head_valid),
      .out_ready_i(dict_sum_valid),
      .out_data_o (head),
      .count_o    (head_count)
  );

  // Dictionary sums wait here for the encoder's job header. The match finder reports one for
  // every job once its dictionary is in, so each job is taken only with an entry kept for it.
  logic                     dict_in_ready;
  logic                     dict_valid;
  logic                     dict_ready;
  job_head_t                dict_in;
  job_head_t                dict_head;
  logic      [DictCntW-1:0] dict_count;
  logic      [DictCntW-1:0] dict_owed_q;

  // Compare a cont job's primed history with its context. A failed history read leaves the
  // compare out, so that its DICT_READ is not taken over by CTX.
  assign primed_sum = dict_sum_used ? dict_sum : 32'd1;
  assign dict_in = '{
          used: dict_sum_used,
          adler32: dict_sum,
          effort: head.effort,
          cont: head.cont,
          more: head.more,
          ctx_bad: head.cont && !dict_sum_fail && (primed_sum != head.hist_adler32),
          total_len: head.total_len
      };
  assign dict_room = (dict_count + dict_owed_q) < DictCntW'(DictDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dict_owed_q <= '0;
    end else begin
      dict_owed_q <= dict_owed_q + DictCntW'(job_valid_i && job_ready_o)
                   - DictCntW'(dict_sum_valid);
    end
  end

  abz_fifo #(
      .T    (job_head_t),
      .Depth(DictDepth)
  ) u_dict_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dict_sum_valid),
      .in_ready_o (dict_in_ready),
      .in_data_i  (dict_in),
      .out_valid_o(dict_valid),
      .out_ready_i(dict_ready),
      .out_data_o (dict_head),
      .count_o    (dict_count)
  );

  // Token buffer
  logic                       blk_valid;
  logic                       blk_ready;
  blk_info_t                  blk;
  logic                       hist_rd_en;
  logic      [LitLenSymW-1:0] hist_rd_ll_sym;
  logic      [  DistSymW-1:0] hist_rd_dist_sym;
  logic      [     FreqW-1:0] hist_rd_ll_cnt;
  logic      [     FreqW-1:0] hist_rd_dist_cnt;
  logic                       hist_release;
  logic                       raw_rd_en;
  logic      [  RawAddrW-1:0] raw_rd_addr;
  logic      [   RawRowW-1:0] raw_rd_data;
  logic                       raw_rd_uncorr;
  logic                       match_rd_en;
  logic      [MatchAddrW-1:0] match_rd_addr;
  tok_row_t                   match_rd_data;
  logic                       match_rd_uncorr;
  logic      [   RawPtrW-1:0] raw_free_ptr;
  logic      [ MatchPtrW-1:0] match_free_ptr;

  abz_tok_buf u_tok_buf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_valid_i       (jq_valid),
      .job_ready_o       (jq_ready),
      .job_i             (jq_data),
      .grp_valid_i       (grp_valid && sum_room && end_room),
      .grp_ready_o       (tb_grp_ready),
      .grp_i             (grp),
      .blk_valid_o       (blk_valid),
      .blk_ready_i       (blk_ready),
      .blk_o             (blk),
      .hist_rd_en_i      (hist_rd_en),
      .hist_rd_ll_sym_i  (hist_rd_ll_sym),
      .hist_rd_dist_sym_i(hist_rd_dist_sym),
      .hist_rd_ll_cnt_o  (hist_rd_ll_cnt),
      .hist_rd_dist_cnt_o(hist_rd_dist_cnt),
      .hist_release_i    (hist_release),
      .raw_rd_en_i       (raw_rd_en),
      .raw_rd_addr_i     (raw_rd_addr),
      .raw_rd_data_o     (raw_rd_data),
      .raw_rd_uncorr_o   (raw_rd_uncorr),
      .match_rd_en_i     (match_rd_en),
      .match_rd_addr_i   (match_rd_addr),
      .match_rd_data_o   (match_rd_data),
      .match_rd_uncorr_o (match_rd_uncorr),
      .raw_free_ptr_i    (raw_free_ptr),
      .match_free_ptr_i  (match_free_ptr),
      .raw_ecc_inj_i     (raw_ecc_inj_i),
      .match_ecc_inj_i   (match_ecc_inj_i),
      .raw_ecc_evt_o     (raw_ecc_evt_o),
      .match_ecc_evt_o   (match_ecc_evt_o)
  );

  // Tree builder
  logic     [1:0] cb_full;
  logic           cb_wr_valid;
  cb_wr_t         cb_wr;
  logic           cb_done_valid;
  cb_done_t       cb_done;

  abz_huff_tree u_huff_tree (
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

  // Encoder
  logic      enc_done_valid;
  logic      enc_done_ready;
  job_done_t enc_done;

  abz_enc u_enc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cb_full_o        (cb_full),
      .cb_wr_valid_i    (cb_wr_valid),
      .cb_wr_i          (cb_wr),
      .cb_done_valid_i  (cb_done_valid),
      .cb_done_i        (cb_done),
      .raw_rd_en_o      (raw_rd_en),
      .raw_rd_addr_o    (raw_rd_addr),
      .raw_rd_data_i    (raw_rd_data),
      .raw_rd_uncorr_i  (raw_rd_uncorr),
      .match_rd_en_o    (match_rd_en),
      .match_rd_addr_o  (match_rd_addr),
      .match_rd_data_i  (match_rd_data),
      .match_rd_uncorr_i(match_rd_uncorr),
      .raw_free_ptr_o   (raw_free_ptr),
      .match_free_ptr_o (match_free_ptr),
      .sum_valid_i      (sum_valid),
      .sum_ready_o      (sum_ready),
      .sum_i            (sum),
      .dict_valid_i     (dict_valid),
      .dict_ready_o     (dict_ready),
      .dict_i           (dict_head),
      .out_valid_o      (out_valid_o),
      .out_ready_i      (out_ready_i),
      .out_o            (out_o),
      .done_valid_o     (enc_done_valid),
      .done_ready_i     (enc_done_ready),
      .done_o           (enc_done)
  );

  // Complete each result with the job's stream length and its saved history. A double-bit error
  // in a saved window word fails a job that has no error of its own.
  logic done_ok;

  assign done_ok        = end_valid && (!end_head.save || save_valid);
  assign done_valid_o   = enc_done_valid && done_ok;
  assign enc_done_ready = done_ready_i && done_ok;
  assign end_ready      = done_valid_o && done_ready_i;
  assign save_ready     = end_ready && end_head.save;

  always_comb begin
    done_o                     = enc_done;
    done_o.stream              = '0;
    done_o.stream.total_len    = end_head.total_len;
    done_o.stream.hist_adler32 = 32'd1;
    if (end_head.save) begin
      done_o.stream.hist_len     = save.hist_len;
      done_o.stream.hist_adler32 = save.hist_adler32;
      if (save.ecc_err && (enc_done.err == ErrNone)) begin
        done_o.err = ErrEccUncorr;
      end
    end
  end

  // Checks
  `ABZ_ASSERT_HANDSHAKE(JobInHandshake_A, job_valid_i, job_ready_o, job_i)
  `ABZ_ASSERT_HANDSHAKE(SrcInHandshake_A, src_valid_i, src_ready_o, src_i)
  `ABZ_ASSERT_HANDSHAKE(OutHandshake_A, out_valid_o, out_ready_i, out_o)
  `ABZ_ASSERT_HANDSHAKE(DoneHandshake_A, done_valid_o, done_ready_i, done_o)
  `ABZ_ASSERT_HANDSHAKE(GroupHandshake_A, grp_valid, grp_ready, grp)
  `ABZ_ASSERT_HANDSHAKE(BlockHandshake_A, blk_valid, blk_ready, blk)
  `ABZ_ASSERT(JobQueueRange_A, jq_count <= ($clog2(JobDepth + 1))'(JobDepth))
  `ABZ_ASSERT(SumRoom_A, sum_dly_q[1] |-> sum_in_ready)
  `ABZ_ASSERT(SumAtJobEnd_A, sum_ready |-> sum_valid)
  `ABZ_ASSERT(JobForkTogether_A, job_valid_i && job_ready_o |-> lz_job_ready && jq_in_ready)
  `ABZ_ASSERT(DictRoom_A, dict_sum_valid |-> dict_in_ready)
  `ABZ_ASSERT(DictOwed_A, dict_sum_valid |-> dict_owed_q != '0)
  `ABZ_COVER(ContHistoryBad_C, dict_sum_valid && dict_in.ctx_bad)
  `ABZ_COVER(ContHistoryReadFailed_C, dict_sum_valid && head.cont && dict_sum_fail)
  `ABZ_ASSERT(DictAtFlush_A, dict_ready |-> dict_valid)
  `ABZ_ASSERT(DictNeverHolds_A, job_valid_i && lz_job_ready && jq_in_ready |-> dict_room)
  `ABZ_ASSERT(HeadOwed_A, head_count == ($clog2(HeadDepth + 1))'(dict_owed_q))
  `ABZ_ASSERT(HeadAtSum_A, dict_sum_valid |-> head_valid)
  `ABZ_ASSERT(HeadNeverHolds_A, job_valid_i && lz_job_ready && jq_in_ready |-> head_room)
  `ABZ_ASSERT(EndRoom_A, sum_dly_q[1] |-> end_in_ready)
  `ABZ_ASSERT(EndNeverHolds_A, grp_valid && tb_grp_ready && sum_room |-> end_room)
  `ABZ_ASSERT(EndAtDone_A, enc_done_valid |-> end_valid)
  `ABZ_ASSERT_HANDSHAKE(CtxReqHandshake_A, ctx_req_valid_o, ctx_req_ready_i, ctx_req_o)
  `ABZ_ASSERT_HANDSHAKE(CtxHandshake_A, ctx_valid_o, ctx_ready_i, ctx_o)

endmodule
