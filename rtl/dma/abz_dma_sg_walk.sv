// Scatter-gather list walker

module abz_dma_sg_walk
  import abz_pkg::*;
  import abz_dma_pkg::*;
#(
    parameter int unsigned ListDepth = 8
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // buffer of one job, plain or scatter-gather
    input  logic                      req_valid_i,
    output logic                      req_ready_o,
    input  buf_req_t                  req_i,
    // extents of the buffer, in order
    output logic                      ext_valid_o,
    input  logic                      ext_ready_i,
    output extent_t                   ext_o,
    // consumer abandons the rest of the current job's extents
    input  logic                      stop_i,
    // list reads
    output logic                      ar_req_o,
    input  logic                      ar_gnt_i,
    output burst_req_t                ar_o,
    input  logic                      r_valid_i,
    input  logic                      r_err_i,
    input  logic       [AxiDataW-1:0] r_data_i,
    output logic                      idle_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned EntriesPerBeat = BeatBytes / SgEntryBytes;
  localparam int unsigned EntryIdxW = $clog2(EntriesPerBeat + 1);
  localparam int unsigned EntryW = SgEntryBytes * 8;
  localparam int unsigned EntryShift = $clog2(SgEntryBytes);

  typedef enum logic [1:0] {
    WalkIdle,
    WalkList,
    WalkDone
  } walk_state_e;

  walk_state_e                 state_q;
  walk_state_e                 state_d;
  len_t                        rem_q;
  len_t                        rem_d;
  logic                        ext_valid_q;
  logic                        ext_valid_d;
  extent_t                     ext_q;
  extent_t                     ext_d;
  logic                        beat_valid_q;
  logic                        beat_valid_d;
  beat_t                       beat_q;
  logic        [EntryIdxW-1:0] idx_q;
  logic        [EntryIdxW-1:0] idx_d;
  logic                        list_end_q;
  logic                        list_end_d;
  logic                        stop_q;

  logic                        list_ext_valid;
  logic                        list_ext_ready;
  extent_t                     list_ext;
  logic                        list_valid;
  logic                        list_ready;
  beat_t                       list_beat;
  logic                        list_abort;
  logic                        chan_idle;

  logic                        out_free;
  logic        [EntryIdxW-1:0] entries;
  logic                        entry_here;
  /* verilator lint_off UNUSEDSIGNAL */
  // The reserved word of an entry is ignored
  sg_entry_t                   entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        entry_covers;
  logic                        beat_used_up;

  assign out_free = !ext_valid_q || ext_ready_i;

  // Whole entries held in the current list beat
  assign entries = EntryIdxW'(beat_q.nbytes >> EntryShift);
  assign entry_here = beat_valid_q && (idx_q < entries);
  assign entry = sg_entry_t'(beat_q.data[EntryW*idx_q[EntryIdxW-2:0]+:EntryW]);
  assign entry_covers = entry.len >= rem_q;
  assign beat_used_up = beat_valid_q && !entry_here;

  // Start the list read for a scatter-gather request
  assign list_ext_valid = (state_q == WalkIdle) && req_valid_i && out_free && req_i.sg
                       && (req_i.len != '0) && (req_i.sg_count != '0);
  assign list_ext.addr = req_i.addr;
  assign list_ext.len = LenW'(req_i.sg_count) << EntryShift;
  assign list_ext.last = 1'b1;
  assign list_ext.err = ErrNone;

  // Take the next list beat once the current one is used up
  assign list_ready = (state_q == WalkList) && !stop_q
                   && (!beat_valid_q || (beat_used_up && !beat_q.last));

  always_comb begin
    state_d      = state_q;
    rem_d        = rem_q;
    ext_valid_d  = ext_valid_q && !ext_ready_i;
    ext_d        = ext_q;
    beat_valid_d = beat_valid_q;
    idx_d        = idx_q;
    list_end_d   = list_end_q;
    req_ready_o  = 1'b0;
    list_abort   = 1'b0;

    unique case (state_q)
      WalkIdle: begin
        if (req_valid_i && out_free) begin
          if (!req_i.sg || (req_i.len == '0) || (req_i.sg_count == '0)) begin
            // Hand a plain buffer or an empty walk over as one extent
            req_ready_o = 1'b1;
            ext_valid_d = 1'b1;
            ext_d.addr  = req_i.addr;
            ext_d.len   = req_i.sg ? '0 : req_i.len;
            ext_d.last  = 1'b1;
            ext_d.err   = (req_i.sg && (req_i.len != '0)) ? ErrSgShort : ErrNone;
            state_d     = WalkDone;
          end else if (list_ext_ready) begin
            req_ready_o  = 1'b1;
            rem_d        = req_i.len;
            beat_valid_d = 1'b0;
            list_end_d   = 1'b0;
            state_d      = WalkList;
          end
        end
      end

      WalkList: begin
        if (stop_q) begin
          // End a walk whose consumer gave up, leaving the rest of the list unread
          if (out_free) begin
            ext_valid_d  = 1'b1;
            ext_d.addr   = '0;
            ext_d.len    = '0;
            ext_d.last   = 1'b1;
            ext_d.err    = ErrNone;
            list_abort   = !list_end_q;
            beat_valid_d = 1'b0;
            state_d      = WalkDone;
          end
        end else if (list_valid && list_ready) begin
          beat_valid_d = 1'b1;
          idx_d        = '0;
          list_end_d   = list_beat.last;
        end else if (entry_here && (entry.len == '0)) begin
          // Skip an empty entry
          idx_d = idx_q + 1'b1;
        end else if (entry_here && out_free) begin
          ext_valid_d = 1'b1;
          ext_d.addr  = entry.addr;
          ext_d.len   = entry_covers ? rem_q : entry.len;
          ext_d.last  = entry_covers;
          ext_d.err   = ErrNone;
          rem_d       = rem_q - entry.len;
          idx_d       = idx_q + 1'b1;
          if (entry_covers) begin
            list_abort   = !list_end_q;
            beat_valid_d = 1'b0;
            state_d      = WalkDone;
          end
        end else if (beat_used_up && beat_q.last && out_free) begin
          // The list ended or failed before the length was reached
          ext_valid_d  = 1'b1;
          ext_d.addr   = '0;
          ext_d.len    = '0;
          ext_d.last   = 1'b1;
          ext_d.err    = (beat_q.err != ErrNone) ? ErrSgRead : ErrSgShort;
          beat_valid_d = 1'b0;
          state_d      = WalkDone;
        end
      end

      WalkDone: begin
        if (!ext_valid_q || ext_ready_i) begin
          state_d = WalkIdle;
        end
      end

      default: begin
        state_d = WalkIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= WalkIdle;
      rem_q        <= '0;
      ext_valid_q  <= 1'b0;
      beat_valid_q <= 1'b0;
      idx_q        <= '0;
      list_end_q   <= 1'b0;
      stop_q       <= 1'b0;
    end else begin
      state_q      <= state_d;
      rem_q        <= rem_d;
      ext_valid_q  <= ext_valid_d;
      beat_valid_q <= beat_valid_d;
      idx_q        <= idx_d;
      list_end_q   <= list_end_d;
      stop_q       <= (stop_q || stop_i) && (state_d == WalkList);
    end
  end

  always_ff @(posedge clk_i) begin
    ext_q <= ext_d;
    if (list_valid && list_ready) begin
      beat_q <= list_beat;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // A list is read as one extent, so it never has extents left to abandon
  abz_dma_rd_chan #(
      .DataDepth(ListDepth),
      .InfoDepth(ListDepth),
      .ReadErr  (ErrSgRead)
  ) u_list (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ext_valid_i  (list_ext_valid),
      .ext_ready_o  (list_ext_ready),
      .ext_i        (list_ext),
      .ext_dict_i   (1'b0),
      .abort_i      (list_abort),
      .ext_abandon_o(),
      .ar_req_o     (ar_req_o),
      .ar_gnt_i     (ar_gnt_i),
      .ar_o         (ar_o),
      .r_valid_i    (r_valid_i),
      .r_err_i      (r_err_i),
      .r_data_i     (r_data_i),
      .out_valid_o  (list_valid),
      .out_ready_i  (list_ready),
      .out_o        (list_beat),
      .idle_o       (chan_idle)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ext_valid_o = ext_valid_q;
  assign ext_o       = ext_q;
  assign idle_o      = (state_q == WalkIdle) && !ext_valid_q && chan_idle;

  `ABZ_ASSERT_HANDSHAKE(ExtHold_A, ext_valid_o, ext_ready_i, ext_o)
  `ABZ_ASSERT(ReqHold_A, req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i))
  `ABZ_ASSERT(ListBeatFull_A,
              list_valid && !list_beat.last |-> list_beat.nbytes == BeatCntW'(BeatBytes))
  `ABZ_ASSERT(OneExtentInFlight_A, (state_q == WalkIdle) |-> !ext_valid_q || ext_o.last)
  `ABZ_ASSERT(ExtentNotEmptyUnlessLast_A, ext_valid_o && !ext_o.last |-> ext_o.len != '0)
  `ABZ_ASSERT(StopWhileWalking_A, stop_i |-> (state_q != WalkIdle))
  `ABZ_COVER(WalkStopped_C, stop_q && out_free)
  `ABZ_ASSERT(AbortOnlyWalking_A, list_abort |-> (state_q == WalkList))
  `ABZ_STATIC_ASSERT(TwoEntriesPerBeat_A, EntriesPerBeat == 2)

  `ABZ_COVER(EmptyEntrySkipped_C, (state_q == WalkList) && entry_here && (entry.len == '0))
  `ABZ_COVER(ListShort_C, ext_valid_d && (ext_d.err == ErrSgShort) && !ext_valid_q)
  `ABZ_COVER(ListAbandoned_C, list_abort)

endmodule
