// Verify path between the datapaths

module abz_verify
  import abz_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    // Compress jobs, command processor to compressor
    input  logic      cjob_valid_i,
    output logic      cjob_ready_o,
    input  cjob_t     cjob_i,
    output logic      def_job_valid_o,
    input  logic      def_job_ready_i,
    output cjob_t     def_job_o,
    // Compressor output and results
    input  logic      def_out_valid_i,
    output logic      def_out_ready_o,
    input  beat_t     def_out_i,
    input  logic      def_done_valid_i,
    output logic      def_done_ready_o,
    input  job_done_t def_done_i,
    // Compressor output and results, to the write engine and command processor
    output logic      cout_valid_o,
    input  logic      cout_ready_i,
    output beat_t     cout_o,
    output logic      cdone_valid_o,
    input  logic      cdone_ready_i,
    output job_done_t cdone_o,
    // Decompress jobs and their source
    input  logic      djob_valid_i,
    output logic      djob_ready_o,
    input  djob_t     djob_i,
    input  logic      dsrc_valid_i,
    output logic      dsrc_ready_o,
    input  beat_t     dsrc_i,
    // Decompressor inputs
    output logic      inf_job_valid_o,
    input  logic      inf_job_ready_i,
    output djob_t     inf_job_o,
    output logic      inf_src_valid_o,
    input  logic      inf_src_ready_i,
    output beat_t     inf_src_o,
    // Decompressor output and results
    input  logic      inf_out_valid_i,
    output logic      inf_out_ready_o,
    input  beat_t     inf_out_i,
    input  logic      inf_done_valid_i,
    output logic      inf_done_ready_o,
    input  job_done_t inf_done_i,
    // Decompressor output and results, to the write engine and command processor
    output logic      dout_valid_o,
    input  logic      dout_ready_i,
    output beat_t     dout_o,
    output logic      ddone_valid_o,
    input  logic      ddone_ready_i,
    output job_done_t ddone_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned JobDepth = 8;
  localparam int unsigned StreamDepth = 8;
  localparam int unsigned OwnerDepth = 4;
  localparam int unsigned ParkDepth = 4;
  localparam int unsigned ResultDepth = 2;

  // Stream fields the inflate pass needs. It saves no context.
  typedef struct packed {
    logic        cont;
    logic        more;
    logic [31:0] crc32;
    logic [31:0] adler32;
    logic [63:0] total_len;
    logic [31:0] hist_adler32;
  } pass_stream_t;

  // Compress job as the verify path keeps it
  typedef struct packed {
    logic         verify;
    tag_t         tag;
    framing_e     framing;
    len_t         src_len;
    dict_ref_t    dict;
    pass_stream_t stream;
  } job_info_t;

  // Compress jobs in compressor order
  logic                               info_push;
  logic                               info_ready;
  logic                               info_valid;
  logic                               info_pop;
  job_info_t                          info_in;
  job_info_t                          info;
  logic      [$clog2(JobDepth+1)-1:0] info_count;
  logic      [           NumTags-1:0] verify_tag_q;

  assign info_in = '{
          verify: cjob_i.verify,
          tag: cjob_i.tag,
          framing: cjob_i.framing,
          src_len: cjob_i.src_len,
          dict: cjob_i.dict,
          stream: '{
              cont: cjob_i.stream.cont,
              more: cjob_i.stream.more,
              crc32: cjob_i.stream.crc32,
              adler32: cjob_i.stream.adler32,
              total_len: cjob_i.stream.total_len,
              hist_adler32: cjob_i.stream.hist_adler32
          }
      };
  assign def_job_valid_o = cjob_valid_i && info_ready;
  assign def_job_o = cjob_i;
  assign cjob_ready_o = def_job_ready_i && info_ready;
  assign info_push = cjob_valid_i && cjob_ready_o;

  abz_fifo #(
      .T    (job_info_t),
      .Depth(JobDepth)
  ) u_info_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (info_push),
      .in_ready_o (info_ready),
      .in_data_i  (info_in),
      .out_valid_o(info_valid),
      .out_ready_i(info_pop),
      .out_data_o (info),
      .count_o    (info_count)
  );

  // Remember which live tags verify
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verify_tag_q <= '0;
    end else if (info_push) begin
      verify_tag_q[cjob_i.tag] <= cjob_i.verify;
    end
  end

  // Tee the compressed beats of verify jobs
  logic                                  tee_verify;
  logic                                  stream_push;
  logic                                  stream_ready;
  logic                                  stream_valid;
  logic                                  stream_pop;
  beat_t                                 stream_beat;
  logic      [$clog2(StreamDepth+1)-1:0] stream_count;
  logic                                  first_q;
  logic                                  head_push;
  job_info_t                             head_in;
  logic                                  head_ready;
  logic                                  head_valid;
  logic                                  head_pop;
  job_info_t                             head;
  logic      [$clog2(StreamDepth+1)-1:0] head_count;
  logic                                  tee_room;

  // A verify beat waits until both the write engine and the stream buffer take it, which
  // holds the compressor while the decompressor is behind. Other beats never wait for it.
  assign tee_verify      = info_valid && info.verify;
  assign tee_room        = stream_ready && (head_ready || !first_q);
  assign cout_valid_o    = def_out_valid_i && (!tee_verify || tee_room);
  assign cout_o          = def_out_i;
  assign def_out_ready_o = cout_ready_i && (!tee_verify || tee_room);
  assign stream_push     = def_out_valid_i && def_out_ready_o && tee_verify;
  assign head_push       = stream_push && first_q;
  assign info_pop        = def_out_valid_i && def_out_ready_o && def_out_i.last;

  // A stream whose first word already carries the job's failure skips its dictionary read
  always_comb begin
    head_in = info;
    if (def_out_i.err != ErrNone) begin
      head_in.dict.len            = '0;
      head_in.stream.hist_adler32 = 32'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else if (stream_push) begin
      first_q <= def_out_i.last;
    end
  end

  abz_fifo #(
      .T    (beat_t),
      .Depth(StreamDepth)
  ) u_stream_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (stream_push),
      .in_ready_o (stream_ready),
      .in_data_i  (def_out_i),
      .out_valid_o(stream_valid),
      .out_ready_i(stream_pop),
      .out_data_o (stream_beat),
      .count_o    (stream_count)
  );

  // A stream joins the decompressor's order once its first beat is buffered
  abz_fifo #(
      .T    (job_info_t),
      .Depth(StreamDepth)
  ) u_head_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (head_push),
      .in_ready_o (head_ready),
      .in_data_i  (head_in),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (head_count)
  );

  // Admit verify streams and decompress jobs in arrival order
  logic  verify_first_q;
  logic  pick_verify;
  logic  admit;
  logic  owner_ready;
  logic  out_owner_ready;
  logic  done_owner_ready;
  logic  src_verify_q;
  logic  src_open_q;
  djob_t verify_job;

  assign owner_ready     = out_owner_ready && done_owner_ready;
  assign pick_verify     = head_valid && (!djob_valid_i || verify_first_q);
  assign inf_job_valid_o = (head_valid || djob_valid_i) && owner_ready;
  assign admit           = inf_job_valid_o && inf_job_ready_i;
  assign head_pop        = admit && pick_verify;
  assign djob_ready_o    = inf_job_ready_i && owner_ready && !pick_verify;

  always_comb begin
    verify_job                     = '0;
    verify_job.tag                 = head.tag;
    verify_job.framing             = head.framing;
    verify_job.dst_len             = head.src_len;
    verify_job.dict                = head.dict;
    verify_job.stream.cont         = head.stream.cont;
    verify_job.stream.more         = head.stream.more;
    verify_job.stream.crc32        = head.stream.crc32;
    verify_job.stream.adler32      = head.stream.adler32;
    verify_job.stream.total_len    = head.stream.total_len;
    verify_job.stream.hist_adler32 = head.stream.hist_adler32;
    inf_job_o                      = pick_verify ? verify_job : djob_i;
  end

  // Let a waiting stream go ahead of the next decompress job, and the reverse, so that
  // neither side can starve the other.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verify_first_q <= 1'b0;
    end else if (admit) begin
      verify_first_q <= !pick_verify && head_valid;
    end else if (!head_valid) begin
      verify_first_q <= 1'b0;
    end else if (!djob_valid_i) begin
      verify_first_q <= 1'b1;
    end
  end

  // Steer the source of the admitted job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_verify_q <= 1'b0;
      src_open_q   <= 1'b0;
    end else if (admit) begin
      src_verify_q <= pick_verify;
      src_open_q   <= 1'b1;
    end else if (inf_src_valid_o && inf_src_ready_i && inf_src_o.last) begin
      src_open_q <= 1'b0;
    end
  end

  assign inf_src_valid_o = src_open_q && (src_verify_q ? stream_valid : dsrc_valid_i);
  assign inf_src_o       = src_verify_q ? stream_beat : dsrc_i;
  assign stream_pop      = src_open_q && src_verify_q && inf_src_ready_i;
  assign dsrc_ready_o    = src_open_q && !src_verify_q && inf_src_ready_i;

  // Owners of the decompressor's output beats and results
  logic                            out_verify;
  logic                            out_owner;
  logic                            out_owner_valid;
  logic [$clog2(OwnerDepth+1)-1:0] out_owner_count;
  logic                            done_verify;
  logic                            done_owner;
  logic                            done_owner_valid;
  logic [$clog2(OwnerDepth+1)-1:0] done_owner_count;
  logic                            out_last;
  logic                            done_take;

  assign out_last = inf_out_valid_i && inf_out_ready_o && inf_out_i.last;

  abz_fifo #(
      .T    (logic),
      .Depth(OwnerDepth)
  ) u_out_owner_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (admit),
      .in_ready_o (out_owner_ready),
      .in_data_i  (pick_verify),
      .out_valid_o(out_owner_valid),
      .out_ready_i(out_last),
      .out_data_o (out_owner),
      .count_o    (out_owner_count)
  );

  abz_fifo #(
      .T    (logic),
      .Depth(OwnerDepth)
  ) u_done_owner_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (admit),
      .in_ready_o (done_owner_ready),
      .in_data_i  (pick_verify),
      .out_valid_o(done_owner_valid),
      .out_ready_i(done_take),
      .out_data_o (done_owner),
      .count_o    (done_owner_count)
  );

  assign out_verify      = out_owner_valid && out_owner;
  assign done_verify     = done_owner_valid && done_owner;

  // Drop inflated verify data, which only feeds the checksum
  assign dout_valid_o    = inf_out_valid_i && !out_verify;
  assign dout_o          = inf_out_i;
  assign inf_out_ready_o = out_verify || dout_ready_i;

  // Park the compressor results of verify jobs until their inflate pass ends
  logic                                  def_verify;
  logic                                  park_push;
  logic                                  park_ready;
  logic                                  park_valid;
  logic                                  park_pop;
  job_done_t                             parked;
  logic      [  $clog2(ParkDepth+1)-1:0] park_count;
  logic                                  result_push;
  logic                                  result_ready;
  logic                                  result_valid;
  logic                                  result_pop;
  job_done_t                             result_in;
  job_done_t                             result;
  logic      [$clog2(ResultDepth+1)-1:0] result_count;
  logic                                  pass_valid;
  logic                                  pass_pick;
  logic                                  pass_hold_q;

  assign def_verify = verify_tag_q[def_done_i.tag];
  assign park_push  = def_done_valid_i && def_verify;

  abz_fifo #(
      .T    (job_done_t),
      .Depth(ParkDepth)
  ) u_park_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (park_push),
      .in_ready_o (park_ready),
      .in_data_i  (def_done_i),
      .out_valid_o(park_valid),
      .out_ready_i(park_pop),
      .out_data_o (parked),
      .count_o    (park_count)
  );

  // Compare the inflated result with the compressor's. A job that already failed keeps its
  // own code, and an error of the inflate pass, a dictionary read error among them, keeps the
  // decompressor's code. Both CRC-32 values of a stream job run from the same seed.
  assign done_take        = inf_done_valid_i && inf_done_ready_o;
  assign inf_done_ready_o = done_verify ? (park_valid && result_ready) : ddone_ready_i;
  assign result_push      = inf_done_valid_i && done_verify && park_valid && result_ready;
  assign park_pop         = result_push;

  always_comb begin
    result_in = parked;
    if (parked.err == ErrNone) begin
      if (inf_done_i.err != ErrNone) begin
        result_in.err = inf_done_i.err;
      end else if (inf_done_i.crc32 != parked.crc32 ||
                   inf_done_i.bytes_produced != parked.bytes_consumed) begin
        result_in.err = ErrVerify;
      end
    end
  end

  abz_fifo #(
      .T    (job_done_t),
      .Depth(ResultDepth)
  ) u_result_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (result_push),
      .in_ready_o (result_ready),
      .in_data_i  (result_in),
      .out_valid_o(result_valid),
      .out_ready_i(result_pop),
      .out_data_o (result),
      .count_o    (result_count)
  );

  assign ddone_valid_o    = inf_done_valid_i && !done_verify;
  assign ddone_o          = inf_done_i;

  // Merge verified results with the other compressor results
  assign pass_valid       = def_done_valid_i && !def_verify;
  assign pass_pick        = pass_valid && (!result_valid || pass_hold_q);
  assign cdone_valid_o    = result_valid || pass_valid;
  assign cdone_o          = pass_pick ? def_done_i : result;
  assign result_pop       = result_valid && !pass_pick && cdone_ready_i;
  assign def_done_ready_o = def_verify ? park_ready : (pass_pick && cdone_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_hold_q <= 1'b0;
    end else begin
      pass_hold_q <= pass_pick && !cdone_ready_i;
    end
  end

  // Checks
  `ABZ_ASSERT_HANDSHAKE(CjobHold_A, def_job_valid_o, def_job_ready_i, def_job_o)
  `ABZ_ASSERT_HANDSHAKE(CoutHold_A, cout_valid_o, cout_ready_i, cout_o)
  `ABZ_ASSERT_HANDSHAKE(CdoneHold_A, cdone_valid_o, cdone_ready_i, cdone_o)
  `ABZ_ASSERT_HANDSHAKE(InfJobHold_A, inf_job_valid_o, inf_job_ready_i, inf_job_o)
  `ABZ_ASSERT_HANDSHAKE(InfSrcHold_A, inf_src_valid_o, inf_src_ready_i, inf_src_o)
  `ABZ_ASSERT_HANDSHAKE(DoutHold_A, dout_valid_o, dout_ready_i, dout_o)
  `ABZ_ASSERT_HANDSHAKE(DdoneHold_A, ddone_valid_o, ddone_ready_i, ddone_o)
  `ABZ_ASSERT(OutputHasJob_A, def_out_valid_i |-> info_valid)
  `ABZ_ASSERT(HeadVerifies_A, head_valid |-> head.verify)
  `ABZ_ASSERT(StreamRoom_A, stream_push |-> stream_ready)
  `ABZ_ASSERT(HeadRoom_A, head_push |-> head_ready)
  `ABZ_ASSERT(ResultRoom_A, result_push |-> result_ready)
  `ABZ_ASSERT(InfOutOwned_A, inf_out_valid_i |-> out_owner_valid)
  `ABZ_ASSERT(InfDoneOwned_A, inf_done_valid_i |-> done_owner_valid)
  `ABZ_ASSERT(VerifyTagOrder_A, result_push |-> inf_done_i.tag == parked.tag)
  `ABZ_ASSERT(NoAdmitWhileOpen_A, admit |-> !src_open_q)
  `ABZ_ASSERT(VerifyDictFits_A, head_valid |-> head.dict.len <= DictLenW'(CompDictMax))
  `ABZ_ASSERT(InfoBound_A, info_count <= 4'(JobDepth))
  `ABZ_ASSERT(StreamBound_A, head_count <= stream_count)
  `ABZ_ASSERT(OwnerBound_A, out_owner_count <= 3'(OwnerDepth) && done_owner_count <= 3'(OwnerDepth))
  `ABZ_ASSERT(ParkBound_A, park_count <= 3'(ParkDepth) && result_count <= 2'(ResultDepth))
  `ABZ_COVER(VerifyWaitsForJob_C, head_valid && djob_valid_i && !verify_first_q)
  `ABZ_COVER(JobWaitsForVerify_C, head_valid && djob_valid_i && verify_first_q)

endmodule
