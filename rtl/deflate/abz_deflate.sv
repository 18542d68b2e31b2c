// Compressor

`include "abz_assert.svh"

module abz_deflate
  import abz_pkg::*;
  import abz_enc_pkg::*;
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

    // Integrity
    input  ecc_inj_t win_ecc_inj_i,
    input  ecc_inj_t hash_ecc_inj_i,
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

  // Send each job to the match finder and the token buffer together
  logic                           lz_job_valid;
  logic                           lz_job_ready;
  logic                           jq_in_ready;
  logic                           jq_valid;
  logic                           jq_ready;
  cjob_t                          jq_data;
  logic  [$clog2(JobDepth+1)-1:0] jq_count;
  logic                           dict_room;

  assign job_ready_o  = lz_job_ready && jq_in_ready && dict_room;
  assign lz_job_valid = job_valid_i && jq_in_ready && dict_room;

  abz_fifo #(
      .T    (cjob_t),
      .Depth(JobDepth)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_valid_i && lz_job_ready && dict_room),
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
  logic      [31:0] dict_sum;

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
      .dict_sum_o      (dict_sum),
      .win_ecc_inj_i   (win_ecc_inj_i),
      .hash_ecc_inj_i  (hash_ecc_inj_i),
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
  logic                sum_in_ready;
  logic [ SumCntW-1:0] sum_count;
  logic [ SumCntW-1:0] sum_pending;
  logic                sum_room;

  assign grp_job_end = grp.job_last || (grp.err != ErrNone);
  assign sum_pending = SumCntW'(sum_dly_q[0]) + SumCntW'(sum_dly_q[1]);
  assign sum_room    = (sum_count + sum_pending) < SumCntW'(SumDepth);
  assign grp_ready   = tb_grp_ready && sum_room;
  assign grp_take    = grp_valid && grp_ready;

  abz_cksum u_cksum (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (grp_take && job_first_q),
      .crc32_seed_i  (32'd0),
      .adler32_seed_i(32'd1),
      .valid_i  (grp_take),
      .data_i   (grp.bytes),
      .nbytes_i (4'(grp.nbytes)),
      .crc32_o  (crc32),
      .adler32_o(adler32)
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

  // Dictionary sums wait here for the encoder's job header. The match finder reports one for
  // every job once its dictionary is in, so each job is taken only with an entry kept for it.
  logic                     dict_in_ready;
  logic                     dict_valid;
  logic                     dict_ready;
  job_head_t                dict_in;
  job_head_t                dict_head;
  logic      [DictCntW-1:0] dict_count;
  logic      [DictCntW-1:0] dict_owed_q;

  assign dict_in   = '{used: dict_sum_used, adler32: dict_sum, cont: 1'b0, more: 1'b0, ctx_bad: 1'b0,
                      total_len: '0};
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
      .grp_valid_i       (grp_valid && sum_room),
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
      .done_valid_o     (done_valid_o),
      .done_ready_i     (done_ready_i),
      .done_o           (done_o)
  );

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
  `ABZ_ASSERT(DictAtFlush_A, dict_ready |-> dict_valid)
  `ABZ_ASSERT(DictNeverHolds_A, job_valid_i && lz_job_ready && jq_in_ready |-> dict_room)

endmodule
