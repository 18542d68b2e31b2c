// Queue and command processor

module abz_cmd
  import abz_pkg::*;
  import abz_cmd_pkg::*;
#(
    // Queues and job tags present, for a reduced build
    parameter int unsigned Queues = NumQueues,
    parameter int unsigned Tags   = NumTags
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // AXI4-Lite subordinate
    input  logic                              s_axil_awvalid_i,
    output logic                              s_axil_awready_o,
    input  logic      [  AxilAddrW-1:0]       s_axil_awaddr_i,
    input  logic                              s_axil_wvalid_i,
    output logic                              s_axil_wready_o,
    input  logic      [  AxilDataW-1:0]       s_axil_wdata_i,
    input  logic      [AxilDataW/8-1:0]       s_axil_wstrb_i,
    output logic                              s_axil_bvalid_o,
    input  logic                              s_axil_bready_i,
    output logic      [            1:0]       s_axil_bresp_o,
    input  logic                              s_axil_arvalid_i,
    output logic                              s_axil_arready_o,
    input  logic      [  AxilAddrW-1:0]       s_axil_araddr_i,
    output logic                              s_axil_rvalid_o,
    input  logic                              s_axil_rready_i,
    output logic      [  AxilDataW-1:0]       s_axil_rdata_o,
    output logic      [            1:0]       s_axil_rresp_o,
    // Descriptor fetch
    output logic                              sqe_req_valid_o,
    input  logic                              sqe_req_ready_i,
    output buf_req_t                          sqe_req_o,
    input  logic                              sqe_valid_i,
    output logic                              sqe_ready_o,
    input  beat_t                             sqe_i,
    // Compressor
    output logic                              cjob_valid_o,
    input  logic                              cjob_ready_i,
    output cjob_t                             cjob_o,
    output logic                              csrc_req_valid_o,
    input  logic                              csrc_req_ready_i,
    output csrc_req_t                         csrc_req_o,
    output logic                              cdst_req_valid_o,
    input  logic                              cdst_req_ready_i,
    output buf_req_t                          cdst_req_o,
    input  logic                              cdone_valid_i,
    output logic                              cdone_ready_o,
    input  job_done_t                         cdone_i,
    input  logic                              cwr_done_valid_i,
    output logic                              cwr_done_ready_o,
    input  wr_done_t                          cwr_done_i,
    // Decompressor
    output logic                              djob_valid_o,
    input  logic                              djob_ready_i,
    output djob_t                             djob_o,
    output logic                              dsrc_req_valid_o,
    input  logic                              dsrc_req_ready_i,
    output buf_req_t                          dsrc_req_o,
    output logic                              ddst_req_valid_o,
    input  logic                              ddst_req_ready_i,
    output buf_req_t                          ddst_req_o,
    input  logic                              ddone_valid_i,
    output logic                              ddone_ready_o,
    input  job_done_t                         ddone_i,
    input  logic                              dwr_done_valid_i,
    output logic                              dwr_done_ready_o,
    input  wr_done_t                          dwr_done_i,
    // Context history writes
    input  logic                              cctx_done_valid_i,
    output logic                              cctx_done_ready_o,
    input  wr_done_t                          cctx_done_i,
    input  logic                              dctx_done_valid_i,
    output logic                              dctx_done_ready_o,
    input  wr_done_t                          dctx_done_i,
    // Completion records
    output logic                              rec_req_valid_o,
    input  logic                              rec_req_ready_i,
    output buf_req_t                          rec_req_o,
    output logic                              rec_valid_o,
    input  logic                              rec_ready_i,
    output beat_t                             rec_o,
    input  logic                              rec_done_valid_i,
    output logic                              rec_done_ready_o,
    input  wr_done_t                          rec_done_i,
    // Integrity
    output logic      [  NumInjIds-1:0]       ecc_inj_arm_o,
    output logic                              ecc_inj_dual_o,
    input  logic      [  NumMemIds-1:0][15:0] ecc_corr_cnt_i,
    input  logic      [  NumMemIds-1:0][15:0] ecc_uncorr_cnt_i,
    // Status
    input  logic                              axi_idle_i,
    output logic      [  NumQueues-1:0]       irq_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  logic                                    engine_enable;
  q_cfg_t     [NumQueues-1:0]              q_cfg;
  reg_evt_t                                reg_evt;
  q_stat_t    [NumQueues-1:0]              q_stat;
  logic                                    quiescent_q;

  logic       [NumQueues-1:0]              fetch_want;
  ring_idx_t  [NumQueues-1:0]              fetch_idx;
  logic       [NumQueues-1:0]              fetch_issue;
  logic       [NumQueues-1:0]              fetch_done;
  logic                                    fetch_err;
  head_t      [NumQueues-1:0]              head;
  logic                                    fetch_idle;

  logic                                    state_req_valid;
  logic                                    state_req_ready;
  addr_t                                   state_req_addr;
  logic                                    state_valid;
  beat_t                                   state_beat;
  logic       [NumQueues-1:0]              load_ready;
  logic       [NumQueues-1:0]              load_failed;
  load_slot_t                              comp_slot;
  load_slot_t                              decomp_slot;
  logic       [NumQueues-1:0]              load_busy;
  logic                                    load_idle;

  logic       [NumQueues-1:0]              dispatch_ok;
  ring_idx_t  [NumQueues-1:0]              resv_slot;
  logic       [NumQueues-1:0]              resv_phase;
  ring_idx_t  [NumQueues-1:0]              sq_next;
  logic       [NumQueues-1:0][WeightW-1:0] weight;
  logic       [NumQueues-1:0]              dispatch;
  logic                                    dispatch_idle;

  logic       [  NumTags-1:0]              tags_free;
  logic                                    alloc_valid;
  tag_alloc_t                              alloc;
  rec_mode_e  [NumQueues-1:0]              rec_mode;
  logic       [NumQueues-1:0][     TagW:0] jobs;
  logic       [NumQueues-1:0]              rec_ok;
  logic       [NumQueues-1:0]              rec_fail;
  ring_idx_t                               rec_fail_slot;
  logic       [NumQueues-1:0]              discard;
  logic       [NumQueues-1:0]              rec_busy;
  logic                                    cpl_idle;

  // Register file
  abz_cmd_regs #(
      .Queues(Queues)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .engine_enable_o (engine_enable),
      .q_cfg_o         (q_cfg),
      .reg_evt_o       (reg_evt),
      .q_stat_i        (q_stat),
      .quiescent_i     (quiescent_q),
      .axi_idle_i      (axi_idle_i),
      .irq_i           (irq_o),
      .ecc_inj_arm_o   (ecc_inj_arm_o),
      .ecc_inj_dual_o  (ecc_inj_dual_o),
      .ecc_corr_cnt_i  (ecc_corr_cnt_i),
      .ecc_uncorr_cnt_i(ecc_uncorr_cnt_i)
  );

  // Queue state
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    assign weight[q] = q_cfg[q].weight;

    if (q < Queues) begin : g_present
      abz_cmd_queue u_queue (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .cfg_i          (q_cfg[q]),
          .engine_enable_i(engine_enable),
          .evt_valid_i    (reg_evt.valid && (reg_evt.qid == qid_t'(q))),
          .evt_kind_i     (reg_evt.kind),
          .evt_data_i     (reg_evt.data),
          .fetch_want_o   (fetch_want[q]),
          .fetch_idx_o    (fetch_idx[q]),
          .fetch_issue_i  (fetch_issue[q]),
          .fetch_done_i   (fetch_done[q]),
          .fetch_err_i    (fetch_err),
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
          .irq_o          (irq_o[q])
      );
    end else begin : g_absent
      // Tie off the absent queue
      logic unused_queue;

      assign unused_queue   = ^{fetch_issue[q], fetch_done[q], dispatch[q], rec_ok[q], rec_fail[q],
                                discard[q], rec_busy[q], jobs[q], load_busy[q]};
      assign fetch_want[q] = 1'b0;
      assign fetch_idx[q] = '0;
      assign dispatch_ok[q] = 1'b0;
      assign resv_slot[q] = '0;
      assign resv_phase[q] = 1'b0;
      assign sq_next[q] = '0;
      assign rec_mode[q] = RecDiscard;
      assign q_stat[q] = '0;
      assign irq_o[q] = 1'b0;
    end
  end

  // Descriptor prefetch
  abz_cmd_fetch #(
      .Queues(Queues)
  ) u_fetch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .want_i           (fetch_want),
      .idx_i            (fetch_idx),
      .cfg_i            (q_cfg),
      .issue_o          (fetch_issue),
      .state_req_valid_i(state_req_valid),
      .state_req_ready_o(state_req_ready),
      .state_req_addr_i (state_req_addr),
      .state_valid_o    (state_valid),
      .state_o          (state_beat),
      .sqe_req_valid_o  (sqe_req_valid_o),
      .sqe_req_ready_i  (sqe_req_ready_i),
      .sqe_req_o        (sqe_req_o),
      .sqe_valid_i      (sqe_valid_i),
      .sqe_ready_o      (sqe_ready_o),
      .sqe_i            (sqe_i),
      .done_o           (fetch_done),
      .err_o            (fetch_err),
      .head_o           (head),
      .idle_o           (fetch_idle)
  );

  // State blocks of cont jobs
  abz_cmd_load u_load (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dispatch_ok_i(dispatch_ok),
      .head_i       (head),
      .req_valid_o  (state_req_valid),
      .req_ready_i  (state_req_ready),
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

  // Scheduling and dispatch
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
      .cjob_valid_o    (cjob_valid_o),
      .cjob_ready_i    (cjob_ready_i),
      .cjob_o          (cjob_o),
      .csrc_req_valid_o(csrc_req_valid_o),
      .csrc_req_ready_i(csrc_req_ready_i),
      .csrc_req_o      (csrc_req_o),
      .cdst_req_valid_o(cdst_req_valid_o),
      .cdst_req_ready_i(cdst_req_ready_i),
      .cdst_req_o      (cdst_req_o),
      .djob_valid_o    (djob_valid_o),
      .djob_ready_i    (djob_ready_i),
      .djob_o          (djob_o),
      .dsrc_req_valid_o(dsrc_req_valid_o),
      .dsrc_req_ready_i(dsrc_req_ready_i),
      .dsrc_req_o      (dsrc_req_o),
      .ddst_req_valid_o(ddst_req_valid_o),
      .ddst_req_ready_i(ddst_req_ready_i),
      .ddst_req_o      (ddst_req_o),
      .idle_o          (dispatch_idle)
  );

  // Tags and completion records
  abz_cmd_cpl #(
      .Queues(Queues),
      .Tags  (Tags)
  ) u_cpl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid),
      .alloc_i          (alloc),
      .tags_free_o      (tags_free),
      .cdone_valid_i    (cdone_valid_i),
      .cdone_ready_o    (cdone_ready_o),
      .cdone_i          (cdone_i),
      .cwr_done_valid_i (cwr_done_valid_i),
      .cwr_done_ready_o (cwr_done_ready_o),
      .cwr_done_i       (cwr_done_i),
      .ddone_valid_i    (ddone_valid_i),
      .ddone_ready_o    (ddone_ready_o),
      .ddone_i          (ddone_i),
      .dwr_done_valid_i (dwr_done_valid_i),
      .dwr_done_ready_o (dwr_done_ready_o),
      .dwr_done_i       (dwr_done_i),
      .cctx_done_valid_i(cctx_done_valid_i),
      .cctx_done_ready_o(cctx_done_ready_o),
      .cctx_done_i      (cctx_done_i),
      .dctx_done_valid_i(dctx_done_valid_i),
      .dctx_done_ready_o(dctx_done_ready_o),
      .dctx_done_i      (dctx_done_i),
      .rec_req_valid_o  (rec_req_valid_o),
      .rec_req_ready_i  (rec_req_ready_i),
      .rec_req_o        (rec_req_o),
      .rec_valid_o      (rec_valid_o),
      .rec_ready_i      (rec_ready_i),
      .rec_o            (rec_o),
      .rec_done_valid_i (rec_done_valid_i),
      .rec_done_ready_o (rec_done_ready_o),
      .rec_done_i       (rec_done_i),
      .rec_mode_i       (rec_mode),
      .cfg_i            (q_cfg),
      .jobs_o           (jobs),
      .rec_ok_o         (rec_ok),
      .rec_fail_o       (rec_fail),
      .rec_fail_slot_o  (rec_fail_slot),
      .discard_o        (discard),
      .rec_busy_o       (rec_busy),
      .idle_o           (cpl_idle)
  );

  // Quiescent once disabled, drained and idle on AXI
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiescent_q <= 1'b1;
    end else begin
      quiescent_q <= !engine_enable && cpl_idle && fetch_idle && load_idle && dispatch_idle
          && axi_idle_i;
    end
  end

  `ABZ_STATIC_ASSERT(QueuesInRange_A, (Queues >= 1) && (Queues <= NumQueues))
  `ABZ_STATIC_ASSERT(TagsInRange_A, (Tags >= 1) && (Tags <= NumTags))
  `ABZ_ASSERT(QuiescentMeansIdle_A, quiescent_q |-> !sqe_req_valid_o && !rec_req_valid_o)
  `ABZ_ASSERT(NoJobWhileQuiescent_A, quiescent_q && !engine_enable |-> !alloc_valid)
  `ABZ_ASSERT(RecordInSlotOrder_A,
              u_cpl.load |-> u_cpl.slot_q[u_cpl.load_tag] == q_stat[u_cpl.write_idx].cq_tail)
  `ABZ_ASSERT_KNOWN(IrqKnown_A, irq_o)
  `ABZ_ASSERT_KNOWN(ValidsKnown_A, {sqe_req_valid_o, cjob_valid_o, csrc_req_valid_o,
                                    cdst_req_valid_o, djob_valid_o, dsrc_req_valid_o,
                                    ddst_req_valid_o, rec_req_valid_o, rec_valid_o})
  `ABZ_ASSERT_KNOWN(ReadiesKnown_A, {sqe_ready_o, cdone_ready_o, cwr_done_ready_o, ddone_ready_o,
                                     dwr_done_ready_o, rec_done_ready_o, cctx_done_ready_o,
                                     dctx_done_ready_o, s_axil_awready_o, s_axil_wready_o,
                                     s_axil_arready_o})
  `ABZ_ASSERT(StreamDispatchIdle_A,
              alloc_valid && head[alloc.qid].wait_idle |-> jobs[alloc.qid] == '0)

endmodule
