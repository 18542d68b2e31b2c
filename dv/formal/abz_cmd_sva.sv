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
    input wr_done_t                   rec_done_i
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  typedef struct {
    logic [31:0] job_id;
    ring_idx_t   sq_slot;
  } job_t;

  // Queue state as the host sees it
  addr_t                       sq_base_q      [NumQueues];
  addr_t                       cq_base_q      [NumQueues];
  int unsigned                 sq_log2_q      [NumQueues];
  int unsigned                 cq_log2_q      [NumQueues];
  logic        [NumQueues-1:0] enabled_q;
  logic        [NumQueues-1:0] was_enabled_q;
  logic        [NumQueues-1:0] failed_q;
  logic        [NumQueues-1:0] rec_open_q;
  int unsigned                 rec_next_q     [NumQueues];
  job_t                        jobs_q         [NumQueues] [$];

  // Transfers in flight on the register port, the fetch port and the record port
  logic        [AxilAddrW-1:0] aw_q           [        $];
  logic        [AxilDataW-1:0] w_q            [        $];
  int                          fetch_q        [        $];
  ring_idx_t                   fetch_slot_q   [        $];
  logic        [         31:0] first_word_q;
  logic                        first_ok_q;
  logic                        first_seen_q;
  int                          rec_beat_q     [        $];
  int                          rec_done_q     [        $];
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

  assign rec_req_rise = rec_req_valid_o && !rec_req_seen_q;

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
    q           = -1;
    slot        = 0;
    cqe         = '0;
    req_known   = 1'b1;
    req_slot_ok = 1'b1;
    req_allowed = 1'b1;
    beat_known  = 1'b1;
    beat_ok     = 1'b1;
    done_known  = 1'b1;

    // Check a record request against the next slot of its queue
    if (rec_req_valid_o) begin
      q         = find_queue(rec_req_o.addr, 1'b0);
      req_known = (q >= 0);
      if (req_known) begin
        slot = rec_next_q[q] & ((1 << cq_log2_q[q]) - 1);
        req_slot_ok = (rec_req_o.addr == cq_base_q[q] + addr_t'(slot * CqeBytes))
                   && (rec_req_o.len == len_t'(CqeBytes)) && (jobs_q[q].size() != 0);
        req_allowed = (enabled_q[q] || was_enabled_q[q]) && !failed_q[q] && !rec_open_q[q];
      end
    end

    // Check a record against the job that owns its slot
    if (rec_valid_o && rec_ready_i) begin
      beat_known = (rec_beat_q.size() != 0);
      if (beat_known) begin
        q          = rec_beat_q[0];
        cqe        = cqe_t'(rec_o.data);
        beat_known = (jobs_q[q].size() != 0);
        if (beat_known) begin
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
        sq_base_q[q]  <= '0;
        cq_base_q[q]  <= '0;
        sq_log2_q[q]  <= 0;
        cq_log2_q[q]  <= 0;
        rec_next_q[q] <= 0;
        jobs_q[q].delete();
      end
      enabled_q      <= '0;
      was_enabled_q  <= '0;
      failed_q       <= '0;
      rec_open_q     <= '0;
      first_word_q   <= '0;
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
                enabled_q[q]  <= 1'b1;
                failed_q[q]   <= 1'b0;
                rec_next_q[q] <= 0;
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
          first_word_q <= sqe_i.data[63:32];
          first_ok_q   <= (sqe_i.err == ErrNone) && (sqe_i.nbytes == BeatCntW'(BeatBytes));
        end else if (fetch_q.size() != 0) begin
          int        q;
          ring_idx_t slot;
          q    = fetch_q.pop_front();
          slot = fetch_slot_q.pop_front();
          first_seen_q <= 1'b0;
          if ((q >= 0) && enabled_q[q] && first_seen_q && first_ok_q && (sqe_i.err == ErrNone)
              && (sqe_i.nbytes == BeatCntW'(BeatBytes))) begin
            jobs_q[q].push_back('{job_id: first_word_q, sq_slot: slot});
          end
        end
      end

      // Pair each record with its request, then each result with its record
      if (rec_req_valid_o && rec_req_ready_i) begin
        int q;
        q = find_queue(rec_req_o.addr, 1'b0);
        rec_beat_q.push_back(q);
        if (q >= 0) begin
          rec_open_q[q] <= 1'b1;
        end
      end
      if (rec_valid_o && rec_ready_i && (rec_beat_q.size() != 0)) begin
        checked_q <= checked_q + 1;
        rec_done_q.push_back(rec_beat_q.pop_front());
      end
      if (rec_done_valid_i && rec_done_ready_o && (rec_done_q.size() != 0)) begin
        int q;
        q = rec_done_q.pop_front();
        if (q >= 0) begin
          rec_open_q[q] <= 1'b0;
          if (rec_done_i.err == ErrNone) begin
            rec_next_q[q] <= rec_next_q[q] + 1;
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
  `ABZ_ASSERT(CmdRecQueueKnown_A, rec_req_valid_o |-> req_known)
  `ABZ_ASSERT(CmdRecSlot_A, rec_req_valid_o |-> req_slot_ok)
  `ABZ_ASSERT(CmdRecAllowed_A, rec_req_rise |-> req_allowed)

  // Check that each record carries the job that owns its slot
  `ABZ_ASSERT(CmdRecPaired_A, rec_valid_o && rec_ready_i |-> beat_known)
  `ABZ_ASSERT(CmdRecContents_A, rec_valid_o && rec_ready_i |-> beat_ok)
  `ABZ_ASSERT(CmdRecResultPaired_A, rec_done_valid_i && rec_done_ready_o |-> done_known)

  // Report how many records were compared
  final begin
    $display("%m: %0d completion records checked since the last reset", checked_q);
  end

endmodule
