// Encoder block sequencer

`include "abz_assert.svh"

module abz_enc_ctrl
  import abz_pkg::*;
  import abz_enc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Code banks
    input  logic     [1:0] cb_full_i,
    input  cb_done_t [1:0] bank_info_i,
    input  code_t    [1:0] eob_code_i,
    output logic           release_valid_o,
    output logic           release_bank_o,

    // Header words
    output logic                hdr_rd_en_o,
    output logic [HdrAddrW-1:0] hdr_rd_addr_o,

    // Rings in the token buffer
    output logic                      raw_rd_en_o,
    output logic     [  RawAddrW-1:0] raw_rd_addr_o,
    output logic                      match_rd_en_o,
    output logic     [MatchAddrW-1:0] match_rd_addr_o,
    input  tok_row_t                  match_rd_data_i,
    input  logic                      match_rd_uncorr_i,
    output logic     [   RawPtrW-1:0] raw_free_ptr_o,
    output logic     [ MatchPtrW-1:0] match_free_ptr_o,

    // Source summary of each job
    input  logic     sum_valid_i,
    output logic     sum_ready_o,
    input  job_sum_t sum_i,

    // Dictionary of each job
    input  logic      dict_valid_i,
    output logic      dict_ready_o,
    input  job_head_t dict_i,

    // Job ends to the packer
    output logic        flush_push_o,
    input  logic        flush_room_i,
    output flush_info_t flush_o,

    // Items in stream order
    input  logic  issue_ok_i,
    output logic  issue_o,
    output logic  item_valid_o,
    output item_t item_o
);

  `ABZ_ASSERT_RESET_SEEN
  localparam int unsigned HdrWordBits = HdrReadBits;

  typedef enum logic [3:0] {
    StIdle,
    StJobHdr,
    StChoose,
    StBlkHdr,
    StHdrWords,
    StGroups,
    StEob,
    StStoredAlign,
    StStoredLen,
    StStoredData,
    StBlkEnd,
    StSyncHdr,
    StTrlAlign,
    StSyncLen,
    StTrailer,
    StFlush
  } state_e;

  typedef enum logic [1:0] {
    BtStored = 2'd0,
    BtFixed  = 2'd1,
    BtDyn    = 2'd2
  } btype_e;

  state_e                   state_q;
  state_e                   state_d;
  logic                     bank_q;
  logic                     job_open_q;
  logic     [          2:0] bitpos_q;
  btype_e                   btype_q;
  logic     [  RawPtrW-1:0] raw_base_q;
  logic     [MatchPtrW-1:0] match_base_q;
  logic                     blk_err_q;

  // Header length and bank bit are read from the bank directly
  /* verilator lint_off UNUSEDSIGNAL */
  cb_done_t                 info;
  /* verilator lint_on UNUSEDSIGNAL */
  cb_done_t                 cur_q;
  logic     [  BlkPosW-1:0] raw_len;
  logic     [  TokCntW-1:0] tokens;
  logic     [   RawAddrW:0] raw_rows;
  logic     [ MatchAddrW:0] match_rows;

  assign info       = cur_q;
  assign raw_len    = info.blk.raw_len;
  assign tokens     = info.blk.tokens;
  assign raw_rows   = (RawAddrW + 1)'((raw_len + BlkPosW'(RawRowBytes - 1)) >> $clog2(RawRowBytes));
  assign match_rows = (MatchAddrW + 1)'((tokens + TokCntW'(RowTokens - 1)) >> $clog2(RowTokens));

  // Exact block sizes at the current bit position
  logic   [BlockBitsW-1:0] stored_bits;
  logic   [           2:0] chosen_bits;
  btype_e                  choice;
  logic   [           2:0] pad_bits;

  always_comb begin
    pad_bits = 3'(3'd5 - bitpos_q);
    stored_bits = BlockBitsW'({raw_len, 3'b000}) + BlockBitsW'(pad_bits) +
        ((raw_len > BlkPosW'(StoredMaxLen)) ? BlockBitsW'(75) : BlockBitsW'(35));
    if ((stored_bits <= info.fixed_bits) && (stored_bits <= info.dyn_bits)) begin
      choice = BtStored;
    end else if (info.fixed_bits <= info.dyn_bits) begin
      choice = BtFixed;
    end else begin
      choice = BtDyn;
    end
  end

  always_comb begin
    unique case (btype_q)
      BtFixed: chosen_bits = info.fixed_bits[2:0];
      BtDyn:   chosen_bits = info.dyn_bits[2:0];
      default: chosen_bits = stored_bits[2:0];
    endcase
  end

  // Match prefetch
  fetch_entry_t [MaxMatchStarts-1:0] head;
  logic         [   FetchCountW-1:0] fetch_count;
  logic                              fetch_active;
  logic                              fetch_seen;
  logic                              fetch_err;
  logic                              fetch_busy;
  logic         [      MatchAddrW:0] fetch_rows;

  // Group selection
  logic         [     GroupIdxW-1:0] grp_q;
  logic         [       BlkPosW-1:0] cover_q;
  logic         [MaxMatchStarts-1:0] in_grp;
  logic         [               1:0] npop;
  logic         [       BlkPosW-1:0] cover_next;
  logic         [     GroupIdxW-1:0] grp_next;
  logic                              grp_last;
  logic         [         Lanes-1:0] lit_mask;
  logic         [               2:0] carry_lanes;
  logic         [           LaneW:0] valid_lanes;
  logic                              grp_ready;

  always_comb begin
    logic [BlkPosW-1:0] left;
    in_grp = '0;
    for (int unsigned k = 0; k < MaxMatchStarts; k++) begin
      in_grp[k] = (FetchCountW'(k) < fetch_count) &&
          (head[k].tok.start[TokStartW-1:LaneW] == grp_q[GroupIdxW-2:0]) &&
          ((k == 0) || in_grp[k-1]);
    end
    npop       = 2'(in_grp[0]) + 2'(in_grp[1]) + 2'(in_grp[2]);

    cover_next = cover_q;
    for (int unsigned k = 0; k < MaxMatchStarts; k++) begin
      if (in_grp[k]) cover_next = head[k].stop;
    end
    grp_next = grp_q + 1'b1;
    if (cover_next[BlkPosW-1:LaneW] > grp_next) begin
      grp_next = cover_next[BlkPosW-1:LaneW];
    end
    grp_last    = ({grp_next, LaneW'(0)} >= raw_len);

    carry_lanes = (cover_q[BlkPosW-1:LaneW] == grp_q) ? cover_q[LaneW-1:0] : '0;
    left        = raw_len - {grp_q, LaneW'(0)};
    valid_lanes = (left >= BlkPosW'(Lanes)) ? (LaneW + 1)'(Lanes) : (LaneW + 1)'(left);
    for (int unsigned i = 0; i < Lanes; i++) begin
      lit_mask[i] = (i >= carry_lanes) && (i < valid_lanes);
      for (int unsigned k = 0; k < MaxMatchStarts; k++) begin
        logic [LaneW-1:0] lane;
        lane = head[k].tok.start[LaneW-1:0];
        if (in_grp[k] && (i >= lane) && (MatchLenW'(i - lane) < head[k].tok.len)) begin
          lit_mask[i] = 1'b0;
        end
      end
    end
    grp_ready = (fetch_count >= FetchCountW'(MaxMatchStarts)) || fetch_seen;
  end

  // Stored cursor
  logic [ BlkPosW-1:0] pos_q;
  logic [ BlkPosW-1:0] sub_left_q;
  logic [ BlkPosW-1:0] sub_len;
  logic [RowOffsetW:0] chunk;
  logic                sub_last;

  always_comb begin
    logic [RowOffsetW:0] room;
    sub_len  = ((raw_len - pos_q) > BlkPosW'(StoredMaxLen)) ? BlkPosW'(StoredMaxLen) :
        (raw_len - pos_q);
    sub_last = ((raw_len - pos_q) <= BlkPosW'(StoredMaxLen));
    room = (RowOffsetW + 1)'(RawRowBytes) - (RowOffsetW + 1)'(pos_q[RowOffsetW-1:0]);
    chunk = (sub_left_q < BlkPosW'(room)) ? (RowOffsetW + 1)'(sub_left_q) : room;
  end

  // The ring output keeps the last row read, so groups of one row read it once
  logic                row_held_q;
  logic [RawAddrW-1:0] held_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_held_q <= 1'b0;
      held_row_q <= '0;
    end else if (raw_rd_en_o) begin
      row_held_q <= (state_q == StGroups);
      held_row_q <= raw_rd_addr_o;
    end else if (state_q == StBlkEnd) begin
      row_held_q <= 1'b0;
    end
  end

  // Header words
  logic     [HdrAddrW-2:0] hdr_idx_q;
  logic     [HdrBitsW-1:0] hdr_left_q;

  // Issue
  item_t                   item;
  logic                    issue;
  logic                    sum_pop;
  logic                    release_blk;
  logic                    final_blk;
  logic                    bfinal;
  framing_e                next_framing;
  logic                    job_failed;
  logic                    job_hdr;
  logic     [        31:0] isize;
  logic     [        63:0] stream_total;

  assign final_blk = info.blk.final_block;
  assign next_framing = bank_info_i[bank_q].blk.framing;

  // Leave the last block of a more job open for the sync flush
  assign bfinal = final_blk && !dict_i.more;

  // Skip every block of a job that failed or whose history failed its check
  assign job_failed = (bank_info_i[bank_q].blk.err != ErrNone) || dict_i.ctx_bad;

  // Write no header on a cont job, because its stream already has one
  assign job_hdr = !job_open_q && !dict_i.cont &&
      ((next_framing == FrameZlib) || (next_framing == FrameGzip));

  // Trailer and result over the whole stream
  assign isize = dict_i.total_len[31:0] + sum_i.bytes_consumed;
  assign stream_total = dict_i.total_len + 64'(sum_i.bytes_consumed);

  always_comb begin
    state_d       = state_q;
    item          = '0;
    item.bank     = bank_q;
    item.fixed    = (btype_q == BtFixed);
    item.err_ecc  = fetch_err;
    issue         = 1'b0;
    sum_pop       = 1'b0;
    release_blk   = 1'b0;
    raw_rd_en_o   = 1'b0;
    raw_rd_addr_o = '0;
    hdr_rd_en_o   = 1'b0;
    hdr_rd_addr_o = {bank_q, hdr_idx_q};
    flush_push_o  = 1'b0;
    flush_o       = '0;

    unique case (state_q)
      StIdle: begin
        if (cb_full_i[bank_q] && dict_valid_i) begin
          if (job_failed) begin
            state_d = StBlkEnd;
          end else if (job_hdr) begin
            state_d = StJobHdr;
          end else begin
            state_d = StChoose;
          end
        end
      end

      StJobHdr: begin
        item.kind = ItemBits;
        if (info.blk.framing == FrameGzip) begin
          item.data  = BitsItemW'({GzipHeader[79:72], gzip_xfl(dict_i.effort), GzipHeader[63:0]});
          item.nbits = PackBitsW'(80);
        end else if (dict_i.used) begin
          item.data = BitsItemW'({
            dict_i.adler32[7:0],
            dict_i.adler32[15:8],
            dict_i.adler32[23:16],
            dict_i.adler32[31:24],
            zlib_flg(dict_i.effort, 1'b1),
            ZlibCmf
          });
          item.nbits = PackBitsW'(48);
        end else begin
          item.data  = BitsItemW'({zlib_flg(dict_i.effort, 1'b0), ZlibCmf});
          item.nbits = PackBitsW'(16);
        end
        if (issue_ok_i && dict_valid_i) begin
          issue   = 1'b1;
          state_d = StChoose;
        end
      end

      StChoose: begin
        state_d = StBlkHdr;
      end

      StBlkHdr: begin
        item.kind      = ItemBits;
        item.check_pos = 1'b1;
        item.bitpos    = bitpos_q;
        item.nbits     = PackBitsW'(3);
        unique case (btype_q)
          BtFixed: item.data = BitsItemW'({2'b01, bfinal});
          BtDyn:   item.data = BitsItemW'({2'b10, bfinal});
          default: item.data = BitsItemW'({2'b00, bfinal && sub_last});
        endcase
        if (issue_ok_i) begin
          issue = 1'b1;
          unique case (btype_q)
            BtFixed: state_d = StGroups;
            BtDyn:   state_d = StHdrWords;
            default: state_d = StStoredAlign;
          endcase
        end
      end

      StHdrWords: begin
        item.kind = ItemHdr;
        item.nbits  = (hdr_left_q > HdrBitsW'(HdrWordBits)) ? PackBitsW'(HdrWordBits) :
            PackBitsW'(hdr_left_q);
        hdr_rd_en_o = issue_ok_i;
        if (issue_ok_i) begin
          issue = 1'b1;
          if (hdr_left_q <= HdrBitsW'(HdrWordBits)) begin
            state_d = StGroups;
          end
        end
      end

      StGroups: begin
        item.kind     = ItemGroup;
        item.slot     = grp_q[SlotW-1:0];
        item.lit_mask = lit_mask;
        for (int unsigned k = 0; k < MaxMatchStarts; k++) begin
          item.toks[k].valid    = in_grp[k];
          item.toks[k].lane     = head[k].tok.start[LaneW-1:0];
          item.toks[k].len      = head[k].tok.len;
          item.toks[k].distance = head[k].tok.distance;
        end
        raw_rd_addr_o = RawAddrW'(raw_base_q + RawPtrW'(grp_q >> SlotW));
        // Abandon the block once its matches are corrupt, because the job has failed
        if ((raw_len == '0) || fetch_err) begin
          state_d = StEob;
        end else if (issue_ok_i && grp_ready) begin
          issue       = 1'b1;
          raw_rd_en_o = !row_held_q || (raw_rd_addr_o != held_row_q);
          if (grp_last) begin
            state_d = StEob;
          end
        end
      end

      StEob: begin
        item.kind = ItemBits;
        if (btype_q == BtFixed) begin
          item.nbits = PackBitsW'(7);
        end else begin
          item.data  = BitsItemW'(eob_code_i[bank_q].code);
          item.nbits = PackBitsW'(eob_code_i[bank_q].len);
        end
        if (issue_ok_i && ((fetch_seen && (fetch_count == '0)) || (fetch_err && !fetch_busy))) begin
          issue   = 1'b1;
          state_d = StBlkEnd;
        end
      end

      StStoredAlign: begin
        item.kind = ItemAlign;
        if (issue_ok_i) begin
          issue   = 1'b1;
          state_d = StStoredLen;
        end
      end

      StStoredLen: begin
        item.kind  = ItemBits;
        item.data  = BitsItemW'({~sub_len[15:0], sub_len[15:0]});
        item.nbits = PackBitsW'(32);
        if (issue_ok_i) begin
          issue = 1'b1;
          if (sub_len == '0) begin
            state_d = StBlkEnd;
          end else begin
            state_d = StStoredData;
          end
        end
      end

      StStoredData: begin
        item.kind     = ItemStored;
        item.offset   = pos_q[RowOffsetW-1:0];
        item.nbits    = PackBitsW'({chunk, 3'b000});
        raw_rd_addr_o = RawAddrW'(raw_base_q + RawPtrW'(pos_q >> RowOffsetW));
        if (issue_ok_i) begin
          issue       = 1'b1;
          raw_rd_en_o = 1'b1;
          if (sub_left_q == BlkPosW'(chunk)) begin
            if ((pos_q + BlkPosW'(chunk)) == raw_len) begin
              state_d = StBlkEnd;
            end else begin
              state_d = StBlkHdr;
            end
          end
        end
      end

      StBlkEnd: begin
        release_blk = 1'b1;
        if (!final_blk) begin
          state_d = StIdle;
        end else if (blk_err_q) begin
          state_d = StFlush;
        end else if (dict_i.more) begin
          state_d = StSyncHdr;
        end else begin
          state_d = StTrlAlign;
        end
      end

      // Send an empty stored block, BFINAL clear, to end the job on a byte
      StSyncHdr: begin
        item.kind  = ItemBits;
        item.nbits = PackBitsW'(3);
        if (issue_ok_i) begin
          issue   = 1'b1;
          state_d = StTrlAlign;
        end
      end

      StTrlAlign: begin
        item.kind = ItemAlign;
        if (issue_ok_i) begin
          issue = 1'b1;
          if (dict_i.more) begin
            state_d = StSyncLen;
          end else if (info.blk.framing == FrameZlib || info.blk.framing == FrameGzip) begin
            state_d = StTrailer;
          end else begin
            state_d = StFlush;
          end
        end
      end

      StSyncLen: begin
        item.kind  = ItemBits;
        item.data  = BitsItemW'(32'hffff_0000);
        item.nbits = PackBitsW'(32);
        if (issue_ok_i) begin
          issue   = 1'b1;
          state_d = StFlush;
        end
      end

      StTrailer: begin
        item.kind = ItemBits;
        if (info.blk.framing == FrameGzip) begin
          item.data  = BitsItemW'({isize, sum_i.crc32});
          item.nbits = PackBitsW'(64);
        end else begin
          item.data = BitsItemW'({
            sum_i.adler32[7:0], sum_i.adler32[15:8], sum_i.adler32[23:16], sum_i.adler32[31:24]
          });
          item.nbits = PackBitsW'(32);
        end
        if (issue_ok_i && sum_valid_i) begin
          issue   = 1'b1;
          state_d = StFlush;
        end
      end

      StFlush: begin
        item.kind         = ItemFlush;
        flush_o.tag       = info.blk.tag;
        flush_o.err       = info.blk.err;
        flush_o.totals    = sum_i;
        flush_o.total_len = stream_total;
        // Report a failed history check over every error but the read of that history
        if (dict_i.ctx_bad && (info.blk.err != ErrDictRead)) begin
          flush_o.err = ErrCtx;
        end
        if (issue_ok_i && sum_valid_i && dict_valid_i && flush_room_i) begin
          issue        = 1'b1;
          flush_push_o = 1'b1;
          sum_pop      = 1'b1;
          state_d      = StIdle;
        end
      end

      default: state_d = StIdle;
    endcase
  end

  assign sum_ready_o     = sum_pop;
  assign dict_ready_o    = sum_pop;
  assign issue_o         = issue;
  assign release_valid_o = release_blk;
  assign release_bank_o  = bank_q;

  // Sequencer state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      cur_q        <= '0;
      bank_q       <= 1'b0;
      job_open_q   <= 1'b0;
      bitpos_q     <= '0;
      btype_q      <= BtStored;
      blk_err_q    <= 1'b0;
      raw_base_q   <= '0;
      match_base_q <= '0;
      hdr_idx_q    <= '0;
      hdr_left_q   <= '0;
      pos_q        <= '0;
      sub_left_q   <= '0;
      grp_q        <= '0;
      cover_q      <= '0;
    end else begin
      state_q <= state_d;
      unique case (state_q)
        StIdle: begin
          cur_q      <= bank_info_i[bank_q];
          blk_err_q  <= job_failed;
          grp_q      <= '0;
          cover_q    <= '0;
          pos_q      <= '0;
          hdr_idx_q  <= '0;
          hdr_left_q <= bank_info_i[bank_q].hdr_bits;
        end
        StJobHdr: begin
          if (issue) job_open_q <= 1'b1;
        end
        StChoose: begin
          btype_q    <= choice;
          job_open_q <= 1'b1;
        end
        StHdrWords: begin
          if (issue) begin
            hdr_idx_q <= hdr_idx_q + 1'b1;
            hdr_left_q <= (hdr_left_q > HdrBitsW'(HdrWordBits)) ?
                hdr_left_q - HdrBitsW'(HdrWordBits) : '0;
          end
        end
        StGroups: begin
          if (issue) begin
            grp_q   <= grp_next;
            cover_q <= cover_next;
          end
        end
        StStoredLen: begin
          if (issue) sub_left_q <= sub_len;
        end
        StStoredData: begin
          if (issue) begin
            pos_q      <= pos_q + BlkPosW'(chunk);
            sub_left_q <= sub_left_q - BlkPosW'(chunk);
          end
        end
        StBlkEnd: begin
          bank_q       <= !bank_q;
          raw_base_q   <= raw_base_q + RawPtrW'(raw_rows);
          match_base_q <= match_base_q + MatchPtrW'(match_rows);
          if (btype_q == BtStored) begin
            bitpos_q <= '0;
          end else begin
            bitpos_q <= bitpos_q + chosen_bits;
          end
          if (final_blk || blk_err_q) begin
            bitpos_q <= '0;
          end
        end
        StFlush: begin
          if (issue) job_open_q <= 1'b0;
        end
        default: ;
      endcase
    end
  end

  abz_enc_fetch u_fetch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          ((state_q == StChoose) && (choice != BtStored)),
      .stop_i           (state_q == StBlkEnd),
      .base_i           (match_base_q),
      .tokens_i         (tokens),
      .rows_i           (match_rows),
      .match_rd_en_o    (match_rd_en_o),
      .match_rd_addr_o  (match_rd_addr_o),
      .match_rd_data_i  (match_rd_data_i),
      .match_rd_uncorr_i(match_rd_uncorr_i),
      .pop_i            ((issue && (state_q == StGroups)) ? npop : 2'd0),
      .head_o           (head),
      .count_o          (fetch_count),
      .active_o         (fetch_active),
      .all_seen_o       (fetch_seen),
      .err_o            (fetch_err),
      .busy_o           (fetch_busy),
      .rows_read_o      (fetch_rows)
  );

  // Release ring rows behind the reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_free_ptr_o   <= '0;
      match_free_ptr_o <= '0;
    end else begin
      if (state_q == StBlkEnd) begin
        raw_free_ptr_o   <= raw_base_q + RawPtrW'(raw_rows);
        match_free_ptr_o <= match_base_q + MatchPtrW'(match_rows);
      end else begin
        if (state_q == StGroups) begin
          raw_free_ptr_o <= raw_base_q + RawPtrW'(grp_q >> SlotW);
        end else if (state_q == StStoredData) begin
          raw_free_ptr_o <= raw_base_q + RawPtrW'(pos_q >> RowOffsetW);
        end
        if (fetch_active) begin
          match_free_ptr_o <= match_base_q + MatchPtrW'(fetch_rows);
        end
      end
    end
  end

  // Item register, aligned with the ring and header reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_o <= 1'b0;
    end else begin
      item_valid_o <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      item_o <= item;
    end
  end

  // Checks
  `ABZ_ASSERT(IssueOnlyWithRoom_A, issue |-> issue_ok_i)
  `ABZ_ASSERT(
      MatchesInOrder_A,
      state_q == StGroups && fetch_count != '0 && !fetch_err |-> head[0].tok.start[TokStartW-1:LaneW] >= grp_q[GroupIdxW-2:0])
  `ABZ_ASSERT(
      MatchAfterCover_A,
      state_q == StGroups && fetch_count != '0 && !fetch_err |-> BlkPosW'(head[0].tok.start) >= cover_q)
  `ABZ_ASSERT(MatchInBlock_A,
              state_q == StGroups && fetch_count != '0 && !fetch_err |-> head[0].stop <= raw_len)
  `ABZ_ASSERT(AllMatchesUsed_A,
              state_q == StBlkEnd && fetch_active && !fetch_err |-> fetch_count == '0)
  `ABZ_ASSERT(
      BlockFromFullBank_A,
      !(state_q inside {StIdle, StSyncHdr, StTrlAlign, StSyncLen, StTrailer, StFlush}) |-> cb_full_i[bank_q])
  `ABZ_ASSERT(StoredChunk_A, state_q == StStoredData |-> chunk != '0)
  `ABZ_ASSERT(HeadHeld_A, state_q != StIdle |-> dict_valid_i)
  `ABZ_ASSERT(NoHeaderOnCont_A, state_q == StJobHdr |-> !dict_i.cont)
  `ABZ_ASSERT(NoOutputOnCtx_A, issue && state_q != StFlush |-> !dict_i.ctx_bad)
  `ABZ_ASSERT_KNOWN(StateKnown_A, state_q)

  // Stream corners
  `ABZ_COVER(SyncAfterStored_C,
             state_q == StBlkEnd && final_blk && !blk_err_q && dict_i.more && btype_q == BtStored)
  `ABZ_COVER(
      SyncCrossesByte_C,
      state_q == StBlkEnd && final_blk && !blk_err_q && dict_i.more && btype_q != BtStored && (3'(bitpos_q + chosen_bits) >= 3'd6))
  `ABZ_COVER(CtxSkipsBlock_C, state_q == StBlkEnd && !final_blk && blk_err_q && dict_i.ctx_bad)
  `ABZ_COVER(ContSkipsHeader_C,
             state_q == StIdle && cb_full_i[bank_q] && dict_valid_i && !job_failed && !job_open_q
             && dict_i.cont && (next_framing != FrameRaw))
  `ABZ_COVER(ContTrailer_C, state_q == StTrailer && issue && dict_i.cont)

endmodule
