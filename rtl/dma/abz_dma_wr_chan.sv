// DMA write channel

module abz_dma_wr_chan
  import abz_pkg::*;
  import abz_dma_pkg::*;
#(
    parameter int unsigned WDepth = 8,
    parameter int unsigned BurstDepth = 4,
    parameter int unsigned TrackDepth = MaxWrOutstanding
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    // destination of each job
    input  logic       req_valid_i,
    output logic       req_ready_o,
    input  buf_req_t   req_i,
    output logic       walk_valid_o,
    input  logic       walk_ready_i,
    output buf_req_t   walk_o,
    input  logic       ext_valid_i,
    output logic       ext_ready_o,
    input  extent_t    ext_i,
    // output stream of each job
    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  beat_t      in_i,
    // bursts, issued on AW or dropped
    output logic       aw_req_o,
    output logic       aw_drop_o,
    input  logic       aw_gnt_i,
    output burst_req_t aw_o,
    output logic       w_valid_o,
    input  logic       w_ready_i,
    output wr_beat_t   w_o,
    // write responses of this channel's ID
    input  logic       b_valid_i,
    input  logic       b_err_i,
    // one result per job
    output logic       done_valid_o,
    input  logic       done_ready_i,
    output wr_done_t   done_o,
    output logic       idle_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  /* verilator lint_off PINCONNECTEMPTY */
  // FIFO fill levels are not used in this module

  localparam int unsigned JobCntW = $clog2(TrackDepth + BurstDepth + 4) + 1;
  localparam int unsigned HeadW = BeatCntW;
  localparam int unsigned BytesAccW = LenW;

  typedef enum logic [1:0] {
    FrIdle,
    FrRun,
    FrDrain,
    FrEnd
  } front_state_e;

  // Stream to memory beats

  front_state_e                   state_q;
  front_state_e                   state_d;
  tag_t                           tag_q;
  err_e                           err_q;
  err_e                           err_d;
  logic                           ext_loaded_q;
  logic                           ext_loaded_d;
  logic                           ext_done_q;
  logic                           ext_done_d;
  addr_t                          ext_addr_q;
  len_t                           ext_rem_q;
  logic                           ext_load;
  logic                           a_valid_q;
  logic                           a_valid_d;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the bytes, count and end flag of the held beat are used
  beat_t                          a_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           a_load;
  logic         [      HeadW-1:0] head_q;
  logic         [      HeadW-1:0] head_d;
  logic                           str_end_q;
  logic                           str_end_d;

  logic                           bopen_q;
  logic                           bopen_d;
  addr_t                          bstart_q;
  addr_t                          block_addr;
  logic         [  BurstLenW-1:0] bcnt_q;
  logic         [  BurstLenW-1:0] bcnt_d;
  logic         [BurstBytesW-1:0] bbytes_q;
  logic         [BurstBytesW-1:0] bbytes_d;

  logic         [    JobCntW-1:0] front_jobs_q;
  logic         [    JobCntW-1:0] aw_jobs_q;
  logic         [    JobCntW-1:0] b_jobs_q;
  logic                           fail_q;
  logic         [    JobCntW-1:0] fail_job_q;
  logic                           front_failed;

  logic                           wf_in_valid;
  logic                           wf_in_ready;
  wr_beat_t                       wf_in;
  logic                           bf_in_valid;
  logic                           bf_in_ready;
  wr_burst_t                      bf_in;
  logic                           bf_out_valid;
  logic                           bf_out_ready;
  wr_burst_t                      bf_out;

  logic         [   BeatOffW-1:0] offset;
  logic         [      HeadW-1:0] room;
  logic         [      HeadW-1:0] need;
  logic         [      HeadW-1:0] avail_a;
  logic         [        HeadW:0] avail_ab;
  logic         [      HeadW-1:0] take;
  logic         [      HeadW-1:0] take_held;
  logic                           held_end;
  logic                           refill;
  logic                           use_b;
  logic                           produce;
  logic                           emit;
  logic         [   BeatOffW-1:0] shift;
  logic         [   AxiDataW-1:0] rot_a;
  logic         [   AxiDataW-1:0] rot_b;
  logic         [   AxiDataW-1:0] beat_data;
  logic         [   AxiStrbW-1:0] beat_strb;
  logic                           ext_end;
  logic                           a_end;
  logic                           close;

  assign front_failed = fail_q && (fail_job_q == front_jobs_q);

  // Bytes wanted for the next memory beat, and bytes the window holds
  assign offset = ext_addr_q[BeatOffW-1:0];
  assign room = HeadW'(BeatBytes) - HeadW'(offset);
  assign need    = ((ext_rem_q[LenW-1:HeadW] == '0) && (ext_rem_q[HeadW-1:0] < room))
                 ? ext_rem_q[HeadW-1:0] : room;
  assign avail_a = a_q.nbytes - head_q;
  assign avail_ab = (HeadW + 1)'(avail_a) + (HeadW + 1)'(in_i.nbytes);

  // Decide how many bytes go into this beat and whether the next input beat joins
  always_comb begin
    use_b   = 1'b0;
    take    = '0;
    produce = 1'b0;
    if ((state_q == FrRun) && !front_failed && ext_loaded_q && a_valid_q) begin
      if (avail_a >= need) begin
        take    = need;
        produce = 1'b1;
      end else if (a_q.last) begin
        take    = avail_a;
        produce = 1'b1;
      end else if (in_valid_i) begin
        use_b   = 1'b1;
        take    = (avail_ab >= (HeadW + 1)'(need)) ? need : HeadW'(avail_ab);
        produce = 1'b1;
      end
    end
  end

  // Place the window bytes at the destination offset
  assign shift = head_q[BeatOffW-1:0] - offset;
  assign rot_a = AxiDataW'({a_q.data, a_q.data} >> {shift, 3'b000});
  assign rot_b = AxiDataW'({in_i.data, in_i.data} >> {shift, 3'b000});

  always_comb begin
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      beat_data[8*b+:8] = (b < int'(offset) + int'(avail_a)) ? rot_a[8*b+:8] : rot_b[8*b+:8];
      beat_strb[b]      = (b >= int'(offset)) && (b < int'(offset) + int'(take));
    end
  end

  // Judge the held beat on its own as well, so that no path runs from the contents of in_i to
  // in_ready_o. A joined beat always takes a byte, because the held beat then has one left.
  assign take_held = (avail_a >= need) ? need : avail_a;
  assign held_end = a_q.last && (take_held == avail_a);
  assign refill = !use_b && !held_end && (head_q + take_held == a_q.nbytes);

  assign emit = produce && (use_b || (take_held != '0)) && wf_in_ready && bf_in_ready;
  assign ext_end = emit && (ext_rem_q == LenW'(take));
  assign a_end   = use_b ? (in_i.last && ((HeadW + 1)'(take) == avail_ab))
                         : (a_q.last && (take == avail_a));
  assign close = emit && ((ext_addr_q[BeatOffW+:BurstLenW] == '1) || ext_end || a_end);

  assign wf_in_valid = emit;
  assign wf_in.data = beat_data;
  assign wf_in.strb = beat_strb;

  // Describe the burst being closed, or the job end in FrEnd
  assign block_addr = {ext_addr_q[AxiAddrW-1:BeatOffW], BeatOffW'(0)};

  always_comb begin
    bf_in.job_end = state_q == FrEnd;
    bf_in.addr    = bopen_q ? bstart_q : block_addr;
    bf_in.len     = bopen_q ? bcnt_q + BurstLenW'(emit) : '0;
    bf_in.bytes   = (bopen_q ? bbytes_q : '0) + (emit ? BurstBytesW'(take) : '0);
    bf_in.tag     = tag_q;
    bf_in.err     = (state_q == FrEnd) ? err_q : ErrNone;
  end

  always_comb begin
    state_d      = state_q;
    err_d        = err_q;
    ext_loaded_d = ext_loaded_q;
    ext_done_d   = ext_done_q;
    ext_load     = 1'b0;
    a_valid_d    = a_valid_q;
    a_load       = 1'b0;
    head_d       = head_q;
    str_end_d    = str_end_q;
    bopen_d      = bopen_q;
    bcnt_d       = bcnt_q;
    bbytes_d     = bbytes_q;
    req_ready_o  = 1'b0;
    walk_valid_o = 1'b0;
    ext_ready_o  = 1'b0;
    in_ready_o   = 1'b0;
    bf_in_valid  = 1'b0;

    unique case (state_q)
      FrIdle: begin
        // Start a job by asking for its extents
        walk_valid_o = req_valid_i;
        if (req_valid_i && walk_ready_i) begin
          req_ready_o  = 1'b1;
          err_d        = ErrNone;
          ext_loaded_d = 1'b0;
          ext_done_d   = 1'b0;
          a_valid_d    = 1'b0;
          str_end_d    = 1'b0;
          state_d      = FrRun;
        end
      end

      FrRun: begin
        if (front_failed) begin
          state_d = FrDrain;
        end else if (!ext_loaded_q && !ext_done_q) begin
          // Load the next extent
          ext_ready_o = 1'b1;
          if (ext_valid_i) begin
            if (ext_i.err != ErrNone) begin
              err_d      = ext_i.err;
              ext_done_d = 1'b1;
              state_d    = FrDrain;
            end else begin
              ext_loaded_d = ext_i.len != '0;
              ext_done_d   = ext_i.last;
              ext_load     = 1'b1;
            end
          end
        end else if (!a_valid_q && !str_end_q) begin
          // Load the next output beat
          in_ready_o = 1'b1;
          if (in_valid_i) begin
            a_valid_d = 1'b1;
            a_load    = 1'b1;
            head_d    = '0;
          end
        end else if (str_end_q) begin
          state_d = ext_done_q ? FrEnd : FrDrain;
        end else if (!ext_loaded_q) begin
          // Destination is full, so any byte left is an overflow
          if (avail_a == '0) begin
            a_valid_d = 1'b0;
            str_end_d = 1'b1;
          end else begin
            err_d   = ErrDstOverflow;
            state_d = FrDrain;
          end
        end else if (emit) begin
          in_ready_o = use_b || refill;
          if (ext_end) begin
            ext_loaded_d = 1'b0;
          end
          if (use_b) begin
            a_load = 1'b1;
            head_d = take - avail_a;
          end else begin
            head_d = head_q + take;
          end
          if (a_end) begin
            a_valid_d = 1'b0;
            str_end_d = 1'b1;
          end else if (refill) begin
            // Refill the window in the same cycle to keep one beat a cycle
            a_valid_d = in_valid_i;
            a_load    = 1'b1;
            head_d    = '0;
          end

          // Add the beat to the open burst
          bcnt_d      = bf_in.len;
          bbytes_d    = bf_in.bytes;
          bopen_d     = !close;
          bf_in_valid = close;
        end else if (produce && (take == '0)) begin
          // End on an empty last beat, closing the burst it leaves open
          bf_in_valid = bopen_q;
          if (!bopen_q || bf_in_ready) begin
            bopen_d   = 1'b0;
            a_valid_d = 1'b0;
            str_end_d = 1'b1;
          end
        end
      end

      FrDrain: begin
        if (bopen_q) begin
          // Close a burst cut short by a failed response
          bf_in_valid = 1'b1;
          if (bf_in_ready) begin
            bopen_d = 1'b0;
          end
        end else if (!str_end_q) begin
          // Take and drop the rest of the output
          if (a_valid_q) begin
            a_valid_d = 1'b0;
            str_end_d = a_q.last;
          end else begin
            in_ready_o = 1'b1;
            if (in_valid_i && in_i.last) begin
              str_end_d = 1'b1;
            end
          end
        end else if (!ext_done_q) begin
          // Walk the rest of the destination list
          ext_ready_o = 1'b1;
          if (ext_valid_i) begin
            ext_done_d = ext_i.last;
            if ((ext_i.err != ErrNone) && (err_q == ErrNone)) begin
              err_d = ext_i.err;
            end
          end
        end else begin
          state_d = FrEnd;
        end
      end

      FrEnd: begin
        bf_in_valid = 1'b1;
        if (bf_in_ready) begin
          state_d = FrIdle;
        end
      end

      default: begin
        state_d = FrIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= FrIdle;
      tag_q        <= '0;
      err_q        <= ErrNone;
      ext_loaded_q <= 1'b0;
      ext_done_q   <= 1'b0;
      ext_addr_q   <= '0;
      ext_rem_q    <= '0;
      a_valid_q    <= 1'b0;
      head_q       <= '0;
      str_end_q    <= 1'b0;
      bopen_q      <= 1'b0;
      bstart_q     <= '0;
      bcnt_q       <= '0;
      bbytes_q     <= '0;
      front_jobs_q <= '0;
    end else begin
      state_q      <= state_d;
      err_q        <= err_d;
      ext_loaded_q <= ext_loaded_d;
      ext_done_q   <= ext_done_d;
      if (ext_load) begin
        ext_addr_q <= ext_i.addr;
        ext_rem_q  <= ext_i.len;
      end else if (emit) begin
        ext_addr_q <= {ext_addr_q[AxiAddrW-1:BeatOffW] + 1'b1, BeatOffW'(0)};
        ext_rem_q  <= ext_rem_q - LenW'(take);
      end
      a_valid_q <= a_valid_d;
      head_q    <= head_d;
      str_end_q <= str_end_d;
      bopen_q   <= bopen_d;
      if (emit && !bopen_q) begin
        bstart_q <= block_addr;
      end
      bcnt_q   <= bcnt_d;
      bbytes_q <= bbytes_d;
      if (req_valid_i && req_ready_o) begin
        tag_q <= req_i.tag;
      end
      if ((state_q == FrEnd) && bf_in_ready) begin
        front_jobs_q <= front_jobs_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_load) begin
      a_q <= in_i;
    end
  end

  assign walk_o = req_i;

  abz_fifo_ram #(
      .T    (wr_beat_t),
      .Depth(WDepth)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wf_in_valid),
      .in_ready_o (wf_in_ready),
      .in_data_i  (wf_in),
      .out_valid_o(w_valid_o),
      .out_ready_i(w_ready_i),
      .out_data_o (w_o),
      .count_o    ()
  );

  // Keep the burst FIFO in flops, because a RAM FIFO would hold three of its four entries in flops
  abz_fifo #(
      .T    (wr_burst_t),
      .Depth(BurstDepth)
  ) u_burst_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (bf_in_valid),
      .in_ready_o (bf_in_ready),
      .in_data_i  (bf_in),
      .out_valid_o(bf_out_valid),
      .out_ready_i(bf_out_ready),
      .out_data_o (bf_out),
      .count_o    ()
  );

  // Burst issue

  logic      tk_in_valid;
  logic      tk_in_ready;
  wr_track_t tk_in;
  logic      tk_out_valid;
  logic      tk_out_ready;
  wr_track_t tk_out;
  logic      aw_failed;

  assign aw_failed     = fail_q && (fail_job_q == aw_jobs_q);

  assign aw_req_o      = bf_out_valid && !bf_out.job_end && tk_in_ready;
  assign aw_drop_o     = aw_failed;
  assign aw_o.addr     = bf_out.addr;
  assign aw_o.len      = bf_out.len;

  assign tk_in_valid   = bf_out_valid && tk_in_ready && (bf_out.job_end || aw_gnt_i);
  assign tk_in.job_end = bf_out.job_end;
  assign tk_in.dropped = aw_failed;
  assign tk_in.bytes   = bf_out.bytes;
  assign tk_in.tag     = bf_out.tag;
  assign tk_in.err     = bf_out.err;
  assign bf_out_ready  = tk_in_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_jobs_q <= '0;
    end else if (tk_in_valid && bf_out.job_end) begin
      aw_jobs_q <= aw_jobs_q + 1'b1;
    end
  end

  abz_fifo_ram #(
      .T    (wr_track_t),
      .Depth(TrackDepth)
  ) u_track_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (tk_in_valid),
      .in_ready_o (tk_in_ready),
      .in_data_i  (tk_in),
      .out_valid_o(tk_out_valid),
      .out_ready_i(tk_out_ready),
      .out_data_o (tk_out),
      .count_o    ()
  );

  // Responses

  logic                     resp_valid;
  logic                     resp_ready;
  logic                     resp_err;
  logic                     resp_in_ready;
  logic                     acc_err_q;
  logic     [BytesAccW-1:0] acc_bytes_q;
  logic                     done_valid_q;
  wr_done_t                 done_q;
  logic                     job_out;
  logic                     resp_fail;

  // Queue responses so that a job result waiting on its consumer never stalls B
  abz_fifo #(
      .T    (logic),
      .Depth(TrackDepth)
  ) u_resp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (b_valid_i),
      .in_ready_o (resp_in_ready),
      .in_data_i  (b_err_i),
      .out_valid_o(resp_valid),
      .out_ready_i(resp_ready),
      .out_data_o (resp_err),
      .count_o    ()
  );

  assign resp_ready = tk_out_valid && !tk_out.job_end && !tk_out.dropped;
  assign job_out = tk_out_valid && tk_out.job_end && (!done_valid_q || done_ready_i);
  assign tk_out_ready = job_out || (tk_out_valid && !tk_out.job_end
                                    && (tk_out.dropped || resp_valid));
  assign resp_fail = resp_valid && resp_ready && resp_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_err_q    <= 1'b0;
      acc_bytes_q  <= '0;
      done_valid_q <= 1'b0;
      done_q       <= '0;
      b_jobs_q     <= '0;
      fail_q       <= 1'b0;
      fail_job_q   <= '0;
    end else begin
      if (done_ready_i) begin
        done_valid_q <= 1'b0;
      end
      if (job_out) begin
        done_valid_q         <= 1'b1;
        done_q.tag           <= tk_out.tag;
        done_q.err           <= acc_err_q ? ErrDstWrite : tk_out.err;
        done_q.bytes_written <= acc_bytes_q;
        acc_err_q            <= 1'b0;
        acc_bytes_q          <= '0;
        b_jobs_q             <= b_jobs_q + 1'b1;
        if (fail_q && (fail_job_q == b_jobs_q)) begin
          fail_q <= 1'b0;
        end
      end else if (resp_valid && resp_ready) begin
        acc_bytes_q <= acc_bytes_q + BytesAccW'(tk_out.bytes);
        if (resp_err) begin
          acc_err_q <= 1'b1;
        end
      end
      if (resp_fail && !fail_q) begin
        fail_q     <= 1'b1;
        fail_job_q <= b_jobs_q;
      end
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;

  assign idle_o = (state_q == FrIdle) && !bopen_q && !w_valid_o && !bf_out_valid
               && !tk_out_valid && !resp_valid && !done_valid_q;

  /* verilator lint_on PINCONNECTEMPTY */

  // Checks

  `ABZ_ASSERT_HANDSHAKE(DoneHold_A, done_valid_o, done_ready_i, done_o)
  `ABZ_ASSERT_HANDSHAKE(WHold_A, w_valid_o, w_ready_i, w_o)
  `ABZ_ASSERT(WalkHold_A, walk_valid_o && !walk_ready_i |=> walk_valid_o && $stable(walk_o))
  `ABZ_ASSERT(RespRoom_A, b_valid_i |-> resp_in_ready)
  `ABZ_ASSERT(RespExpected_A, b_valid_i |-> tk_out_valid)
  `ABZ_ASSERT(GntOnReq_A, aw_gnt_i |-> aw_req_o)
  `ABZ_ASSERT(BurstInBlock_A,
              aw_req_o |-> 3'(bf_out.addr[BeatOffW+:BurstLenW]) + 3'(bf_out.len) < 3'(BurstBeats))
  `ABZ_ASSERT(
      BurstBytesFit_A,
      aw_req_o |-> (bf_out.bytes != '0) && (int'(bf_out.bytes) <= BeatBytes * (int'(bf_out.len) + 1)))
  `ABZ_ASSERT(NoOpenBurstAtJobEnd_A, (state_q == FrEnd) || (state_q == FrIdle) |-> !bopen_q)
  `ABZ_ASSERT(StrobeNotEmpty_A, wf_in_valid |-> wf_in.strb != '0)
  `ABZ_ASSERT(HeadInBeat_A, a_valid_q |-> head_q <= a_q.nbytes)
  `ABZ_ASSERT(EmitInExtent_A, emit |-> LenW'(take) <= ext_rem_q)
  `ABZ_ASSERT(JoinTakesBytes_A, produce && use_b |-> (avail_a != '0) && (need != '0))
  `ABZ_ASSERT(ExtHold_A, ext_valid_i && !ext_ready_o |=> ext_valid_i && $stable(ext_i))
  `ABZ_ASSERT(InFullUnlessLast_A, in_valid_i && !in_i.last |-> in_i.nbytes == BeatCntW'(BeatBytes))
  `ABZ_ASSERT(InBytesInBeat_A, in_valid_i |-> in_i.nbytes <= BeatCntW'(BeatBytes))
  `ABZ_ASSERT(InHold_A, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i))

  `ABZ_COVER(OverflowSeen_C,
             (state_q == FrRun) && (state_d == FrDrain) && (err_d == ErrDstOverflow))
  `ABZ_COVER(BurstDropped_C, aw_gnt_i && aw_drop_o)
  `ABZ_COVER(EmptyLastClosesBurst_C, produce && (take == '0) && bopen_q && bf_in_ready)
  `ABZ_COVER(TwoBeatsJoined_C, emit && use_b)
  `ABZ_COVER(WriteFailed_C, resp_fail)

endmodule
