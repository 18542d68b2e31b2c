// Match finder window and compare

module abz_lz_window
  import abz_pkg::*;
  import abz_lz_match_pkg::*;
#(
    parameter int unsigned WindowSize = WindowBytes
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         adv_i,
    // Each stage reads a few fields of the shared control word
    /* verilator lint_off UNUSEDSIGNAL */
    input  lz_ctl_t                                      wrd_ctl_i,
    input  lz_ctl_t                                      cmp_ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lane_cand_t  [       Lanes-1:0]               cand_i,
    input  lane_chain_t [       Lanes-1:0]               chain_i,
    input  cont_req_t                                    cont_i,
    input  logic                                         cmp_cut_i,
    input  ecc_inj_t                                     inj_i,
    input  ecc_inj_t                                     link_inj_i,
    output lane_len_t   [       Lanes-1:0]               len_o,
    output logic                                         cont_o,
    output logic                                         ecc_err_o,
    output ecc_evt_t                                     evt_o,
    output logic                                         walk_busy_o,
    output ecc_evt_t                                     link_evt_o,
    input  logic                                         save_sel_i,
    input  logic        [WinBankAddrW-1:0]               save_row_i,
    output logic        [    WinBanks-1:0][WinWordW-1:0] save_data_o,
    output logic        [    WinBanks-1:0]               save_corrected_o,
    output logic        [    WinBanks-1:0]               save_uncorrectable_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned AddrBits = $clog2(WindowSize);
  localparam int unsigned SlotBits = AddrBits - LaneW;
  localparam int unsigned BankAddrBits = $clog2(WindowSize / (WinBanks * WinWordBytes));

  // Group g's write replaces the word of group g - WindowSize/8, so a walk stays two groups short
  // of the full window
  localparam int unsigned MaxWalkDist = (WindowSize - 2 * Lanes < DeepMaxDist)
                                      ? WindowSize - 2 * Lanes : DeepMaxDist;
  localparam int unsigned JobGroupsW = $clog2(DeepMaxDist / Lanes + 2);

  typedef struct packed {
    logic                    valid;
    logic [AddrBits-1:0]     addr;
    logic [BankAddrBits-1:0] row_inc;
    logic [MatchDistW-1:0]   distance;
  } lane_rd_t;

  typedef struct packed {
    lane_len_t [Lanes-1:0] lens;
    logic                  cont;
    logic                  ecc_err;
  } cmp_res_t;

  lane_rd_t  [      Lanes-1:0]                             rd_d;
  logic                                                    wrd_deep;
  logic                                                    wrd_walks;
  logic      [ WalkDepthW-1:0]                             depth;
  logic      [ JobGroupsW-1:0]                             job_groups_q;
  logic      [      LaneW-1:0]                             job_pad_q;
  logic      [ JobGroupsW-1:0]                             groups_before;
  logic      [      LaneW-1:0]                             pad_now;
  logic      [      Lanes-1:0][   LinkW-1:0]               room;
  logic      [      Lanes-1:0]                             walk;
  logic      [      Lanes-1:0][AddrBits-1:0]               head_addr;
  logic      [Lanes*LinkW-1:0]                             wrd_links;
  logic      [Lanes*LinkW-1:0]                             cmp_links_q;
  logic                                                    cmp_deep;
  logic      [      Lanes-1:0]                             walking;
  logic      [      Lanes-1:0]                             link_corrected;
  logic      [      Lanes-1:0]                             link_uncorrectable;
  logic                                                    sbe_sent_q;
  logic                                                    dbe_sent_q;
  logic                                                    link_sbe_sent_q;
  logic                                                    link_dbe_sent_q;
  logic                                                    pulse_sbe;
  logic                                                    pulse_dbe;
  logic                                                    pulse_link_sbe;
  logic                                                    pulse_link_dbe;
  logic                                                    link_inj_armed_q;
  ecc_inj_t                                                link_inj_kind_q;
  logic                                                    cmp_cont_q;
  logic      [  MatchLenW-1:0]                             cmp_rem_q;
  logic      [      LaneW+1:0]                             span;
  logic      [      Lanes-1:0][ CmpLenW-1:0]               limit;
  lane_len_t [      Lanes-1:0]                             lens;
  logic      [      Lanes-1:0]                             corrected;
  logic      [      Lanes-1:0]                             uncorrectable;
  logic                                                    fresh_q;
  cmp_res_t                                                res_d;
  cmp_res_t                                                res_hold_q;
  cmp_res_t                                                res_now;
  cmp_res_t                                                sel_res_q;
  logic                                                    res_sbe;
  logic                                                    res_dbe;
  logic                                                    wr_en;
  logic                                                    inj_armed_q;
  ecc_inj_t                                                inj_kind_q;
  // Only the copy of lane 0 is read for a history save
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [      Lanes-1:0][WinBanks-1:0][WinWordW-1:0] save_data;
  logic      [      Lanes-1:0][WinBanks-1:0]               save_corrected;
  logic      [      Lanes-1:0][WinBanks-1:0]               save_uncorrectable;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode the deep mode of the group written
  assign wrd_deep      = wrd_ctl_i.valid && (wrd_ctl_i.effort != '0);
  assign wrd_walks     = wrd_deep && !wrd_ctl_i.dict && (wrd_ctl_i.err == ErrNone);
  assign depth         = WalkDepthW'(4) << (wrd_ctl_i.effort - 1'b1);

  // Count the groups of the job written so far, to know how far back its first byte lies
  assign groups_before = wrd_ctl_i.first ? '0 : job_groups_q;
  assign pad_now       = wrd_ctl_i.first ? wrd_ctl_i.pad : job_pad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_groups_q <= '0;
      job_pad_q    <= '0;
    end else if (adv_i && wrd_ctl_i.valid) begin
      job_pad_q <= pad_now;
      if (groups_before != '1) begin
        job_groups_q <= groups_before + 1'b1;
      end else begin
        job_groups_q <= groups_before;
      end
    end
  end

  // Start a walk at way 0 of each served data lane whose head lies within reach
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_walk
    logic [JobGroupsW+LaneW-1:0] earlier;
    logic [            PosW-1:0] head_dist;

    assign earlier = {groups_before, LaneW'(lane)} - (JobGroupsW + LaneW)'(pad_now);
    assign room[lane] = (earlier > (JobGroupsW + LaneW)'(MaxWalkDist)) ? LinkW'(MaxWalkDist)
                                                                       : LinkW'(earlier);
    assign head_dist = chain_i[lane].head_dist;
    assign walk[lane] = wrd_walks && chain_i[lane].head_valid && !((lane == 0) && cont_i.valid)
                      && (head_dist != '0) && (head_dist <= PosW'(room[lane]));
    assign head_addr[lane] = {wrd_ctl_i.slot[SlotBits-1:0], LaneW'(lane)} - head_dist[AddrBits-1:0];
    assign wrd_links[lane*LinkW+:LinkW] = chain_i[lane].link;
  end

  // Form each lane's read address, lane 0 taking the continuation when scheduled
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_rd_addr
    logic [BankAddrBits-1:0] row;
    logic                    own_valid;
    logic [    AddrBits-1:0] own_addr;
    logic [  MatchDistW-1:0] own_distance;

    assign row = rd_d[lane].addr[AddrBits-1:LaneW+WinBankSelW];
    assign own_valid = wrd_deep ? walk[lane] && chain_i[lane].head_tag_ok : cand_i[lane].valid;
    assign own_addr = wrd_deep ? head_addr[lane]
        : {wrd_ctl_i.base[SlotBits-1:0], {LaneW{1'b0}}} + cand_i[lane].pos[AddrBits-1:0];
    assign own_distance = wrd_deep ? chain_i[lane].head_dist[MatchDistW-1:0]
                                   : cand_i[lane].distance;
    if (lane == 0) begin : g_cont
      assign rd_d[lane].valid    = wrd_ctl_i.valid && (cont_i.valid || own_valid);
      assign rd_d[lane].addr     = cont_i.valid ? cont_i.addr[AddrBits-1:0] : own_addr;
      assign rd_d[lane].distance = cont_i.valid ? cont_i.distance : own_distance;

      // Take the continuation's next row precomputed, to keep the increment off the selection path
      assign rd_d[lane].row_inc  = cont_i.valid ? cont_i.row_inc[BankAddrBits-1:0] : row + 1'b1;
    end else begin : g_own
      assign rd_d[lane].valid    = wrd_ctl_i.valid && own_valid;
      assign rd_d[lane].addr     = own_addr;
      assign rd_d[lane].distance = own_distance;
      assign rd_d[lane].row_inc  = row + 1'b1;
    end
  end

  // Write each group in the cycle of its own reads. A read of the slot being written returns the
  // old word, which is the oldest group of the window.
  assign wr_en = adv_i && wrd_ctl_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_cont_q  <= 1'b0;
      cmp_rem_q   <= '0;
      cmp_links_q <= '0;
      fresh_q     <= 1'b0;
    end else begin
      fresh_q <= adv_i;
      if (adv_i) begin
        cmp_cont_q  <= wrd_ctl_i.valid && cont_i.valid;
        cmp_rem_q   <= cont_i.rem;
        cmp_links_q <= wrd_links;
      end
    end
  end

  // Bound each compare by the block or job end and, for a continuation, by 258 bytes. A
  // dictionary group compares nothing, so none of its window words is used.
  assign span = cmp_cut_i ? (LaneW + 2)'(cmp_ctl_i.nbytes)
              : (LaneW + 2)'(Lanes) + (LaneW + 2)'(wrd_ctl_i.nbytes);

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      limit[lane] = (span > (LaneW + 2)'(lane)) ? CmpLenW'(span - (LaneW + 2)'(lane)) : '0;
      if (lane == 0 && cmp_cont_q && (MatchLenW'(limit[lane]) > cmp_rem_q)) begin
        limit[lane] = CmpLenW'(cmp_rem_q);
      end
      if (!cmp_ctl_i.valid || (cmp_ctl_i.err != ErrNone) || cmp_ctl_i.dict) begin
        limit[lane] = '0;
      end
    end
  end

  // One window copy per lane, each compared with the group and its successor
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    abz_lz_window_lane #(
        .WindowSize(WindowSize),
        .Lane      (lane)
    ) u_lane (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .adv_i               (adv_i),
        .read_valid_i        (rd_d[lane].valid),
        .read_addr_i         (rd_d[lane].addr),
        .read_row_next_i     (rd_d[lane].row_inc),
        .read_distance_i     (rd_d[lane].distance),
        .deep_i              (wrd_deep),
        .walk_i              (walk[lane]),
        .depth_i             (depth),
        .room_i              (room[lane]),
        .write_i             (wr_en),
        .write_slot_i        (wrd_ctl_i.slot[SlotBits-1:0]),
        .write_group_i       (wrd_ctl_i.bytes),
        .write_links_i       (wrd_links),
        .inject_i            (inj_armed_q ? inj_kind_q : '0),
        .link_inject_i       (link_inj_armed_q ? link_inj_kind_q : '0),
        .compare_group_i     (cmp_ctl_i.bytes),
        .compare_links_i     (cmp_links_q),
        .limit_i             (limit[lane]),
        .result_o            (lens[lane]),
        .corrected_o         (corrected[lane]),
        .uncorrectable_o     (uncorrectable[lane]),
        .walking_o           (walking[lane]),
        .link_corrected_o    (link_corrected[lane]),
        .link_uncorrectable_o(link_uncorrectable[lane]),
        .save_sel_i          ((lane == 0) && save_sel_i),
        .save_row_i          (save_row_i[BankAddrBits-1:0]),
        .save_data_o         (save_data[lane]),
        .save_corrected_o    (save_corrected[lane]),
        .save_uncorrectable_o(save_uncorrectable[lane])
    );
  end

  assign save_data_o          = save_data[0];
  assign save_corrected_o     = save_corrected[0];
  assign save_uncorrectable_o = save_uncorrectable[0];

  assign res_sbe              = |corrected;
  assign res_dbe              = |uncorrectable;
  assign res_d.lens           = lens;
  assign res_d.cont           = cmp_cont_q;

  // Fail a deep job only for its continuation, because a walk compare is not part of the job
  assign cmp_deep             = cmp_ctl_i.valid && (cmp_ctl_i.effort != '0);
  assign res_d.ecc_err        = cmp_deep ? cmp_cont_q && uncorrectable[0] : res_dbe;
  assign walk_busy_o          = |walking;

  // Keep the result of the fresh read while the pipeline is stalled. A deep lane keeps its own.
  always_comb begin
    res_now = fresh_q ? res_d : res_hold_q;
    if (cmp_deep) begin
      res_now.lens = res_d.lens;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_hold_q <= '0;
      sel_res_q  <= '0;
    end else begin
      res_hold_q <= res_now;
      if (adv_i) begin
        sel_res_q <= res_now;
      end
    end
  end

  assign len_o     = sel_res_q.lens;
  assign cont_o    = sel_res_q.cont;
  assign ecc_err_o = sel_res_q.ecc_err;

  // Apply an armed injection to the next group written, in every copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_armed_q <= 1'b0;
      inj_kind_q  <= '0;
    end else if (inj_i.single || inj_i.dual) begin
      inj_armed_q <= 1'b1;
      inj_kind_q  <= inj_i;
    end else if (wr_en) begin
      inj_armed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_inj_armed_q <= 1'b0;
      link_inj_kind_q  <= '0;
    end else if (link_inj_i.single || link_inj_i.dual) begin
      link_inj_armed_q <= 1'b1;
      link_inj_kind_q  <= link_inj_i;
    end else if (wr_en) begin
      link_inj_armed_q <= 1'b0;
    end
  end

  // Pulse each event once per group. A deep group may see it in any cycle of its walks, and its
  // link pulses fall in cycles without an advance, apart from the hash bank events.
  assign pulse_sbe      = cmp_ctl_i.valid && res_sbe && (cmp_deep ? !sbe_sent_q : fresh_q);
  assign pulse_dbe      = cmp_ctl_i.valid && res_dbe && (cmp_deep ? !dbe_sent_q : fresh_q);
  assign pulse_link_sbe = |link_corrected && !link_sbe_sent_q;
  assign pulse_link_dbe = |link_uncorrectable && !link_dbe_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o           <= '0;
      link_evt_o      <= '0;
      sbe_sent_q      <= 1'b0;
      dbe_sent_q      <= 1'b0;
      link_sbe_sent_q <= 1'b0;
      link_dbe_sent_q <= 1'b0;
    end else begin
      evt_o.corrected          <= pulse_sbe;
      evt_o.uncorrectable      <= pulse_dbe;
      link_evt_o.corrected     <= pulse_link_sbe;
      link_evt_o.uncorrectable <= pulse_link_dbe;
      if (adv_i) begin
        sbe_sent_q      <= 1'b0;
        dbe_sent_q      <= 1'b0;
        link_sbe_sent_q <= 1'b0;
        link_dbe_sent_q <= 1'b0;
      end else begin
        sbe_sent_q      <= sbe_sent_q || pulse_sbe;
        dbe_sent_q      <= dbe_sent_q || pulse_dbe;
        link_sbe_sent_q <= link_sbe_sent_q || pulse_link_sbe;
        link_dbe_sent_q <= link_dbe_sent_q || pulse_link_dbe;
      end
    end
  end

  `ABZ_ASSERT(ContOnValid_A, cont_i.valid |-> wrd_ctl_i.valid)
  `ABZ_ASSERT(SaveWithoutGroup_A, save_sel_i |-> !wrd_ctl_i.valid && !cmp_ctl_i.valid)
  `ABZ_ASSERT(WalkOnlyDeep_A, walk_busy_o |-> cmp_deep && !cmp_ctl_i.dict)
  `ABZ_ASSERT(NoWriteWhileWalking_A, walk_busy_o |-> !wr_en)
  `ABZ_ASSERT(LinkEventsDeep_A, (|link_corrected || |link_uncorrectable) |-> cmp_deep && !adv_i)
  `ABZ_ASSERT(DeepContOnly_A, cmp_deep && walking[0] |-> !cmp_cont_q)
  `ABZ_COVER(DeepGroupWalks_C, adv_i && cmp_deep && !fresh_q)
  `ABZ_COVER(LinkCorrected_C, pulse_link_sbe)
  `ABZ_COVER(LinkUncorrectable_C, pulse_link_dbe)
  `ABZ_COVER(WalkWordUncorrectable_C, cmp_deep && res_dbe && !res_d.ecc_err)
  `ABZ_COVER(DeepContinuation_C, adv_i && cmp_deep && cmp_cont_q)

endmodule
