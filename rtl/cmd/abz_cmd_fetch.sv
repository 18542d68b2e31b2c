// Descriptor prefetch

module abz_cmd_fetch
  import abz_pkg::*;
  import abz_cmd_pkg::*;
#(
    parameter int unsigned Queues = NumQueues
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Queues asking for their head descriptor
    input  logic      [NumQueues-1:0] want_i,
    input  ring_idx_t [NumQueues-1:0] idx_i,
    input  q_cfg_t    [NumQueues-1:0] cfg_i,
    output logic      [NumQueues-1:0] issue_o,
    // State block reads of cont jobs
    input  logic                      state_req_valid_i,
    output logic                      state_req_ready_o,
    input  addr_t                     state_req_addr_i,
    output logic                      state_valid_o,
    output beat_t                     state_o,
    // Read client
    output logic                      sqe_req_valid_o,
    input  logic                      sqe_req_ready_i,
    output buf_req_t                  sqe_req_o,
    input  logic                      sqe_valid_i,
    output logic                      sqe_ready_o,
    input  beat_t                     sqe_i,
    // Fetch results
    output logic      [NumQueues-1:0] done_o,
    output logic                      err_o,
    output head_t     [NumQueues-1:0] head_o,
    output logic                      idle_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned DescBeats = SqeBytes / BeatBytes;
  localparam int unsigned SqeShift = $clog2(SqeBytes);
  localparam int unsigned OutstandingW = $clog2(NumQueues + 1);
  localparam int unsigned CtxAlignBits = $clog2(CtxStateBytes);
  localparam int unsigned CtxDistW = $clog2(CtxBytes) + 1;

  logic                        live_q;
  logic                        sel_valid_q;
  qid_t                        sel_qid_q;
  logic                        load;
  logic                        state_take;
  logic                        req_valid_q;
  buf_req_t                    req_q;
  qid_t                        req_qid_q;
  logic                        req_state_q;

  logic     [   NumQueues-1:0] gnt;
  qid_t                        gnt_idx;
  logic                        pick;

  logic                        pend_in_ready;
  logic                        pend_out_valid;
  qid_t                        pend_qid;
  logic                        pend_state;
  logic     [OutstandingW-1:0] pend_count;

  logic                        beat_fire;
  logic                        desc_fire;
  logic                        first_seen_q;
  logic     [    AxiDataW-1:0] first_data_q;
  logic                        first_err_q;

  desc_t                       desc;
  logic                        fetch_err;
  logic                        opcode_ok;
  logic                        dict_err;
  logic                        stream_err;
  logic                        field_err;
  logic                        ctx_in_bad;
  logic                        ctx_out_bad;
  addr_t                       ctx_distance;
  logic                        ctx_overlap;
  head_t                       decoded;
  head_t    [   NumQueues-1:0] head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Choose the next queue to fetch
  abz_rr_arb #(
      .N(NumQueues)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (want_i),
      .advance_i(pick),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  // Register the choice first, so the address add does not follow the arbiter. A state block
  // read goes ahead of a descriptor read, because its job already waits at a queue's head.
  assign pick              = !sel_valid_q && (want_i != '0);
  assign issue_o           = pick ? gnt : '0;
  assign state_take        = state_req_valid_i && (!req_valid_q || sqe_req_ready_i);
  assign state_req_ready_o = state_take;
  assign load              = sel_valid_q && !state_take && (!req_valid_q || sqe_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      sel_qid_q   <= '0;
    end else begin
      if (pick) begin
        sel_valid_q <= 1'b1;
        sel_qid_q   <= gnt_idx;
      end else if (load) begin
        sel_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
      req_qid_q   <= '0;
      req_state_q <= 1'b0;
    end else begin
      if (state_take) begin
        req_valid_q <= 1'b1;
        req_qid_q   <= '0;
        req_state_q <= 1'b1;
        req_q       <= '0;
        req_q.addr  <= state_req_addr_i;
        req_q.len   <= len_t'(CtxStateBytes);
      end else if (load) begin
        req_valid_q <= 1'b1;
        req_qid_q   <= sel_qid_q;
        req_state_q <= 1'b0;
        req_q       <= '0;
        req_q.tag   <= tag_t'(sel_qid_q);
        req_q.addr  <= cfg_i[sel_qid_q].sq_base + (addr_t'(idx_i[sel_qid_q]) << SqeShift);
        req_q.len   <= len_t'(SqeBytes);
      end else if (sqe_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign sqe_req_valid_o = req_valid_q;
  assign sqe_req_o       = req_q;

  // Remember which queue each read belongs to, or that it reads a state block. The queue being
  // loaded holds its head, so it has no descriptor read in flight and the depth still covers
  // every read.
  abz_fifo #(
      .T    (logic [QidW:0]),
      .Depth(NumQueues)
  ) u_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sqe_req_valid_o && sqe_req_ready_i),
      .in_ready_o (pend_in_ready),
      .in_data_i  ({req_state_q, req_qid_q}),
      .out_valid_o(pend_out_valid),
      .out_ready_i(beat_fire && sqe_i.last),
      .out_data_o ({pend_state, pend_qid}),
      .count_o    (pend_count)
  );

  // Pass state block beats on
  assign sqe_ready_o   = live_q;
  assign beat_fire     = sqe_valid_i && sqe_ready_o;
  assign desc_fire     = beat_fire && !pend_state;
  assign state_valid_o = beat_fire && pend_state;
  assign state_o       = sqe_i;

  // Collect the two beats of a descriptor
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_seen_q <= 1'b0;
      first_data_q <= '0;
      first_err_q  <= 1'b0;
    end else if (desc_fire) begin
      if (sqe_i.last) begin
        first_seen_q <= 1'b0;
        first_err_q  <= 1'b0;
      end else begin
        first_seen_q <= 1'b1;
        first_data_q <= sqe_i.data;
        first_err_q  <= (sqe_i.err != ErrNone) || (sqe_i.nbytes != BeatCntW'(BeatBytes))
            || first_seen_q;
      end
    end
  end

  // Check the descriptor
  assign desc = {sqe_i.data, first_data_q};
  assign fetch_err = !first_seen_q || first_err_q || (sqe_i.err != ErrNone)
      || (sqe_i.nbytes != BeatCntW'(BeatBytes));
  assign opcode_ok = (desc.opcode == OpNop) || (desc.opcode == OpCompress)
      || (desc.opcode == OpDecompress);
  assign field_err = dict_err || stream_err || (desc.framing == FrameRsvd)
      || (desc.flags.reserved != '0) || (desc.reserved_ctl != '0) || (desc.reserved_src != '0)
      || (desc.reserved_dst != '0) || (desc.flags.src_sg && desc.src_sg_count == '0)
      || (desc.flags.dst_sg && desc.dst_sg_count == '0)
      || (desc.flags.verify && desc.opcode != OpCompress)
      || (desc.effort > EffortW'(EffortMax))
      || ((desc.effort != '0) && (desc.opcode != OpCompress));

  // Dictionary fields. Bytes 40 to 47 also hold the context address of a cont job.
  assign dict_err = desc.flags.dict
      ? ((desc.opcode == OpNop) || (desc.framing == FrameGzip) || (desc.dict_len == '0)
         || ((desc.opcode == OpCompress) && (desc.dict_len > 32'(CompDictMax)))
         || ((desc.opcode == OpDecompress) && (desc.dict_len > 32'(DecompDictMax))))
      : ((desc.dict_len != '0) || (!desc.flags.cont && (desc.load_addr != '0)));

  // Check stream fields
  assign ctx_in_bad = (desc.load_addr == '0) || (desc.load_addr[CtxAlignBits-1:0] != '0);
  assign ctx_out_bad = (desc.ctx_out_addr == '0) || (desc.ctx_out_addr[CtxAlignBits-1:0] != '0);

  // Two aligned contexts of equal size overlap when they start less than a context apart
  assign ctx_distance = desc.load_addr - desc.ctx_out_addr;
  assign ctx_overlap = ((ctx_distance[AxiAddrW-1:CtxDistW] == '0)
                        && (ctx_distance[CtxDistW-1:0] < CtxDistW'(CtxBytes)))
      || ((ctx_distance[AxiAddrW-1:CtxDistW] == '1)
          && (ctx_distance[CtxDistW-1:0] > CtxDistW'((1 << CtxDistW) - CtxBytes)));

  assign stream_err = ((desc.flags.cont || desc.flags.more) && (desc.opcode == OpNop))
      || (desc.flags.dict && desc.flags.cont)
      || (desc.flags.cont && ctx_in_bad)
      || (desc.flags.more && ctx_out_bad)
      || (desc.flags.cont && desc.flags.more && ctx_overlap)
      || (!desc.flags.more && (desc.ctx_out_addr != '0))
      || (!desc.flags.cont && (desc.stream_seq != '0));

  // Decode the head
  always_comb begin
    decoded              = '0;
    decoded.opcode       = desc.opcode;
    decoded.verify       = desc.flags.verify;
    decoded.framing      = desc.framing;
    decoded.effort       = desc.effort;
    decoded.job_id       = desc.job_id;
    decoded.src_sg       = desc.flags.src_sg;
    decoded.src_addr     = desc.src_addr;
    decoded.src_len      = desc.src_len;
    decoded.src_sg_count = desc.src_sg_count;
    decoded.dst_sg       = desc.flags.dst_sg;
    decoded.dst_addr     = desc.dst_addr;
    decoded.dst_len      = desc.dst_len;
    decoded.dst_sg_count = desc.dst_sg_count;
    // A job that passes the checks without the flag has both dictionary fields zero
    decoded.dict.addr    = desc.load_addr;
    decoded.dict.len     = DictLenW'(desc.dict_len);
    // Either stream flag holds the job until its queue is idle, whatever the checks find
    decoded.wait_idle    = desc.flags.cont || desc.flags.more;
    decoded.cont         = desc.flags.cont;
    decoded.more         = desc.flags.more;
    decoded.ctx_out_addr = desc.ctx_out_addr;
    decoded.stream_seq   = desc.stream_seq;
    if (!opcode_ok) begin
      decoded.err  = ErrDescOpcode;
      decoded.kind = KindLocal;
    end else if (field_err) begin
      decoded.err  = ErrDescField;
      decoded.kind = KindLocal;
    end else begin
      decoded.err = ErrNone;
      unique case (desc.opcode)
        OpCompress: decoded.kind = KindCompress;
        OpDecompress: decoded.kind = KindDecompress;
        default: decoded.kind = KindLocal;
      endcase
    end
  end

  // Hold each queue's head descriptor, qualified by the queue's own valid flag. The heads stay in
  // flops, because dispatch reads the chosen head in the cycle it chooses the queue.
  always_ff @(posedge clk_i) begin
    for (int q = 0; q < Queues; q++) begin
      if (desc_fire && sqe_i.last && !fetch_err && (pend_qid == qid_t'(q))) begin
        head_q[q] <= decoded;
      end
    end
  end

  always_comb begin
    done_o = '0;
    if (desc_fire && sqe_i.last) begin
      done_o[pend_qid] = 1'b1;
    end
  end

  assign err_o  = fetch_err;
  assign head_o = head_q;
  assign idle_o = !sel_valid_q && !req_valid_q && (pend_count == '0);

  // Handshakes and tracking
  `ABZ_ASSERT_HANDSHAKE(SqeReqHold_A, sqe_req_valid_o, sqe_req_ready_i, sqe_req_o)
  `ABZ_ASSERT(PendingRoom_A, sqe_req_valid_o && sqe_req_ready_i |-> pend_in_ready)
  `ABZ_ASSERT(BeatExpected_A, sqe_valid_i |-> pend_out_valid)
  `ABZ_ASSERT(IssueOneHot_A, $onehot0(issue_o))
  `ABZ_ASSERT(DoneOneHot_A, $onehot0(done_o))
  `ABZ_ASSERT(StateReqHold_A, state_req_valid_i && !state_req_ready_o |=> state_req_valid_i)
  `ABZ_STATIC_ASSERT(TwoBeatDescriptor_A, DescBeats == 2)

endmodule
