// Command processor record checks

module abz_cmd_sva
  import abz_pkg::*;
  import abz_cmd_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       s_axil_awvalid_i,
    input logic                       s_axil_awready_o,
    input logic     [  AxilAddrW-1:0] s_axil_awaddr_i,
    input logic                       s_axil_wvalid_i,
    input logic                       s_axil_wready_o,
    input logic     [  AxilDataW-1:0] s_axil_wdata_i,
    input logic     [AxilDataW/8-1:0] s_axil_wstrb_i,
    input logic                       s_axil_bvalid_o,
    input logic                       s_axil_bready_i,
    input logic     [            1:0] s_axil_bresp_o,
    input logic                       sqe_req_valid_o,
    input logic                       sqe_req_ready_i,
    input buf_req_t                   sqe_req_o,
    input logic                       sqe_valid_i,
    input logic                       sqe_ready_o,
    input beat_t                      sqe_i,
    input logic                       rec_req_valid_o,
    input logic                       rec_req_ready_i,
    input buf_req_t                   rec_req_o,
    input logic                       rec_valid_o,
    input logic                       rec_ready_i,
    input beat_t                      rec_o,
    input logic                       rec_done_valid_i,
    input logic                       rec_done_ready_o,
    input wr_done_t                   rec_done_i,
    input logic     [  NumQueues-1:0] dispatch_i
);

  `include "abz_assert.svh"
`ABZ_ASSERT_RESET_SEEN

  typedef struct {
    logic [31:0] job_id;
    ring_idx_t   sq_slot;
    logic [7:0]  opcode;
    framing_e    framing;
    logic        cont;
    logic        more;
    addr_t       ctx_in;
    addr_t       ctx_out;
    logic [31:0] stream_seq;
  } job_t;

  // What a record port transfer carries
  typedef struct {
    int   q;
    logic state;
  } rec_xfer_t;

  // Queue state as the host sees it
  addr_t                       sq_base_q           [NumQueues];
  addr_t                       cq_base_q           [NumQueues];
  int unsigned                 sq_log2_q           [NumQueues];
  int unsigned                 cq_log2_q           [NumQueues];
  logic        [NumQueues-1:0] enabled_q;
  logic        [NumQueues-1:0] was_enabled_q;
  logic        [NumQueues-1:0] failed_q;
  logic        [NumQueues-1:0] rec_open_q;
  int unsigned                 rec_next_q          [NumQueues];
  job_t                        jobs_q              [NumQueues] [$];
  int unsigned                 dispatched_q        [NumQueues];
  logic        [NumQueues-1:0] state_sent_q;
  logic        [NumQueues-1:0] state_ok_q;

  // Transfers in flight on the register port, the fetch port and the record port
  logic        [AxilAddrW-1:0] aw_q                [        $];
  logic        [AxilDataW-1:0] w_q                 [        $];
  int                          fetch_q             [        $];
  ring_idx_t                   fetch_slot_q        [        $];
  logic        [ AxiDataW-1:0] first_data_q;
  logic                        first_ok_q;
  logic                        first_seen_q;
  rec_xfer_t                   rec_beat_q          [        $];
  rec_xfer_t                   rec_done_q          [        $];
  logic                        state_second_q;
  logic        [ AxiDataW-1:0] state_first_q;
  logic                        rec_req_seen_q;
  int unsigned                 checked_q;

  // Results of the checks in this cycle
  logic                        req_known;
  logic                        req_slot_ok;
  logic                        req_allowed;
  logic                        beat_known;
  logic                        beat_ok;
  logic                        done_known;
  logic                        rec_req_rise;
  logic                        req_state;
  logic                        stream_alone;
  logic                        load_known;
  logic                        load_alone;
  logic                        state_known;
  logic                        state_allowed;
  logic                        state_beat_ok;
  logic                        state_before_record;

  logic        [NumQueues-1:0] popped;

  assign rec_req_rise = rec_req_valid_o && !rec_req_seen_q;
  assign req_state    = (rec_req_o.len == len_t'(CtxStateBytes));

  // Queue whose oldest job has its record written in this cycle
  always_comb begin
    popped = '0;
    if (rec_done_valid_i && rec_done_ready_o && (rec_done_q.size() != 0)) begin
      if ((rec_done_q[0].q >= 0) && !rec_done_q[0].state && (rec_done_i.err == ErrNone)
          && (jobs_q[rec_done_q[0].q].size() != 0)) begin
        popped[rec_done_q[0].q] = 1'b1;
      end
    end
  end

  // CRC-32 of the first bytes of a state block, bit by bit as zlib's crc32() computes it
  function automatic logic [31:0] block_crc(logic [2*AxiDataW-1:0] block, int unsigned nbytes);
    logic [31:0] crc;
    crc = 32'hffff_ffff;
    for (int unsigned b = 0; b < nbytes; b++) begin
      crc = crc ^ {24'd0, block[8*b+:8]};
      for (int i = 0; i < 8; i++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hedb8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction
  // Find the queue whose ring holds an address, preferring a queue that is enabled
  function automatic int find_queue(addr_t addr, logic sq);
    int found;
    found = -1;
    for (int q = NumQueues - 1; q >= 0; q--) begin
      addr_t           base;
      longint unsigned span;
      base = sq ? sq_base_q[q] : cq_base_q[q];
      span = longint'(sq ? SqeBytes : CqeBytes) << (sq ? sq_log2_q[q] : cq_log2_q[q]);
      if ((addr >= base) && (addr < base + addr_t'(span))) begin
        if (enabled_q[q] || (found < 0) || !enabled_q[found]) begin
          found = q;
        end
      end
    end
    return found;
  endfunction

  always_comb begin
    int          q;
    int unsigned slot;
    cqe_t        cqe;
    q                   = -1;
    slot                = 0;
    cqe                 = '0;
    req_known           = 1'b1;
    req_slot_ok         = 1'b1;
    req_allowed         = 1'b1;
    beat_known          = 1'b1;
    beat_ok             = 1'b1;
    done_known          = 1'b1;
    stream_alone        = 1'b1;
    load_known          = 1'b1;
    load_alone          = 1'b1;
    state_known         = 1'b1;
    state_allowed       = 1'b1;
    state_beat_ok       = 1'b1;
    state_before_record = 1'b1;

    // Check that a job with cont or more leaves its queue with no other job in flight
    for (int d = 0; d < NumQueues; d++) begin
      if (dispatch_i[d] && (jobs_q[d].size() > dispatched_q[d])) begin
        if (jobs_q[d][dispatched_q[d]].cont || jobs_q[d][dispatched_q[d]].more) begin
          stream_alone = stream_alone && (dispatched_q[d] == 0);
        end
      end
    end

    // Check that a state block is read only for the head of an idle queue. The read may still
    // go out after its queue was disabled, so the queue's enable is not required.
    if (sqe_req_valid_o && (find_queue(sqe_req_o.addr, 1'b1) < 0)) begin
      load_known = 1'b0;
      load_alone = 1'b0;
      for (int l = 0; l < NumQueues; l++) begin
        if ((jobs_q[l].size() > dispatched_q[l])
            && jobs_q[l][dispatched_q[l]].cont
            && (jobs_q[l][dispatched_q[l]].ctx_in == sqe_req_o.addr)) begin
          load_known = 1'b1;
          load_alone = load_alone || (dispatched_q[l] == 0);
        end
      end
    end

    // Check a state block write against the oldest job of a queue
    if (rec_req_valid_o && req_state) begin
      state_known = 1'b0;
      for (int w = 0; w < NumQueues; w++) begin
        if ((jobs_q[w].size() != 0) && (dispatched_q[w] != 0) && jobs_q[w][0].more
            && (jobs_q[w][0].ctx_out == rec_req_o.addr)) begin
          state_known   = 1'b1;
          state_allowed = state_allowed && !state_sent_q[w];
          if (rec_req_rise) begin
            state_allowed = state_allowed && (enabled_q[w] || was_enabled_q[w]) && !failed_q[w]
                && !rec_open_q[w];
          end
        end
      end
    end

    // Check a record request against the next slot of its queue
    if (rec_req_valid_o && !req_state) begin
      q         = find_queue(rec_req_o.addr, 1'b0);
      req_known = (q >= 0);
      if (req_known) begin
        slot = rec_next_q[q] & ((1 << cq_log2_q[q]) - 1);
        req_slot_ok = (rec_req_o.addr == cq_base_q[q] + addr_t'(slot * CqeBytes))
                   && (rec_req_o.len == len_t'(CqeBytes)) && (jobs_q[q].size() != 0);
        req_allowed = (enabled_q[q] || was_enabled_q[q]) && !failed_q[q] && !rec_open_q[q];
      end
    end

    // Check a record against the job that owns its slot, and a state block against its job
    if (rec_valid_o && rec_ready_i) begin
      beat_known = (rec_beat_q.size() != 0) && (rec_beat_q[0].q >= 0);
      if (beat_known) begin
        q          = rec_beat_q[0].q;
        cqe        = cqe_t'(rec_o.data);
        beat_known = (jobs_q[q].size() != 0);
        if (beat_known && rec_beat_q[0].state) begin
          if (state_second_q) begin
            ctx_state_t block;
            block = ctx_state_t'({rec_o.data, state_first_q});
            state_beat_ok = rec_o.last && (rec_o.nbytes == BeatCntW'(BeatBytes))
                && (block.magic == CtxMagic) && (block.version == CtxVersion)
                && (block.direction == jobs_q[q][0].opcode)
                && (block.framing == 8'(jobs_q[q][0].framing))
                && (block.seq == jobs_q[q][0].stream_seq + 1)
                && (block.crc == block_crc({rec_o.data, state_first_q}, CtxStateBytes - 4));
          end else begin
            state_beat_ok = !rec_o.last && (rec_o.nbytes == BeatCntW'(BeatBytes));
          end
        end else if (beat_known) begin
          // A more job that succeeds has had its state block written
          if (jobs_q[q][0].more && (cqe.err == ErrNone)) begin
            state_before_record = state_sent_q[q] && state_ok_q[q];
          end
          if (state_sent_q[q]) begin
            state_before_record = state_before_record
                && ((cqe.err == ErrNone) == state_ok_q[q])
                && (state_ok_q[q] || (cqe.err == ErrDstWrite));
          end
          beat_ok = rec_o.last && (rec_o.nbytes == BeatCntW'(CqeBytes))
                 && (cqe.job_id == jobs_q[q][0].job_id) && (cqe.qid == 8'(q))
                 && (cqe.phase == !((rec_next_q[q] >> cq_log2_q[q]) & 1))
                 && (32'(cqe.sq_head) == ((32'(jobs_q[q][0].sq_slot) + 1)
                                          & ((32'd1 << sq_log2_q[q]) - 1)));
        end
      end
    end

    if (rec_done_valid_i && rec_done_ready_o) begin
      done_known = (rec_done_q.size() != 0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NumQueues; q++) begin
        sq_base_q[q]    <= '0;
        cq_base_q[q]    <= '0;
        sq_log2_q[q]    <= 0;
        cq_log2_q[q]    <= 0;
        rec_next_q[q]   <= 0;
        dispatched_q[q] <= 0;
        jobs_q[q].delete();
      end
      state_sent_q   <= '0;
      state_ok_q     <= '0;
      state_second_q <= 1'b0;
      state_first_q  <= '0;
      enabled_q      <= '0;
      was_enabled_q  <= '0;
      failed_q       <= '0;
      rec_open_q     <= '0;
      first_data_q   <= '0;
      first_ok_q     <= 1'b0;
      first_seen_q   <= 1'b0;
      rec_req_seen_q <= 1'b0;
      checked_q      <= 0;
      aw_q.delete();
      w_q.delete();
      fetch_q.delete();
      fetch_slot_q.delete();
      rec_beat_q.delete();
      rec_done_q.delete();
    end else begin
      rec_req_seen_q <= rec_req_valid_o && !rec_req_ready_i;
      was_enabled_q  <= enabled_q;

      // Count the jobs that left each queue's head, less the one whose record was written. The
      // count comes ahead of the register writes, so that an enable clears it even when jobs
      // whose records were discarded are still counted.
      for (int q = 0; q < NumQueues; q++) begin
        dispatched_q[q] <= dispatched_q[q] + ((dispatch_i[q] && (jobs_q[q].size() > dispatched_q[q])) ? 1 : 0)
            - ((popped[q] && (dispatched_q[q] != 0)) ? 1 : 0);
      end

      // Apply register writes that were answered with OKAY
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_q.push_back(s_axil_awaddr_i);
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_q.push_back(s_axil_wdata_i);
      end
      if (s_axil_bvalid_o && s_axil_bready_i && (aw_q.size() != 0) && (w_q.size() != 0)) begin
        logic [AxilAddrW-1:0] addr;
        logic [AxilDataW-1:0] data;
        int                   q;
        addr = aw_q.pop_front();
        data = w_q.pop_front();
        q    = (int'(addr) - int'(QueueBlockBase)) >> QueueBlockShift;
        if ((s_axil_bresp_o == 2'b00) && (addr >= QueueBlockBase) && (q < NumQueues)) begin
          unique case ({
            addr[QueueOffW-1:2], 2'b00
          })
            QRegCtrl: begin
              if (data[0] && !enabled_q[q]) begin
                enabled_q[q]    <= 1'b1;
                failed_q[q]     <= 1'b0;
                rec_next_q[q]   <= 0;
                dispatched_q[q] <= 0;
                state_sent_q[q] <= 1'b0;
                state_ok_q[q]   <= 1'b0;
                jobs_q[q].delete();
              end else if (!data[0]) begin
                enabled_q[q] <= 1'b0;
              end
            end
            QRegSqBaseLo: sq_base_q[q][31:0] <= data;
            QRegSqBaseHi: sq_base_q[q][63:32] <= data;
            QRegCqBaseLo: cq_base_q[q][31:0] <= data;
            QRegCqBaseHi: cq_base_q[q][63:32] <= data;
            QRegSqSize: sq_log2_q[q] <= int'(data[4:0]);
            QRegCqSize: cq_log2_q[q] <= int'(data[4:0]);
            QRegErrClear: begin
              if (data[0]) begin
                failed_q[q] <= 1'b0;
              end
            end
            default: ;
          endcase
        end
      end

      // Note each descriptor read as its queue's next job
      if (sqe_req_valid_o && sqe_req_ready_i) begin
        int q;
        q = find_queue(sqe_req_o.addr, 1'b1);
        fetch_q.push_back(q);
        fetch_slot_q.push_back(ring_idx_t'((sqe_req_o.addr - sq_base_q[(q<0)?0 : q]) >> $clog2(
                               SqeBytes)));
      end
      if (sqe_valid_i && sqe_ready_o) begin
        if (!first_seen_q && !sqe_i.last) begin
          first_seen_q <= 1'b1;
          first_data_q <= sqe_i.data;
          first_ok_q   <= (sqe_i.err == ErrNone) && (sqe_i.nbytes == BeatCntW'(BeatBytes));
        end else if (fetch_q.size() != 0) begin
          int        q;
          ring_idx_t slot;
          q    = fetch_q.pop_front();
          slot = fetch_slot_q.pop_front();
          first_seen_q <= 1'b0;
          if ((q >= 0) && enabled_q[q] && first_seen_q && first_ok_q && (sqe_i.err == ErrNone)
              && (sqe_i.nbytes == BeatCntW'(BeatBytes))) begin
            desc_t desc;
            desc = desc_t'({sqe_i.data, first_data_q});
            jobs_q[q].push_back('{job_id: desc.job_id, sq_slot: slot, opcode: desc.opcode,
                                framing: desc.framing, cont: desc.flags.cont,
                                more: desc.flags.more, ctx_in: desc.load_addr,
                                ctx_out: desc.ctx_out_addr, stream_seq: desc.stream_seq});
          end
        end
      end

      // Pair each record and state block with its request, then each result with its transfer
      if (rec_req_valid_o && rec_req_ready_i) begin
        rec_xfer_t xfer;
        xfer.state = req_state;
        xfer.q     = -1;
        if (req_state) begin
          for (int q = 0; q < NumQueues; q++) begin
            if ((jobs_q[q].size() != 0) && jobs_q[q][0].more
                && (jobs_q[q][0].ctx_out == rec_req_o.addr)) begin
              xfer.q = q;
            end
          end
        end else begin
          xfer.q = find_queue(rec_req_o.addr, 1'b0);
        end
        rec_beat_q.push_back(xfer);
        if (xfer.q >= 0) begin
          rec_open_q[xfer.q] <= 1'b1;
        end
      end
      if (rec_valid_o && rec_ready_i && (rec_beat_q.size() != 0)) begin
        if (rec_beat_q[0].state && !state_second_q) begin
          state_second_q <= 1'b1;
          state_first_q  <= rec_o.data;
        end else begin
          state_second_q <= 1'b0;
          if (!rec_beat_q[0].state) begin
            checked_q <= checked_q + 1;
          end
          rec_done_q.push_back(rec_beat_q.pop_front());
        end
      end
      if (rec_done_valid_i && rec_done_ready_o && (rec_done_q.size() != 0)) begin
        rec_xfer_t xfer;
        int        q;
        xfer = rec_done_q.pop_front();
        q    = xfer.q;
        if ((q >= 0) && xfer.state) begin
          rec_open_q[q]   <= 1'b0;
          state_sent_q[q] <= 1'b1;
          state_ok_q[q]   <= (rec_done_i.err == ErrNone);
        end else if (q >= 0) begin
          rec_open_q[q] <= 1'b0;
          if (rec_done_i.err == ErrNone) begin
            rec_next_q[q]   <= rec_next_q[q] + 1;
            state_sent_q[q] <= 1'b0;
            state_ok_q[q]   <= 1'b0;
            if (jobs_q[q].size() != 0) begin
              void'(jobs_q[q].pop_front());
            end
          end else if (enabled_q[q]) begin
            failed_q[q] <= 1'b1;
          end
        end
      end
    end
  end

  // Check that records go only to the slot reserved for their job, one at a time per queue
  `ABZ_ASSERT(CmdRecQueueKnown_A, rec_req_valid_o && !req_state |-> req_known)
  `ABZ_ASSERT(CmdRecSlot_A, rec_req_valid_o && !req_state |-> req_slot_ok)
  `ABZ_ASSERT(CmdRecAllowed_A, rec_req_rise && !req_state |-> req_allowed)

  // Check that a stream job is dispatched, and its state block read, only in an idle queue
  `ABZ_ASSERT(CmdStreamAlone_A, stream_alone)
  `ABZ_ASSERT(CmdLoadKnown_A, sqe_req_valid_o |-> load_known)
  `ABZ_ASSERT(CmdLoadAlone_A, sqe_req_valid_o |-> load_alone)

  // Check each state block write: the oldest job's context, ahead of its record, and correct
  `ABZ_ASSERT(CmdStateKnown_A, rec_req_valid_o && req_state |-> state_known)
  `ABZ_ASSERT(CmdStateAllowed_A, rec_req_valid_o && req_state |-> state_allowed)
  `ABZ_ASSERT(CmdStateContents_A, rec_valid_o && rec_ready_i |-> state_beat_ok)
  `ABZ_ASSERT(CmdStateBeforeRecord_A, rec_valid_o && rec_ready_i |-> state_before_record)

  // Check that each record carries the job that owns its slot
  `ABZ_ASSERT(CmdRecPaired_A, rec_valid_o && rec_ready_i |-> beat_known)
  `ABZ_ASSERT(CmdRecContents_A, rec_valid_o && rec_ready_i |-> beat_ok)
  `ABZ_ASSERT(CmdRecResultPaired_A, rec_done_valid_i && rec_done_ready_o |-> done_known)

  // Report how many records were compared
  final begin
    $display("%m: %0d completion records checked since the last reset", checked_q);
  end

endmodule
