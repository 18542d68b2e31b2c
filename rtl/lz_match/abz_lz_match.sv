// LZ77 match finder

module abz_lz_match
  import abz_pkg::*;
  import abz_lz_match_pkg::*;
#(
    // Lower only to test the match-count cut at a small size
    parameter int unsigned CutMatches = BlockCutMatches,
    // Lower only for a reduced layout
    parameter int unsigned TableBanks = HashBanks,
    parameter int unsigned TableRows  = HashRows,
    parameter int unsigned WindowSize = WindowBytes
) (
    input  logic             clk_i,
    // Flops take the reset asynchronously and the assertions through disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             job_valid_i,
    output logic             job_ready_o,
    input  cjob_t            job_i,
    input  logic             src_valid_i,
    output logic             src_ready_o,
    input  beat_t            src_i,
    output logic             grp_valid_o,
    input  logic             grp_ready_i,
    output lz_group_t        grp_o,
    output logic             dict_sum_valid_o,
    output logic             dict_sum_used_o,
    output logic             dict_sum_fail_o,
    output logic      [31:0] dict_sum_o,
    output logic             ctx_req_valid_o,
    input  logic             ctx_req_ready_i,
    output ctx_req_t         ctx_req_o,
    output logic             ctx_valid_o,
    input  logic             ctx_ready_i,
    output beat_t            ctx_o,
    output logic             save_valid_o,
    input  logic             save_ready_i,
    output save_res_t        save_o,
    input  ecc_inj_t         win_ecc_inj_i,
    input  ecc_inj_t         hash_ecc_inj_i,
    input  ecc_inj_t         link_ecc_inj_i,
    output ecc_evt_t         win_ecc_evt_o,
    output ecc_evt_t         hash_ecc_evt_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned SlotBits = $clog2(WindowSize) - LaneW;

  lz_ctl_t                                     unp_grp;
  logic                                        unp_valid;
  lz_ctl_t                                     ctl_q              [NumStages];
  lz_ctl_t                                     in_grp;
  logic                                        adv;
  logic                                        in_ok;
  logic                                        out_ok;
  logic       [    SlotBits-1:0]               slot_q;
  logic       [    SlotBits-1:0]               job_base_q;
  logic       [    SlotBits-1:0]               first_base;
  lane_req_t  [       Lanes-1:0]               lane_req;
  bank_req_t  [  TableBanks-1:0]               bank_req;
  lane_cand_t [       Lanes-1:0]               cand;
  lane_chain_t [      Lanes-1:0]               chain;
  logic                                        table_stall;
  logic                                        walk_busy;
  ecc_evt_t                                    table_ecc_evt;
  ecc_evt_t                                    link_ecc_evt;
  lane_len_t  [       Lanes-1:0]               lens;
  logic                                        cont;
  logic                                        win_err;
  logic                                        cmp_cut;
  cont_req_t                                   cont_req;
  logic                                        sel_push;
  lz_group_t                                   sel_grp;
  logic                                        len_push;
  logic       [   MatchLenW-1:0]               len;
  logic                                        grp_space;
  logic                                        unp_job_ready;
  logic                                        unp_grp_valid;
  logic                                        save_job_room;
  logic                                        save_hold;
  logic                                        save_sel;
  logic       [WinBankAddrW-1:0]               save_row;
  logic       [    WinBanks-1:0][WinWordW-1:0] save_data;
  logic       [    WinBanks-1:0]               save_corrected;
  logic       [    WinBanks-1:0]               save_uncorrectable;
  ecc_evt_t                                    cmp_ecc_evt;
  ecc_evt_t                                    save_ecc_evt;

  assign job_ready_o = unp_job_ready && save_job_room;

  abz_lz_unpack u_unpack (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_valid_i     (job_valid_i && save_job_room),
      .job_ready_o     (unp_job_ready),
      .job_i           (job_i),
      .src_valid_i     (src_valid_i),
      .src_ready_o     (src_ready_o),
      .src_i           (src_i),
      .grp_valid_o     (unp_grp_valid),
      .grp_ready_i     (adv && !save_hold),
      .grp_o           (unp_grp),
      .dict_sum_valid_o(dict_sum_valid_o),
      .dict_sum_used_o (dict_sum_used_o),
      .dict_sum_fail_o (dict_sum_fail_o),
      .dict_sum_o      (dict_sum_o)
  );

  // Keep the next job's groups out while a history save has the window
  assign unp_valid = unp_grp_valid && !save_hold;

  // Advance every stage together; a mid-job group only moves once its successor is here. A
  // deep group holds every stage while it walks, and the table holds them while it serves a
  // group over extra cycles.
  assign in_ok     = unp_valid || !ctl_q[StIn].valid || ctl_q[StIn].last;
  assign out_ok    = !ctl_q[StOut].valid || grp_space;
  assign adv       = in_ok && out_ok && !walk_busy && !table_stall;

  // Give each group its window slot and the slot of its job's position 0, which follows the
  // dictionary groups
  always_comb begin
    first_base  = slot_q - SlotBits'(unp_grp.gidx);
    in_grp      = unp_valid ? unp_grp : '0;
    in_grp.slot = SlotW'(slot_q);
    in_grp.base = SlotW'(unp_grp.first ? first_base : job_base_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q     <= '0;
      job_base_q <= '0;
      for (int stage = 0; stage < NumStages; stage++) begin
        ctl_q[stage] <= '0;
      end
    end else if (adv) begin
      ctl_q[StIn] <= in_grp;
      for (int stage = 1; stage < NumStages; stage++) begin
        ctl_q[stage] <= ctl_q[stage-1];
      end
      if (unp_valid) begin
        slot_q <= slot_q + 1'b1;
        if (unp_grp.first) begin
          job_base_q <= first_base;
        end
      end
    end
  end

  abz_lz_hash #(
      .TableBanks(TableBanks),
      .TableRows (TableRows)
  ) u_hash (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .adv_i     (adv),
      .hash_ctl_i(ctl_q[StHash]),
      .next_ctl_i(ctl_q[StIn]),
      .lane_req_o(lane_req),
      .bank_req_o(bank_req)
  );

  abz_lz_table #(
      .TableBanks(TableBanks),
      .TableRows (TableRows),
      .WindowSize(WindowSize)
  ) u_table (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .adv_i     (adv),
      .arb_ctl_i (ctl_q[StArb]),
      .ram_ctl_i (ctl_q[StRam]),
      .cand_ctl_i(ctl_q[StCand]),
      .lane_req_i(lane_req),
      .bank_req_i(bank_req),
      .inj_i     (hash_ecc_inj_i),
      .cand_o    (cand),
      .chain_o   (chain),
      .stall_o   (table_stall),
      .evt_o     (table_ecc_evt)
  );

  // Walk pulses fall in cycles without an advance and the table pulses after one, so no two
  // pulses merge
  assign hash_ecc_evt_o = table_ecc_evt | link_ecc_evt;

  abz_lz_window #(
      .WindowSize(WindowSize)
  ) u_window (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .adv_i               (adv),
      .wrd_ctl_i           (ctl_q[StWrd]),
      .cmp_ctl_i           (ctl_q[StCmp]),
      .cand_i              (cand),
      .chain_i             (chain),
      .cont_i              (cont_req),
      .cmp_cut_i           (cmp_cut),
      .inj_i               (win_ecc_inj_i),
      .link_inj_i          (link_ecc_inj_i),
      .len_o               (lens),
      .cont_o              (cont),
      .ecc_err_o           (win_err),
      .evt_o               (cmp_ecc_evt),
      .walk_busy_o         (walk_busy),
      .link_evt_o          (link_ecc_evt),
      .save_sel_i         (save_sel),
      .save_row_i          (save_row),
      .save_data_o         (save_data),
      .save_corrected_o    (save_corrected),
      .save_uncorrectable_o(save_uncorrectable)
  );

  assign win_ecc_evt_o = cmp_ecc_evt | save_ecc_evt;

  abz_lz_select #(
      .CutMatches(CutMatches)
  ) u_select (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .adv_i     (adv),
      .cmp_ctl_i (ctl_q[StCmp]),
      .sel_ctl_i (ctl_q[StSel]),
      .out_ctl_i (ctl_q[StOut]),
      .len_i     (lens),
      .cont_i    (cont),
      .ecc_err_i (win_err),
      .cmp_cut_o (cmp_cut),
      .cont_o    (cont_req),
      .grp_push_o(sel_push),
      .grp_o     (sel_grp),
      .len_push_o(len_push),
      .len_o     (len)
  );

  abz_lz_outq u_outq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .grp_push_i (sel_push),
      .grp_i      (sel_grp),
      .grp_space_o(grp_space),
      .len_push_i (adv && len_push),
      .len_i      (len),
      .grp_valid_o(grp_valid_o),
      .grp_ready_i(grp_ready_i),
      .grp_o      (grp_o)
  );

  abz_lz_save #(
      .WindowSize(WindowSize)
  ) u_save (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_take_i     (job_valid_i && job_ready_o),
      .job_i          (job_i),
      .job_room_o     (save_job_room),
      .adv_i          (adv),
      .hold_set_i     (adv && unp_valid && unp_grp.last && unp_grp.save),
      .sel_ctl_i      (ctl_q[StSel]),
      .sel_ecc_err_i  (win_err),
      .hold_o         (save_hold),
      .sel_o          (save_sel),
      .row_o          (save_row),
      .data_i         (save_data),
      .corrected_i    (save_corrected),
      .uncorrectable_i(save_uncorrectable),
      .evt_o          (save_ecc_evt),
      .ctx_req_valid_o(ctx_req_valid_o),
      .ctx_req_ready_i(ctx_req_ready_i),
      .ctx_req_o      (ctx_req_o),
      .ctx_valid_o    (ctx_valid_o),
      .ctx_ready_i    (ctx_ready_i),
      .ctx_o          (ctx_o),
      .res_valid_o    (save_valid_o),
      .res_ready_i    (save_ready_i),
      .res_o          (save_o)
  );

`ifndef SYNTHESIS
  // Track each job's output position and dictionary length for the start checks. The lengths
  // are kept in job order, because a testbench may give jobs in flight the same tag.
  logic        [LenW-1:0] out_pos_q;
  logic        [LenW-1:0] out_dict_len;
  int unsigned            dict_lens    [$];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_pos_q <= '0;
    end else if (grp_valid_o && grp_ready_i) begin
      out_pos_q <= grp_o.job_last ? '0 : out_pos_q + LenW'(grp_o.nbytes);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dict_lens.delete();
    end else begin
      if (grp_valid_o && grp_ready_i && grp_o.job_last && dict_lens.size() != 0) begin
        void'(dict_lens.pop_front());
      end
      if (job_valid_i && job_ready_o) begin
        dict_lens.push_back(int'(job_i.dict.len));
      end
    end
  end

  always_comb begin
    out_dict_len = (dict_lens.size() != 0) ? LenW'(dict_lens[0]) : '0;
  end

  for (genvar slot = 0; slot < MaxMatchStarts; slot++) begin : g_start_checks
    lz_match_t start;
    assign start = grp_o.starts[slot];

    `ABZ_ASSERT(StartLen_A,
                grp_valid_o && start.valid |-> start.len >= MatchLenW'(MinMatch)
                                                         && start.len <= MatchLenW'(MaxMatch))
    `ABZ_ASSERT(StartDist_A,
                grp_valid_o && start.valid |-> start.distance != '0
                                                          && start.distance <= MatchDistW'(WindowSize))
    `ABZ_ASSERT(StartInJob_A,
                grp_valid_o && start.valid |-> LenW'(start.distance)
                                       <= out_pos_q + LenW'(start.lane) + out_dict_len)
    `ABZ_ASSERT(StartNotLiteral_A, grp_valid_o && start.valid |-> !grp_o.lit_mask[start.lane])
  end
`endif

  // Reduced geometry stays a power of two and within the package field widths
  `ABZ_STATIC_ASSERT(BanksRange_A, TableBanks >= 2 && TableBanks <= HashBanks)
  `ABZ_STATIC_ASSERT(BanksPower_A, TableBanks == 2 ** $clog2(TableBanks))
  `ABZ_STATIC_ASSERT(RowsRange_A, TableRows >= 2 && TableRows <= HashRows)
  `ABZ_STATIC_ASSERT(RowsPower_A, TableRows == 2 ** $clog2(TableRows))
  `ABZ_STATIC_ASSERT(WindowRange_A, WindowSize >= 64 && WindowSize <= WindowBytes)
  `ABZ_STATIC_ASSERT(WindowPower_A, WindowSize == 2 ** $clog2(WindowSize))

  `ABZ_ASSERT_HANDSHAKE(GrpHold_A, grp_valid_o, grp_ready_i, grp_o)
  `ABZ_ASSERT(NoEventMerge_A, !(table_ecc_evt.corrected && link_ecc_evt.corrected)
                              && !(table_ecc_evt.uncorrectable && link_ecc_evt.uncorrectable))
  `ABZ_ASSERT(EffortRange_A, ctl_q[StIn].valid |-> ctl_q[StIn].effort <= EffortW'(EffortMax))
  `ABZ_ASSERT(DeepSameJobEffort_A,
              ctl_q[StCmp].valid && ctl_q[StWrd].valid && ctl_q[StCmp].job == ctl_q[StWrd].job
              |-> ctl_q[StCmp].effort == ctl_q[StWrd].effort)
  `ABZ_COVER(DeepAfterFast_C,
             adv && ctl_q[StCmp].valid && ctl_q[StWrd].valid && ctl_q[StCmp].effort == '0
             && ctl_q[StWrd].effort != '0)
  `ABZ_COVER(FastAfterDeep_C,
             adv && ctl_q[StCmp].valid && ctl_q[StWrd].valid && ctl_q[StCmp].effort != '0
             && ctl_q[StWrd].effort == '0)
  `ABZ_COVER(WalkAndTableStall_C, walk_busy && table_stall)
  `ABZ_ASSERT(SaveReadsAlone_A,
              save_sel |-> !ctl_q[StIn].valid && !ctl_q[StWrd].valid && !ctl_q[StSel].valid)
  `ABZ_COVER(SaveHoldsNextJob_C, unp_grp_valid && save_hold)
  `ABZ_ASSERT_HANDSHAKE(JobHold_A, job_valid_i, job_ready_o, job_i)
  `ABZ_ASSERT_HANDSHAKE(SrcHold_A, src_valid_i, src_ready_o, src_i)
  `ABZ_ASSERT_KNOWN(GrpValidKnown_A, grp_valid_o)
  `ABZ_ASSERT(JobLastEndsBlock_A, grp_valid_o && grp_o.job_last |-> grp_o.block_last)
  `ABZ_ASSERT(GroupBytes_A, grp_valid_o && !grp_o.job_last |-> grp_o.nbytes == (LaneW + 1)'(Lanes))
  `ABZ_ASSERT(LitInGroup_A, grp_valid_o |-> (grp_o.lit_mask >> grp_o.nbytes) == '0)
  `ABZ_ASSERT(ContSameJob_A,
              cont_req.valid |-> ctl_q[StWrd].valid && ctl_q[StWrd].job == ctl_q[StSel].job)
  `ABZ_ASSERT(
      MidJobSuccessor_A,
      ctl_q[StHash].valid && !ctl_q[StHash].last |-> ctl_q[StIn].valid && ctl_q[StIn].job == ctl_q[StHash].job)

endmodule
