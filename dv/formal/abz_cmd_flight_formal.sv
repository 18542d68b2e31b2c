// Command processor dispatch and record harness

module abz_cmd_flight_formal
  import abz_pkg::*;
  import abz_cmd_pkg::*;
  import abz_formal_pkg::*;
#(
    parameter int unsigned Queues = 2,
    parameter int unsigned Tags   = 4
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       engine_enable_i,
    input logic [3:0] weight_i,
    // register writes forwarded to a queue
    input logic       evt_valid_i,
    input logic       evt_queue_i,
    input logic [2:0] evt_kind_i,
    input logic [2:0] evt_data_i,
    // descriptor reads and the head they leave
    input logic       fetch_pick_i,
    input logic       fetch_queue_i,
    input logic       fetch_done_i,
    input logic       fetch_done_queue_i,
    input logic       fetch_err_i,
    input logic [1:0] desc_op_i,
    input logic       desc_field_err_i,
    input logic       desc_cont_i,
    input logic       desc_more_i,
    // state block reads
    input logic       state_req_ready_i,
    input logic       state_pick_i,
    input logic       state_fail_i,
    input logic       state_bad_i,
    input logic       state_dir_i,
    // datapaths and write engine
    input logic       cjob_ready_i,
    input logic       csrc_req_ready_i,
    input logic       cdst_req_ready_i,
    input logic       djob_ready_i,
    input logic       dsrc_req_ready_i,
    input logic       ddst_req_ready_i,
    input logic [5:0] result_valid_i,
    input tag_t [5:0] result_tag_i,
    input logic [5:0] result_fail_i,
    // record writes
    input logic       rec_req_ready_i,
    input logic       rec_ready_i,
    input logic       rec_done_valid_i,
    input tag_t       rec_done_tag_i,
    input logic       rec_done_fail_i
);

  localparam int unsigned SeqW = TagW + 1;
  localparam int unsigned QueueBit = 20;
  localparam int unsigned CqeShift = $clog2(CqeBytes);
  localparam logic [AxiAddrW-1:0] CtxInBase = 64'h1_0000;
  localparam logic [AxiAddrW-1:0] CtxOutBase = 64'h2_0000;
  localparam logic [AxiAddrW-1:0] CqBase = 64'h1000;

  // Index the result inputs
  localparam int unsigned ResComp = 0;
  localparam int unsigned ResCompWr = 1;
  localparam int unsigned ResCompCtx = 2;
  localparam int unsigned ResDecomp = 3;
  localparam int unsigned ResDecompWr = 4;
  localparam int unsigned ResDecompCtx = 5;

  typedef logic [SeqW-1:0] seq_t;

  // Configure four-entry rings
  q_cfg_t [NumQueues-1:0] cfg;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      cfg[q]         = '0;
      cfg[q].sq_log2 = ring_log2_t'(2);
      cfg[q].cq_log2 = ring_log2_t'(2);
      cfg[q].sq_base = CqBase * addr_t'(q);
      cfg[q].cq_base = CqBase * addr_t'(q);
      cfg[q].weight  = WeightW'(weight_i[2*(q%2)+:2]);
    end
  end

  logic       [NumQueues-1:0]              fetch_want;
  ring_idx_t  [NumQueues-1:0]              fetch_idx;
  logic       [NumQueues-1:0]              fetch_issue;
  logic       [NumQueues-1:0]              fetch_done;
  head_t      [NumQueues-1:0]              head;
  logic       [NumQueues-1:0]              dispatch_ok;
  ring_idx_t  [NumQueues-1:0]              resv_slot;
  logic       [NumQueues-1:0]              resv_phase;
  ring_idx_t  [NumQueues-1:0]              sq_next;
  logic       [NumQueues-1:0]              dispatch;
  logic       [NumQueues-1:0]              load_ready;
  logic       [NumQueues-1:0]              load_failed;
  logic       [NumQueues-1:0]              load_busy;
  load_slot_t                              comp_slot;
  load_slot_t                              decomp_slot;
  rec_mode_e  [NumQueues-1:0]              rec_mode;
  logic       [NumQueues-1:0][     TagW:0] jobs;
  logic       [NumQueues-1:0]              rec_ok;
  logic       [NumQueues-1:0]              rec_fail;
  ring_idx_t                               rec_fail_slot;
  logic       [NumQueues-1:0]              discard;
  logic       [NumQueues-1:0]              rec_busy;
  q_stat_t    [NumQueues-1:0]              q_stat;
  logic       [NumQueues-1:0]              irq;
  logic       [  NumTags-1:0]              tags_free;
  logic                                    alloc_valid;
  tag_alloc_t                              alloc;
  logic                                    dispatch_idle;
  logic                                    cpl_idle;
  logic       [NumQueues-1:0][WeightW-1:0] weight;

  logic                                    cjob_valid;
  cjob_t                                   cjob;
  logic                                    csrc_req_valid;
  csrc_req_t                               csrc_req;
  logic                                    cdst_req_valid;
  buf_req_t                                cdst_req;
  logic                                    djob_valid;
  djob_t                                   djob;
  logic                                    dsrc_req_valid;
  buf_req_t                                dsrc_req;
  logic                                    ddst_req_valid;
  buf_req_t                                ddst_req;
  logic                                    cdone_ready;
  logic                                    cwr_done_ready;
  logic                                    ddone_ready;
  logic                                    dwr_done_ready;
  logic                                    cctx_done_ready;
  logic                                    dctx_done_ready;
  job_done_t                               cdone;
  job_done_t                               ddone;
  wr_done_t                                cwr_done;
  wr_done_t                                dwr_done;
  wr_done_t                                cctx_done;
  wr_done_t                                dctx_done;
  logic                                    rec_req_valid;
  buf_req_t                                rec_req;
  logic                                    rec_valid;
  logic                                    rec_ready;
  beat_t                                   rec_beat;
  logic                                    rec_done_ready;
  wr_done_t                                rec_done;

  // Forward register writes as the register file does
  reg_evt_t                                reg_evt;

  always_comb begin
    reg_evt       = '0;
    reg_evt.valid = evt_valid_i;
    reg_evt.qid   = qid_t'(evt_queue_i);
    reg_evt.kind  = reg_evt_kind_e'(evt_kind_i);
    reg_evt.data  = 32'(evt_data_i);
  end

  // Build the present queues
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    assign weight[q] = cfg[q].weight;

    if (q < Queues) begin : g_present
      abz_cmd_queue u_queue (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .cfg_i          (cfg[q]),
          .engine_enable_i(engine_enable_i),
          .evt_valid_i    (reg_evt.valid && (reg_evt.qid == qid_t'(q))),
          .evt_kind_i     (reg_evt.kind),
          .evt_data_i     (reg_evt.data),
          .fetch_want_o   (fetch_want[q]),
          .fetch_idx_o    (fetch_idx[q]),
          .fetch_issue_i  (fetch_issue[q]),
          .fetch_done_i   (fetch_done[q]),
          .fetch_err_i    (fetch_err_i),
          .dispatch_ok_o  (dispatch_ok[q]),
          .resv_slot_o    (resv_slot[q]),
          .resv_phase_o   (resv_phase[q]),
          .sq_next_o      (sq_next[q]),
          .dispatch_i     (dispatch[q]),
          .head_wait_i    (head[q].wait_idle),
          .load_busy_i    (load_busy[q]),
          .rec_mode_o     (rec_mode[q]),
          .rec_ok_i       (rec_ok[q]),
          .rec_fail_i     (rec_fail[q]),
          .rec_fail_slot_i(rec_fail_slot),
          .discard_i      (discard[q]),
          .rec_busy_i     (rec_busy[q]),
          .jobs_i         (jobs[q]),
          .stat_o         (q_stat[q]),
          .irq_o          (irq[q])
      );
    end else begin : g_absent
      assign fetch_want[q]  = 1'b0;
      assign fetch_idx[q]   = '0;
      assign dispatch_ok[q] = 1'b0;
      assign resv_slot[q]   = '0;
      assign resv_phase[q]  = 1'b0;
      assign sq_next[q]     = '0;
      assign rec_mode[q]    = RecDiscard;
      assign q_stat[q]      = '0;
      assign irq[q]         = 1'b0;
    end
  end

  abz_cmd_dispatch u_dispatch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dispatch_ok_i   (dispatch_ok),
      .head_i          (head),
      .resv_slot_i     (resv_slot),
      .resv_phase_i    (resv_phase),
      .sq_next_i       (sq_next),
      .weight_i        (weight),
      .dispatch_o      (dispatch),
      .load_ready_i    (load_ready),
      .load_failed_i   (load_failed),
      .comp_slot_i     (comp_slot),
      .decomp_slot_i   (decomp_slot),
      .tags_free_i     (tags_free),
      .alloc_valid_o   (alloc_valid),
      .alloc_o         (alloc),
      .cjob_valid_o    (cjob_valid),
      .cjob_ready_i    (cjob_ready_i),
      .cjob_o          (cjob),
      .csrc_req_valid_o(csrc_req_valid),
      .csrc_req_ready_i(csrc_req_ready_i),
      .csrc_req_o      (csrc_req),
      .cdst_req_valid_o(cdst_req_valid),
      .cdst_req_ready_i(cdst_req_ready_i),
      .cdst_req_o      (cdst_req),
      .djob_valid_o    (djob_valid),
      .djob_ready_i    (djob_ready_i),
      .djob_o          (djob),
      .dsrc_req_valid_o(dsrc_req_valid),
      .dsrc_req_ready_i(dsrc_req_ready_i),
      .dsrc_req_o      (dsrc_req),
      .ddst_req_valid_o(ddst_req_valid),
      .ddst_req_ready_i(ddst_req_ready_i),
      .ddst_req_o      (ddst_req),
      .idle_o          (dispatch_idle)
  );

  abz_cmd_cpl #(
      .Queues(Queues),
      .Tags  (Tags)
  ) u_cpl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid),
      .alloc_i          (alloc),
      .tags_free_o      (tags_free),
      .cdone_valid_i    (result_valid_i[ResComp]),
      .cdone_ready_o    (cdone_ready),
      .cdone_i          (cdone),
      .cwr_done_valid_i (result_valid_i[ResCompWr]),
      .cwr_done_ready_o (cwr_done_ready),
      .cwr_done_i       (cwr_done),
      .ddone_valid_i    (result_valid_i[ResDecomp]),
      .ddone_ready_o    (ddone_ready),
      .ddone_i          (ddone),
      .dwr_done_valid_i (result_valid_i[ResDecompWr]),
      .dwr_done_ready_o (dwr_done_ready),
      .dwr_done_i       (dwr_done),
      .cctx_done_valid_i(result_valid_i[ResCompCtx]),
      .cctx_done_ready_o(cctx_done_ready),
      .cctx_done_i      (cctx_done),
      .dctx_done_valid_i(result_valid_i[ResDecompCtx]),
      .dctx_done_ready_o(dctx_done_ready),
      .dctx_done_i      (dctx_done),
      .rec_req_valid_o  (rec_req_valid),
      .rec_req_ready_i  (rec_req_ready_i),
      .rec_req_o        (rec_req),
      .rec_valid_o      (rec_valid),
      .rec_ready_i      (rec_ready),
      .rec_o            (rec_beat),
      .rec_done_valid_i (rec_done_valid_i),
      .rec_done_ready_o (rec_done_ready),
      .rec_done_i       (rec_done),
      .rec_mode_i       (rec_mode),
      .cfg_i            (cfg),
      .jobs_o           (jobs),
      .rec_ok_o         (rec_ok),
      .rec_fail_o       (rec_fail),
      .rec_fail_slot_o  (rec_fail_slot),
      .discard_o        (discard),
      .rec_busy_o       (rec_busy),
      .idle_o           (cpl_idle)
  );

  // Give each result a tag and a pass or fail
  always_comb begin
    cdone         = '0;
    cdone.tag     = result_tag_i[ResComp];
    cdone.err     = result_fail_i[ResComp] ? ErrSrcRead : ErrNone;
    ddone         = '0;
    ddone.tag     = result_tag_i[ResDecomp];
    ddone.err     = result_fail_i[ResDecomp] ? ErrTruncated : ErrNone;
    cwr_done      = '0;
    cwr_done.tag  = result_tag_i[ResCompWr];
    cwr_done.err  = result_fail_i[ResCompWr] ? ErrDstWrite : ErrNone;
    dwr_done      = '0;
    dwr_done.tag  = result_tag_i[ResDecompWr];
    dwr_done.err  = result_fail_i[ResDecompWr] ? ErrDstWrite : ErrNone;
    cctx_done     = '0;
    cctx_done.tag = result_tag_i[ResCompCtx];
    cctx_done.err = result_fail_i[ResCompCtx] ? ErrDstWrite : ErrNone;
    dctx_done     = '0;
    dctx_done.tag = result_tag_i[ResDecompCtx];
    dctx_done.err = result_fail_i[ResDecompCtx] ? ErrDstWrite : ErrNone;
    rec_done      = '0;
    rec_done.tag  = rec_done_tag_i;
    rec_done.err  = rec_done_fail_i ? ErrDstWrite : ErrNone;
  end

  // Answer descriptor reads, one queue at a time. A read that passes leaves a decoded head,
  // which waits for an idle queue on either stream flag as the fetch block sets it.
  logic  [NumQueues-1:0] fetch_pend_q;
  head_t [NumQueues-1:0] head_q;
  head_t                 decoded;
  logic                  field_err;

  always_comb begin
    fetch_issue = '0;
    fetch_done  = '0;
    if (fetch_pick_i && fetch_want[fetch_queue_i]) begin
      fetch_issue[fetch_queue_i] = 1'b1;
    end
    if (fetch_done_i) begin
      fetch_done[fetch_done_queue_i] = 1'b1;
    end
  end

  assign field_err = desc_field_err_i || ((desc_cont_i || desc_more_i) && (desc_op_i == 2'd0));

  always_comb begin
    decoded           = '0;
    decoded.wait_idle = desc_cont_i || desc_more_i;
    decoded.cont      = desc_cont_i;
    decoded.more      = desc_more_i;
    if (desc_cont_i) begin
      decoded.dict.addr  = CtxInBase | (addr_t'(fetch_done_queue_i) << QueueBit);
      decoded.stream_seq = 32'd1;
    end
    if (desc_more_i) begin
      decoded.ctx_out_addr = CtxOutBase | (addr_t'(fetch_done_queue_i) << QueueBit);
    end
    unique case (desc_op_i)
      2'd0:    decoded.opcode = OpNop;
      2'd1:    decoded.opcode = OpCompress;
      2'd2:    decoded.opcode = OpDecompress;
      default: decoded.opcode = opcode_e'(8'h7f);
    endcase
    if (desc_op_i == 2'd3) begin
      decoded.err  = ErrDescOpcode;
      decoded.kind = KindLocal;
    end else if (field_err) begin
      decoded.err  = ErrDescField;
      decoded.kind = KindLocal;
    end else if (desc_op_i == 2'd1) begin
      decoded.kind = KindCompress;
    end else if (desc_op_i == 2'd2) begin
      decoded.kind = KindDecompress;
    end else begin
      decoded.kind = KindLocal;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_pend_q <= '0;
      head_q       <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        if (fetch_issue[q]) begin
          fetch_pend_q[q] <= 1'b1;
        end else if (fetch_done[q]) begin
          fetch_pend_q[q] <= 1'b0;
        end
        if (fetch_done[q] && !fetch_err_i) begin
          head_q[q] <= decoded;
        end
      end
    end
  end

  // Answer state block reads in two beats. A block passes when it matches the head's
  // direction and is not spoiled.
  localparam logic [2*AxiDataW-1:0] StateComp = ctx_good_state(OpCompress);
  localparam logic [2*AxiDataW-1:0] StateDecomp = ctx_good_state(OpDecompress);

  logic                   state_req_valid;
  addr_t                  state_req_addr;
  logic                   state_valid;
  beat_t                  state_beat;
  logic                   load_idle;
  logic                   state_pend_q;
  logic                   state_second_q;
  logic  [2*AxiDataW-1:0] state_block;

  assign state_block = (state_dir_i ? StateDecomp : StateComp) ^ (state_bad_i ? 512'd1 : 512'd0);
  assign state_valid = state_pick_i && state_pend_q;

  always_comb begin
    state_beat        = '0;
    state_beat.data   = state_second_q ? state_block[511:256] : state_block[255:0];
    state_beat.nbytes = state_fail_i ? '0 : BeatCntW'(BeatBytes);
    state_beat.last   = state_fail_i || state_second_q;
    state_beat.err    = state_fail_i ? ErrSrcRead : ErrNone;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_pend_q   <= 1'b0;
      state_second_q <= 1'b0;
    end else begin
      if (state_req_valid && state_req_ready_i) begin
        state_pend_q   <= 1'b1;
        state_second_q <= 1'b0;
      end
      if (state_valid) begin
        state_second_q <= 1'b1;
        if (state_beat.last) begin
          state_pend_q <= 1'b0;
        end
      end
    end
  end

  abz_cmd_load u_load (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dispatch_ok_i(dispatch_ok),
      .head_i       (head),
      .req_valid_o  (state_req_valid),
      .req_ready_i  (state_req_ready_i),
      .req_addr_o   (state_req_addr),
      .state_valid_i(state_valid),
      .state_i      (state_beat),
      .ready_o      (load_ready),
      .failed_o     (load_failed),
      .comp_slot_o  (comp_slot),
      .decomp_slot_o(decomp_slot),
      .busy_o       (load_busy),
      .idle_o       (load_idle)
  );

  // Track each job in flight by its tag
  logic [NumTags-1:0] alive_q;
  logic [NumTags-1:0] owner_q;
  seq_t               order_q        [NumTags];
  logic [NumTags-1:0] save_q;
  logic [NumTags-1:0] local_q;
  logic [NumTags-1:0] decomp_q;
  logic [NumTags-1:0] owed_q         [      6];
  logic [NumTags-1:0] asked_q;
  logic [NumTags-1:0] state_asked_q;
  logic [NumTags-1:0] resp_owed_q;
  logic [NumTags-1:0] resp_state_q;
  seq_t               sent_q         [      2];
  seq_t               retired_q      [      2];
  seq_t               base_q         [      2];
  seq_t               base           [      2];
  logic [        1:0] was_enabled_q;

  // Track the open write of the record port
  logic               write_open_q;
  tag_t               write_tag_q;
  logic               write_state_q;
  logic [        1:0] beats_owed_q;

  logic               rec_req_take;
  logic               rec_take;
  logic               rec_last_take;
  logic               req_state;
  tag_t               req_tag;
  logic               req_queue;
  seq_t               req_slot;
  logic               done_ok_record;
  logic               done_queue;
  logic [     TagW:0] flight         [      2];
  logic [        1:0] rec_open;
  logic [        1:0] retire;
  tag_t               oldest         [      2];
  logic [        1:0] oldest_found;

  assign rec_ready      = rec_ready_i && (beats_owed_q != '0);
  assign rec_req_take   = rec_req_valid && rec_req_ready_i;
  assign rec_take       = rec_valid && rec_ready;
  assign rec_last_take  = rec_take && (beats_owed_q == 2'd1);
  assign req_state      = (rec_req.len == len_t'(CtxStateBytes));
  assign req_tag        = rec_req.tag;
  assign req_queue      = owner_q[req_tag];
  assign req_slot       = order_q[req_tag] - base[req_queue];
  assign done_queue     = owner_q[rec_done_tag_i];
  assign done_ok_record = rec_done_valid_i && !resp_state_q[rec_done_tag_i] && !rec_done_fail_i;

  // Name each head by its queue and its place in the queue's dispatch order
  always_comb begin
    head = head_q;
    for (int q = 0; q < 2; q++) begin
      head[q].job_id = 32'({1'(q), sent_q[q]});
    end
  end

  // Count each queue's jobs in flight
  always_comb begin
    for (int q = 0; q < 2; q++) begin
      flight[q]       = '0;
      oldest[q]       = '0;
      oldest_found[q] = 1'b0;
      rec_open[q]     = 1'b0;
      for (int t = 0; t < NumTags; t++) begin
        if (alive_q[t] && (owner_q[t] == q)) begin
          flight[q] = flight[q] + 1'b1;
          if (order_q[t] == retired_q[q]) begin
            oldest[q]       = tag_t'(t);
            oldest_found[q] = 1'b1;
          end
          if (asked_q[t]) begin
            rec_open[q] = 1'b1;
          end
        end
      end
    end
  end

  // Count slots from the last enable
  always_comb begin
    for (int q = 0; q < 2; q++) begin
      base[q] = base_q[q];
      if (q_stat[q].enabled && !was_enabled_q[q]) begin
        base[q] = sent_q[q];
      end
    end
  end

  // Retire a job on its written or discarded record
  always_comb begin
    retire = '0;
    for (int q = 0; q < 2; q++) begin
      if ((q < Queues) && discard[q]) begin
        retire[q] = 1'b1;
      end
      if (done_ok_record && (done_queue == q)) begin
        retire[q] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q       <= '0;
      owner_q       <= '0;
      save_q        <= '0;
      local_q       <= '0;
      decomp_q      <= '0;
      asked_q       <= '0;
      state_asked_q <= '0;
      resp_owed_q   <= '0;
      resp_state_q  <= '0;
      write_open_q  <= 1'b0;
      write_tag_q   <= '0;
      write_state_q <= 1'b0;
      beats_owed_q  <= '0;
      was_enabled_q <= '0;
      for (int t = 0; t < NumTags; t++) begin
        order_q[t] <= '0;
      end
      for (int r = 0; r < 6; r++) begin
        owed_q[r] <= '0;
      end
      for (int q = 0; q < 2; q++) begin
        sent_q[q]    <= '0;
        retired_q[q] <= '0;
        base_q[q]    <= '0;
      end
    end else begin
      for (int q = 0; q < 2; q++) begin
        was_enabled_q[q] <= q_stat[q].enabled;
        base_q[q]        <= base[q];
      end

      // Give the tag a place in its queue
      if (alloc_valid) begin
        alive_q[alloc.tag]       <= 1'b1;
        owner_q[alloc.tag]       <= alloc.qid[0];
        order_q[alloc.tag]       <= sent_q[alloc.qid[0]];
        save_q[alloc.tag]        <= alloc.save;
        local_q[alloc.tag]       <= alloc.local_job;
        decomp_q[alloc.tag]      <= (head[alloc.qid].kind == KindDecompress);
        asked_q[alloc.tag]       <= 1'b0;
        state_asked_q[alloc.tag] <= 1'b0;
        sent_q[alloc.qid[0]]     <= sent_q[alloc.qid[0]] + 1'b1;
      end

      // Owe results once a unit takes the job
      if (cjob_valid && cjob_ready_i) begin
        owed_q[ResComp][cjob.tag] <= 1'b1;
        if (cjob.stream.save) begin
          owed_q[ResCompCtx][cjob.tag] <= 1'b1;
        end
      end
      if (cdst_req_valid && cdst_req_ready_i) begin
        owed_q[ResCompWr][cdst_req.tag] <= 1'b1;
      end
      if (djob_valid && djob_ready_i) begin
        owed_q[ResDecomp][djob.tag] <= 1'b1;
        if (djob.stream.save) begin
          owed_q[ResDecompCtx][djob.tag] <= 1'b1;
        end
      end
      if (ddst_req_valid && ddst_req_ready_i) begin
        owed_q[ResDecompWr][ddst_req.tag] <= 1'b1;
      end
      for (int r = 0; r < 6; r++) begin
        if (result_valid_i[r]) begin
          owed_q[r][result_tag_i[r]] <= 1'b0;
        end
      end

      // Open record and state block writes
      if (rec_req_take) begin
        write_open_q  <= 1'b1;
        write_tag_q   <= req_tag;
        write_state_q <= req_state;
        beats_owed_q  <= req_state ? 2'd2 : 2'd1;
        if (req_state) begin
          state_asked_q[req_tag] <= 1'b1;
        end else begin
          asked_q[req_tag] <= 1'b1;
        end
      end
      if (rec_take) begin
        beats_owed_q <= beats_owed_q - 1'b1;
      end
      if (rec_last_take) begin
        write_open_q              <= 1'b0;
        resp_owed_q[write_tag_q]  <= 1'b1;
        resp_state_q[write_tag_q] <= write_state_q;
      end

      // Ask again for a failed record
      if (rec_done_valid_i) begin
        resp_owed_q[rec_done_tag_i] <= 1'b0;
        if (!resp_state_q[rec_done_tag_i]) begin
          asked_q[rec_done_tag_i] <= 1'b0;
        end
      end

      // Retire the oldest job of a queue
      for (int q = 0; q < 2; q++) begin
        if (retire[q]) begin
          alive_q[oldest[q]] <= 1'b0;
          retired_q[q]       <= retired_q[q] + 1'b1;
        end
      end
    end
  end

  // Remember a job sent to a datapath
  logic comp_new_q;
  logic decomp_new_q;
  tag_t new_tag_q;
  logic new_stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comp_new_q   <= 1'b0;
      decomp_new_q <= 1'b0;
      new_tag_q    <= '0;
      new_stream_q <= 1'b0;
    end else begin
      comp_new_q   <= alloc_valid && !alloc.local_job && (head[alloc.qid].kind == KindCompress);
      decomp_new_q <= alloc_valid && !alloc.local_job && (head[alloc.qid].kind == KindDecompress);
      new_tag_q    <= alloc.tag;
      new_stream_q <= head[alloc.qid].cont || head[alloc.qid].more;
    end
  end

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  // Reset once at the start, then run free
  always_comb begin
    assume (init_q ? rst_ni : !rst_ni);
  end

  // Register writes name a present queue and a known kind, and a read ends only once
  always_comb begin
    assume (!evt_valid_i || (32'(evt_queue_i) < Queues));
    assume (!evt_valid_i || (evt_kind_i <= 3'(EvErrClear)));
    assume (!fetch_done_i || fetch_pend_q[fetch_done_queue_i]);
  end

  // Results come only for jobs their unit has taken, and responses only after the last beat
  always_comb begin
    for (int r = 0; r < 6; r++) begin
      if (result_valid_i[r]) begin
        assume (owed_q[r][result_tag_i[r]]);
      end
    end
    if (rec_done_valid_i) begin
      assume (resp_owed_q[rec_done_tag_i]);
    end
  end

  // Check dispatch: a free tag, and a job with cont or more only into an idle queue
  always_comb begin
    if (rst_ni && alloc_valid) begin
      assert (32'(alloc.tag) < Tags);
      assert (!alive_q[alloc.tag]);
      assert (32'(alloc.qid) < Queues);
      assert (dispatch == (NumQueues'(1) << alloc.qid));
    end
    if (rst_ni && !alloc_valid) begin
      assert (dispatch == '0);
    end
    for (int q = 0; q < Queues; q++) begin
      if (rst_ni && dispatch[q] && (head[q].cont || head[q].more)) begin
        assert (flight[q] == '0);
      end
    end
  end

  // Check that a stream job enters its datapath with its flags, alone in its queue
  always_comb begin
    if (rst_ni && comp_new_q) begin
      assert (cjob_valid && (cjob.tag == new_tag_q));
      assert ((cjob.stream.cont || cjob.stream.more) == new_stream_q);
      if (new_stream_q) begin
        assert (flight[owner_q[new_tag_q]] == 1);
      end
    end
    if (rst_ni && decomp_new_q) begin
      assert (djob_valid && (djob.tag == new_tag_q));
      assert ((djob.stream.cont || djob.stream.more) == new_stream_q);
      if (new_stream_q) begin
        assert (flight[owner_q[new_tag_q]] == 1);
      end
    end
  end

  // Check that a state block is read only for an idle queue, one read at a time
  always_comb begin
    if (rst_ni && state_req_valid && state_req_ready_i) begin
      assert (!state_pend_q);
      assert (state_req_addr == (CtxInBase | (addr_t'(state_req_addr[QueueBit]) << QueueBit)));
      assert (flight[state_req_addr[QueueBit]] == '0);
    end
  end

  cqe_t record;

  assign record = cqe_t'(rec_beat.data);

  // Check each record request: one write at a time, a record only for the oldest job of its
  // queue in the slot reserved for it, and a state block only for a save job before its record
  always_comb begin
    if (rst_ni && rec_req_take) begin
      assert (!write_open_q);
      assert (alive_q[req_tag]);
      assert (!asked_q[req_tag]);
      if (req_state) begin
        assert (save_q[req_tag] && !local_q[req_tag]);
        assert (!state_asked_q[req_tag]);
        assert (rec_req.addr == (CtxOutBase | (addr_t'(req_queue) << QueueBit)));
      end else begin
        assert (order_q[req_tag] == retired_q[req_queue]);
        assert (!rec_open[req_queue]);
        assert (rec_req.len == len_t'(CqeBytes));
        assert (rec_req.addr == (CqBase * addr_t'(req_queue)
                                 + (addr_t'(req_slot[1:0]) << CqeShift)));
      end
    end
    if (rst_ni && rec_valid && (beats_owed_q != '0)) begin
      assert (rec_beat.last == (beats_owed_q == 2'd1));
    end
    if (rst_ni && rec_take && !write_state_q) begin
      assert (record.job_id == 32'({owner_q[write_tag_q], order_q[write_tag_q]}));
      assert (record.qid == 8'(owner_q[write_tag_q]));
    end
  end

  // Check that each job leaves flight once: a written record of the oldest job that asked
  // for it, or a discard of the oldest job, never both in one cycle
  always_comb begin
    for (int q = 0; q < Queues; q++) begin
      if (rst_ni && retire[q]) begin
        assert (oldest_found[q]);
      end
      if (rst_ni && discard[q]) begin
        assert (!(done_ok_record && (done_queue == q)));
      end
    end
    if (rst_ni && rec_done_valid_i && !resp_state_q[rec_done_tag_i]) begin
      assert (alive_q[rec_done_tag_i] && asked_q[rec_done_tag_i]);
      assert (oldest[done_queue] == rec_done_tag_i);
    end
  end

`ifdef FORMAL_COVER
  // Reach the cases the checks are about
  logic [1:0] rec_failed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_failed_q <= '0;
    end else if (rec_done_valid_i && !resp_state_q[rec_done_tag_i] && rec_done_fail_i
                 && (rec_mode[done_queue] != RecDiscard)) begin
      rec_failed_q[done_queue] <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (dispatch[1] && head[1].cont && (retired_q[1] != '0));
      cover (dispatch[0] && head[0].more && (flight[1] != '0));
      cover (flight[0] == 2);
      cover (discard[0]);
      cover (done_ok_record && (done_queue == 1'b1) && rec_failed_q[1]);
      cover (fetch_done[0] && fetch_err_i && q_stat[0].enabled);
      cover (dispatch[1] && head[1].cont && load_failed[1] && alloc.local_job);
      cover (dispatch[0] && head[0].cont && !alloc.local_job);
      cover (dispatch[0] && head[0].cont && alloc.local_job && (alloc.local_err == ErrDictRead));
    end
  end
`endif

`ifdef FORMAL_INDUCTION
  // Prove the invariants that make the checks inductive
  logic stage;
  logic stage_early;

  assign stage = u_cpl.addr_pend_q || u_cpl.rec_req_valid_q || u_cpl.rec_valid_q || u_cpl.state_q;
  assign stage_early = u_cpl.addr_pend_q || u_cpl.rec_req_valid_q;

  // Find the queues that owe a response
  logic [NumQueues-1:0] owing;

  always_comb begin
    owing = '0;
    for (int t = 0; t < NumTags; t++) begin
      if (resp_owed_q[t]) begin
        owing[owner_q[t]] = 1'b1;
      end
    end
  end

  // Check the harness's own bookkeeping
  always_comb begin
    if (rst_ni) begin
      for (int q = 0; q < NumQueues; q++) begin
        assert (head[q].wait_idle == (head[q].cont || head[q].more));
        if (q >= Queues) begin
          assert (!fetch_pend_q[q]);
        end
      end
      for (int q = 0; q < 2; q++) begin
        assert (seq_t'(flight[q]) == seq_t'(sent_q[q] - retired_q[q]));
        if (q >= Queues) begin
          assert (flight[q] == '0);
        end
      end
      for (int t = 0; t < NumTags; t++) begin
        if (t >= Tags) begin
          assert (!alive_q[t]);
        end
        if (alive_q[t] && save_q[t]) begin
          assert (!local_q[t]);
        end
        if (alive_q[t]) begin
          assert (seq_t'(order_q[t] - retired_q[owner_q[t]]) < seq_t'(flight[owner_q[t]]));
        end
        for (int u = 0; u < NumTags; u++) begin
          if ((t != u) && alive_q[t] && alive_q[u] && (owner_q[t] == owner_q[u])) begin
            assert (order_q[t] != order_q[u]);
          end
        end
        for (int r = 0; r < 6; r++) begin
          if (owed_q[r][t]) begin
            assert (alive_q[t] && !local_q[t]);
          end
        end
        if (owed_q[ResCompCtx][t] || owed_q[ResDecompCtx][t]) begin
          assert (save_q[t]);
        end
        if (owed_q[ResComp][t] || owed_q[ResCompWr][t] || owed_q[ResCompCtx][t]) begin
          assert (!decomp_q[t]);
        end
        if (owed_q[ResDecomp][t] || owed_q[ResDecompWr][t] || owed_q[ResDecompCtx][t]) begin
          assert (decomp_q[t]);
        end
        if (resp_owed_q[t]) begin
          assert (alive_q[t]);
          assert (order_q[t] == retired_q[owner_q[t]]);
          assert (!(write_open_q && (write_tag_q == tag_t'(t))));
          assert (!(stage && (u_cpl.addr_tag_q == tag_t'(t))));
        end
        if (resp_owed_q[t] && resp_state_q[t]) begin
          assert (save_q[t] && !local_q[t]);
        end
      end
      if (!write_open_q) begin
        assert (beats_owed_q == '0);
      end
    end
  end

  // Read the tag table words
  tag_job_t job_word[NumTags];

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      job_word[t] = tag_job_t'(u_cpl.u_job_ram.g_flops.mem_q[t]);
    end
  end

  // Check the tag table against the jobs in flight
  always_comb begin
    if (rst_ni) begin
      for (int t = 0; t < NumTags; t++) begin
        if (t < Tags) begin
          assert (u_cpl.in_use_q[t] == alive_q[t]);
        end
        if (alive_q[t]) begin
          assert (u_cpl.qid_q[t] == qid_t'(owner_q[t]));
          assert (u_cpl.local_q[t] == local_q[t]);
          assert (u_cpl.save_q[t] == save_q[t]);
          assert (u_cpl.slot_q[t] == ring_idx_t'(2'(order_q[t] - base[owner_q[t]])));
          assert (job_word[t].job_id == 32'({owner_q[t], order_q[t]}));
          if (save_q[t]) begin
            assert (job_word[t].ctx_addr == (CtxOutBase | (addr_t'(owner_q[t]) << QueueBit)));
          end
          assert (u_cpl.rec_sent_q[t] == (asked_q[t]
                                          || (stage_early && !u_cpl.state_q
                                              && (u_cpl.addr_tag_q == tag_t'(t)))));
          assert (u_cpl.state_out_q[t] == ((stage && u_cpl.state_q
                                            && (u_cpl.addr_tag_q == tag_t'(t)))
                                           || (resp_owed_q[t] && resp_state_q[t])));
          assert (state_asked_q[t] == ((write_open_q && write_state_q
                                        && (write_tag_q == tag_t'(t)))
                                       || (resp_owed_q[t] && resp_state_q[t])
                                       || u_cpl.state_done_q[t]));
          if (asked_q[t] || state_asked_q[t] || resp_owed_q[t]) begin
            assert (u_cpl.complete[t]);
          end
          assert (asked_q[t] == ((write_open_q && !write_state_q && (write_tag_q == tag_t'(t)))
                                 || (resp_owed_q[t] && !resp_state_q[t])));
        end
        if (owed_q[ResComp][t] || owed_q[ResDecomp][t]) begin
          assert (!u_cpl.dp_done_q[t]);
          assert (!(owed_q[ResComp][t] && owed_q[ResDecomp][t]));
        end
        if (owed_q[ResCompWr][t] || owed_q[ResDecompWr][t]) begin
          assert (!u_cpl.wr_done_q[t]);
          assert (!(owed_q[ResCompWr][t] && owed_q[ResDecompWr][t]));
        end
        if (owed_q[ResCompCtx][t] || owed_q[ResDecompCtx][t]) begin
          assert (!u_cpl.ctx_done_q[t]);
          assert (!(owed_q[ResCompCtx][t] && owed_q[ResDecompCtx][t]));
        end
      end
    end
  end

  // Check the requests that dispatch holds for the datapaths
  always_comb begin
    if (rst_ni && cjob_valid) begin
      assert (alive_q[cjob.tag] && !local_q[cjob.tag] && !decomp_q[cjob.tag]);
      assert (!u_cpl.dp_done_q[cjob.tag]);
      assert (!owed_q[ResComp][cjob.tag] && !owed_q[ResDecomp][cjob.tag]);
      assert (cjob.stream.save == save_q[cjob.tag]);
      assert (!u_cpl.ctx_done_q[cjob.tag]);
      assert (!owed_q[ResCompCtx][cjob.tag] && !owed_q[ResDecompCtx][cjob.tag]);
    end
    if (rst_ni && djob_valid) begin
      assert (alive_q[djob.tag] && !local_q[djob.tag] && decomp_q[djob.tag]);
      assert (!u_cpl.dp_done_q[djob.tag]);
      assert (!owed_q[ResComp][djob.tag] && !owed_q[ResDecomp][djob.tag]);
      assert (djob.stream.save == save_q[djob.tag]);
      assert (!u_cpl.ctx_done_q[djob.tag]);
      assert (!owed_q[ResCompCtx][djob.tag] && !owed_q[ResDecompCtx][djob.tag]);
    end
    if (rst_ni && cdst_req_valid) begin
      assert (alive_q[cdst_req.tag] && !local_q[cdst_req.tag] && !decomp_q[cdst_req.tag]);
      assert (!u_cpl.wr_done_q[cdst_req.tag]);
      assert (!owed_q[ResCompWr][cdst_req.tag] && !owed_q[ResDecompWr][cdst_req.tag]);
    end
    if (rst_ni && ddst_req_valid) begin
      assert (alive_q[ddst_req.tag] && !local_q[ddst_req.tag] && decomp_q[ddst_req.tag]);
      assert (!u_cpl.wr_done_q[ddst_req.tag]);
      assert (!owed_q[ResCompWr][ddst_req.tag] && !owed_q[ResDecompWr][ddst_req.tag]);
    end
  end

  // Check the record stage: one write from choice to last beat, its response owed after
  always_comb begin
    if (rst_ni) begin
      assert (32'(u_cpl.addr_pend_q) + 32'(u_cpl.rec_req_valid_q) + 32'(write_open_q) <= 1);
      assert (stage == (stage_early || write_open_q));
      assert (!(u_cpl.rec_valid_q && u_cpl.state_q));
      if (u_cpl.state_q) begin
        assert (u_cpl.state_word_q <= 4'd9);
      end
      if (stage) begin
        assert (u_cpl.rec_valid_q || u_cpl.state_q);
        assert (u_cpl.complete[u_cpl.addr_tag_q]);
        assert (alive_q[u_cpl.addr_tag_q]);
        assert (u_cpl.addr_qid_q == qid_t'(owner_q[u_cpl.addr_tag_q]));
        assert (order_q[u_cpl.addr_tag_q] == retired_q[owner_q[u_cpl.addr_tag_q]]);
        assert (u_cpl.rec_out_q[u_cpl.addr_qid_q]);
        if (u_cpl.state_q) begin
          assert (save_q[u_cpl.addr_tag_q] && !local_q[u_cpl.addr_tag_q]);
          assert (!u_cpl.state_done_q[u_cpl.addr_tag_q]);
          assert (u_cpl.job_rd.ctx_addr == (CtxOutBase | (addr_t'(u_cpl.addr_qid_q) << QueueBit)));
        end else begin
          assert (u_cpl.addr_slot_q == u_cpl.slot_q[u_cpl.addr_tag_q]);
          assert (u_cpl.job_rd.job_id
                  == 32'({owner_q[u_cpl.addr_tag_q], order_q[u_cpl.addr_tag_q]}));
        end
      end
      if (stage_early && u_cpl.state_q) begin
        assert (!u_cpl.state_second_q);
      end
      if (u_cpl.rec_req_valid_q) begin
        assert (u_cpl.rec_req_q.tag == u_cpl.addr_tag_q);
        assert (u_cpl.rec_req_q.len == (u_cpl.state_q ? len_t'(CtxStateBytes) : len_t'(CqeBytes)));
        if (u_cpl.state_q) begin
          assert (u_cpl.rec_req_q.addr == (CtxOutBase | (addr_t'(u_cpl.addr_qid_q) << QueueBit)));
        end else begin
          assert (u_cpl.rec_req_q.addr == (CqBase * addr_t'(u_cpl.addr_qid_q)
                                           + (addr_t'(u_cpl.addr_slot_q) << CqeShift)));
        end
      end
      if (write_open_q) begin
        assert (write_tag_q == u_cpl.addr_tag_q);
        assert (write_state_q == u_cpl.state_q);
        assert (beats_owed_q == (u_cpl.state_q ? (u_cpl.state_second_q ? 2'd1 : 2'd2) : 2'd1));
      end
      for (int q = 0; q < NumQueues; q++) begin
        assert (u_cpl.rec_out_q[q] == ((stage && (u_cpl.addr_qid_q == qid_t'(q))) || owing[q]));
        assert (!(stage && (u_cpl.addr_qid_q == qid_t'(q)) && owing[q]));
      end
      for (int t = 0; t < NumTags; t++) begin
        for (int u = 0; u < NumTags; u++) begin
          if ((t != u) && resp_owed_q[t] && resp_owed_q[u]) begin
            assert (owner_q[t] != owner_q[u]);
          end
        end
      end
    end
  end

  // Check the load against the queue it reads for: its head waits, unloaded, with no job in
  // flight and no descriptor read pending
  localparam logic [2:0] LoadIdle = 3'd0;
  localparam logic [2:0] LoadRequest = 3'd1;
  localparam logic [2:0] LoadData = 3'd2;
  localparam logic [2:0] LoadCheck = 3'd4;

  always_comb begin
    if (rst_ni) begin
      assert (3'(u_load.state_q) <= LoadCheck);
      assert (state_pend_q == (3'(u_load.state_q) == LoadData));
      if (state_pend_q) begin
        assert (state_second_q == u_load.second_q);
      end
      if (3'(u_load.state_q) == LoadRequest) begin
        assert (!u_load.second_q);
      end
      for (int q = 0; q < NumQueues; q++) begin
        if (head[q].cont && (head[q].err == ErrNone)) begin
          assert (head[q].kind != KindLocal);
        end
        if (head[q].cont) begin
          assert (head[q].dict.addr == (CtxInBase | (addr_t'(q) << QueueBit)));
        end
        if (head[q].more) begin
          assert (head[q].ctx_out_addr == (CtxOutBase | (addr_t'(q) << QueueBit)));
        end
      end
      for (int s = 0; s < 2; s++) begin
        if (u_load.slots_q[s].valid) begin
          assert (32'(u_load.slots_q[s].qid) < Queues);
        end
      end
      if (3'(u_load.state_q) != LoadIdle) begin
        assert (32'(u_load.qid_q) < Queues);
        assert (!fetch_pend_q[u_load.qid_q]);
        assert (head[u_load.qid_q].cont && (head[u_load.qid_q].err == ErrNone));
        assert (u_load.target_q == (head[u_load.qid_q].kind == KindDecompress));
        assert (!u_load.slots_q[u_load.target_q].valid);
        assert (u_load.ctx_addr_q == (CtxInBase | (addr_t'(u_load.qid_q) << QueueBit)));
        assert (flight[u_load.qid_q[0]] == '0);
      end
    end
  end

  for (genvar q = 0; q < Queues; q++) begin : g_load_check
    always_comb begin
      if (rst_ni) begin
        assert (fetch_pend_q[q] == g_queue[q].g_present.u_queue.fetch_pending_q);
        if (g_queue[q].g_present.u_queue.head_valid_q) begin
          assert (!fetch_pend_q[q]);
        end
        if ((3'(u_load.state_q) != LoadIdle) && (u_load.qid_q == qid_t'(q))) begin
          assert (!g_queue[q].g_present.u_queue.enable_q
                  || g_queue[q].g_present.u_queue.head_valid_q);
        end
      end
    end
  end

  // Check the order FIFOs and the CQ reservations against the jobs in flight
  for (genvar q = 0; q < Queues; q++) begin : g_order_check
    always_comb begin
      if (rst_ni) begin
        assert (u_cpl.g_order[q].g_present.u_order.count_q == 5'(flight[q]));
        assert (u_cpl.g_order[q].g_present.u_order.wr_ptr_q
                == 4'(u_cpl.g_order[q].g_present.u_order.rd_ptr_q + 4'(flight[q])));
        for (int t = 0; t < NumTags; t++) begin
          if (alive_q[t] && (owner_q[t] == q)) begin
            assert (u_cpl.g_order[q].g_present.u_order.mem_q[4'(
                u_cpl.g_order[q].g_present.u_order.rd_ptr_q + 4'(order_q[t] - retired_q[q]))]
                    == tag_t'(t));
          end
        end
        assert (g_queue[q].g_present.u_queue.cq_resv_q == ring_idx_t'(2'(sent_q[q] - base[q])));
        if (!q_stat[q].enabled) begin
          assert (!dispatch[q]);
        end
      end
    end
  end
`endif
`endif

endmodule
