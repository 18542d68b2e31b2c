// Ring state of one queue

module abz_cmd_queue
  import abz_pkg::*;
  import abz_cmd_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // The weight field is used by the schedulers, not here
    /* verilator lint_off UNUSEDSIGNAL */
    input  q_cfg_t                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   engine_enable_i,
    // Register writes for this queue
    input  logic                   evt_valid_i,
    input  reg_evt_kind_e          evt_kind_i,
    input  logic          [  31:0] evt_data_i,
    // Descriptor fetch
    output logic                   fetch_want_o,
    output ring_idx_t              fetch_idx_o,
    input  logic                   fetch_issue_i,
    input  logic                   fetch_done_i,
    input  logic                   fetch_err_i,
    // Dispatch
    output logic                   dispatch_ok_o,
    output ring_idx_t              resv_slot_o,
    output logic                   resv_phase_o,
    output ring_idx_t              sq_next_o,
    input  logic                   dispatch_i,
    input  logic                   head_wait_i,
    input  logic                   load_busy_i,
    // Records
    output rec_mode_e              rec_mode_o,
    input  logic                   rec_ok_i,
    input  logic                   rec_fail_i,
    input  ring_idx_t              rec_fail_slot_i,
    input  logic                   discard_i,
    input  logic                   rec_busy_i,
    input  logic          [TagW:0] jobs_i,
    // Status
    output q_stat_t                stat_o,
    output logic                   irq_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned SqAlignBits = $clog2(SqeBytes);
  localparam int unsigned CqAlignBits = $clog2(CqeBytes);
  localparam int unsigned PendingW = CoalCountW + 1;

  logic                      enable_q;
  logic                      head_valid_q;
  logic                      fetch_pending_q;
  ring_idx_t                 sq_head_q;
  ring_idx_t                 sq_tail_q;
  ring_idx_t                 cq_head_q;
  ring_idx_t                 cq_resv_q;
  logic                      cq_resv_phase_q;
  ring_idx_t                 cq_tail_q;
  logic                      cq_tail_phase_q;
  qerr_e                     err_cause_q;
  logic      [         31:0] err_info_q;
  logic      [ DiscardW-1:0] discard_q;
  logic      [  IntBits-1:0] int_status_q;
  logic      [ PendingW-1:0] pending_q;
  logic      [CoalTimeW-1:0] timer_q;
  logic                      irq_q;
  logic                      cq_space_q;
  logic                      cq_space;

  ring_idx_t                 sq_mask;
  ring_idx_t                 cq_mask;
  logic                      busy;
  logic                      in_error;
  logic                      config_ok;
  logic                      enable_evt;
  logic                      disable_evt;
  logic                      sq_db_evt;
  logic                      cq_db_evt;
  logic                      sq_db_ok;
  logic                      cq_db_ok;
  ring_idx_t                 cq_db_limit;
  logic                      err_set;
  qerr_e                     err_new_cause;
  logic      [         31:0] err_new_info;
  logic      [ PendingW-1:0] pending_sum;
  logic      [ PendingW-1:0] coal_threshold;
  logic                      coal_fire;
  logic      [  IntBits-1:0] int_set;
  logic      [  IntBits-1:0] int_status_d;

  assign sq_mask = ring_mask(cfg_i.sq_log2);
  assign cq_mask = ring_mask(cfg_i.cq_log2);
  assign busy = fetch_pending_q || load_busy_i || (jobs_i != '0);
  assign in_error = (err_cause_q != QerrNone);

  // Check ring configuration at enable
  assign config_ok = (cfg_i.sq_log2 != '0) && (cfg_i.sq_log2 <= RingLog2W'(RingLog2Max))
      && (cfg_i.cq_log2 != '0) && (cfg_i.cq_log2 <= RingLog2W'(RingLog2Max))
      && (cfg_i.sq_base[SqAlignBits-1:0] == '0) && (cfg_i.cq_base[CqAlignBits-1:0] == '0);

  // Classify register writes
  assign enable_evt  = evt_valid_i && (evt_kind_i == EvEnable) && evt_data_i[0] && !enable_q
      && !busy;
  assign disable_evt = evt_valid_i && (evt_kind_i == EvEnable) && !evt_data_i[0] && enable_q;
  assign sq_db_evt = evt_valid_i && (evt_kind_i == EvSqTail) && enable_q;
  assign cq_db_evt = evt_valid_i && (evt_kind_i == EvCqHead) && enable_q;

  // Range-check doorbells
  assign sq_db_ok = (evt_data_i[31:RingIdxW] == '0)
      && ((evt_data_i[RingIdxW-1:0] & ~sq_mask) == '0);
  // Software may see a record before its write response, so the one in flight counts as written
  assign cq_db_limit = cq_tail_q + RingIdxW'(rec_busy_i);
  assign cq_db_ok = (evt_data_i[31:RingIdxW] == '0)
      && ((evt_data_i[RingIdxW-1:0] & ~cq_mask) == '0)
      && (((evt_data_i[RingIdxW-1:0] - cq_head_q) & cq_mask)
          <= ((cq_db_limit - cq_head_q) & cq_mask));

  // Pick the error to record, first cause wins
  always_comb begin
    err_set       = 1'b0;
    err_new_cause = QerrNone;
    err_new_info  = '0;
    if (rec_fail_i) begin
      err_set       = 1'b1;
      err_new_cause = QerrCqeWrite;
      err_new_info  = 32'(rec_fail_slot_i);
    end else if (fetch_done_i && fetch_err_i && enable_q) begin
      err_set       = 1'b1;
      err_new_cause = QerrSqeRead;
      err_new_info  = 32'(sq_head_q);
    end else if (sq_db_evt && !sq_db_ok) begin
      err_set       = 1'b1;
      err_new_cause = QerrSqDoorbell;
      err_new_info  = evt_data_i;
    end else if (cq_db_evt && !cq_db_ok) begin
      err_set       = 1'b1;
      err_new_cause = QerrCqDoorbell;
      err_new_info  = evt_data_i;
    end
  end

  // Coalesce completions by count and time
  assign pending_sum = pending_q + PendingW'(rec_ok_i);
  assign coal_threshold = (cfg_i.coal_count == '0) ? PendingW'(1) : PendingW'(cfg_i.coal_count);
  assign coal_fire      = (pending_sum != '0) && ((pending_sum >= coal_threshold)
      || ((cfg_i.coal_time != '0) && (timer_q >= cfg_i.coal_time)));

  always_comb begin
    int_set         = '0;
    int_set[IntCq]  = coal_fire;
    int_set[IntErr] = (err_set && !in_error) || (enable_evt && !config_ok);
    int_status_d    = int_status_q;
    if (evt_valid_i && (evt_kind_i == EvIntClear)) begin
      int_status_d = int_status_d & ~evt_data_i[IntBits-1:0];
    end
    int_status_d = int_status_d | int_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q        <= 1'b0;
      head_valid_q    <= 1'b0;
      fetch_pending_q <= 1'b0;
      sq_head_q       <= '0;
      sq_tail_q       <= '0;
      cq_head_q       <= '0;
      cq_resv_q       <= '0;
      cq_resv_phase_q <= 1'b1;
      cq_tail_q       <= '0;
      cq_tail_phase_q <= 1'b1;
      err_cause_q     <= QerrNone;
      err_info_q      <= '0;
      discard_q       <= '0;
      int_status_q    <= '0;
      pending_q       <= '0;
      timer_q         <= '0;
      irq_q           <= 1'b0;
      cq_space_q      <= 1'b0;
    end else begin
      int_status_q <= int_status_d;

      // CQ space is registered off the dispatch path. It lags the ring by one cycle, which is
      // safe because a dispatch clears the head and only a doorbell frees space.
      cq_space_q   <= cq_space;
      irq_q        <= |(int_status_d & ~cfg_i.int_mask);

      // Fetch tracking
      if (fetch_issue_i) begin
        fetch_pending_q <= 1'b1;
      end else if (fetch_done_i) begin
        fetch_pending_q <= 1'b0;
      end
      if (fetch_done_i && !fetch_err_i && enable_q && !disable_evt) begin
        head_valid_q <= 1'b1;
      end

      // Dispatch consumes the head and reserves a CQ slot
      if (dispatch_i) begin
        head_valid_q <= 1'b0;
        sq_head_q    <= ring_next(sq_head_q, cfg_i.sq_log2);
        cq_resv_q    <= ring_next(cq_resv_q, cfg_i.cq_log2);
        if (ring_next(cq_resv_q, cfg_i.cq_log2) == '0) begin
          cq_resv_phase_q <= !cq_resv_phase_q;
        end
      end

      // Record written
      if (rec_ok_i) begin
        cq_tail_q <= ring_next(cq_tail_q, cfg_i.cq_log2);
        if (ring_next(cq_tail_q, cfg_i.cq_log2) == '0) begin
          cq_tail_phase_q <= !cq_tail_phase_q;
        end
      end

      // Coalescing counters
      if (coal_fire) begin
        pending_q <= '0;
        timer_q   <= '0;
      end else begin
        if (pending_sum != pending_q && pending_q != '1) begin
          pending_q <= pending_sum;
        end
        if (pending_sum != '0 && timer_q != '1) begin
          timer_q <= timer_q + 1'b1;
        end
      end

      // Doorbells
      if (sq_db_evt && sq_db_ok) begin
        sq_tail_q <= evt_data_i[RingIdxW-1:0];
      end
      if (cq_db_evt && cq_db_ok) begin
        cq_head_q <= evt_data_i[RingIdxW-1:0];
      end

      // Discarded records
      if (discard_i && discard_q != '1) begin
        discard_q <= discard_q + 1'b1;
      end

      // Error state
      if (evt_valid_i && (evt_kind_i == EvErrClear)
          && (!enable_q || err_cause_q != QerrRingConfig)) begin
        err_cause_q <= QerrNone;
        err_info_q  <= '0;
      end
      if (err_set && !in_error) begin
        err_cause_q <= err_new_cause;
        err_info_q  <= err_new_info;
      end

      // Enable starts the rings from slot 0
      if (disable_evt) begin
        enable_q     <= 1'b0;
        head_valid_q <= 1'b0;
      end
      if (enable_evt) begin
        enable_q        <= 1'b1;
        head_valid_q    <= 1'b0;
        sq_head_q       <= '0;
        sq_tail_q       <= '0;
        cq_head_q       <= '0;
        cq_resv_q       <= '0;
        cq_resv_phase_q <= 1'b1;
        cq_tail_q       <= '0;
        cq_tail_phase_q <= 1'b1;
        discard_q       <= '0;
        pending_q       <= '0;
        timer_q         <= '0;
        err_cause_q     <= config_ok ? QerrNone : QerrRingConfig;
        err_info_q      <= '0;
      end
    end
  end

  // Outputs to fetch and dispatch
  assign fetch_want_o  = enable_q && engine_enable_i && !in_error && !head_valid_q
      && !fetch_pending_q && (sq_head_q != sq_tail_q);
  assign fetch_idx_o = sq_head_q;
  assign cq_space = (ring_next(cq_resv_q, cfg_i.cq_log2) != cq_head_q);
  // A stream job goes only to an idle queue, so the context it loads was saved before
  assign dispatch_ok_o = enable_q && engine_enable_i && !in_error && head_valid_q && cq_space_q
      && (jobs_i < (TagW + 1)'(QueueJobLimit)) && (!head_wait_i || (jobs_i == '0));
  assign resv_slot_o = cq_resv_q;
  assign resv_phase_o = cq_resv_phase_q;
  assign sq_next_o = ring_next(sq_head_q, cfg_i.sq_log2);

  always_comb begin
    if (!enable_q) begin
      rec_mode_o = RecDiscard;
    end else if (in_error) begin
      rec_mode_o = RecPark;
    end else begin
      rec_mode_o = RecWrite;
    end
  end

  // Register view
  always_comb begin
    stat_o            = '0;
    stat_o.enabled    = enable_q;
    stat_o.busy       = busy;
    stat_o.error      = in_error;
    stat_o.head_valid = head_valid_q;
    stat_o.sq_tail    = sq_tail_q;
    stat_o.cq_head    = cq_head_q;
    stat_o.sq_head    = sq_head_q;
    stat_o.cq_tail    = cq_tail_q;
    stat_o.cq_phase   = cq_tail_phase_q;
    stat_o.int_status = int_status_q;
    stat_o.err_cause  = err_cause_q;
    stat_o.err_info   = err_info_q;
    stat_o.discard    = discard_q;
  end

  assign irq_o = irq_q;

  // Ring invariants
  `ABZ_ASSERT(FetchOnlyWhenWanted_A, fetch_issue_i |-> fetch_want_o)
  `ABZ_ASSERT(DoneOnlyWhenPending_A, fetch_done_i |-> fetch_pending_q)
  `ABZ_ASSERT(DispatchOnlyWhenOk_A, dispatch_i |-> dispatch_ok_o)
  `ABZ_ASSERT(DispatchHasCqSlot_A, dispatch_i |-> cq_space)
  `ABZ_ASSERT(StreamJobAlone_A, dispatch_i && head_wait_i |-> jobs_i == '0)
  `ABZ_COVER(
      StreamJobHeld_C,
      enable_q && engine_enable_i && !in_error && head_valid_q && cq_space_q && (jobs_i < (TagW + 1)'(QueueJobLimit)) && head_wait_i && (jobs_i != '0))
  `ABZ_ASSERT(SqHeadInRing_A, enable_q |-> (sq_head_q & ~sq_mask) == '0)
  `ABZ_ASSERT(SqTailInRing_A, enable_q |-> (sq_tail_q & ~sq_mask) == '0)
  `ABZ_ASSERT(CqResvInRing_A, enable_q && !in_error |-> (cq_resv_q & ~cq_mask) == '0)
  `ABZ_ASSERT(
      CqNeverOverfull_A,
      enable_q && !in_error |-> ((cq_resv_q - cq_head_q) & cq_mask) >= ((cq_db_limit - cq_head_q) & cq_mask))
  `ABZ_ASSERT(OneRecordEvent_A, $onehot0({rec_ok_i, rec_fail_i, discard_i}))
  `ABZ_ASSERT(EnableNeedsIdle_A, enable_evt |-> !busy)

endmodule
