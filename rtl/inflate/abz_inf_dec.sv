// Huffman decoder

`include "abz_assert.svh"

module abz_inf_dec
  import abz_pkg::*;
  import abz_inflate_pkg::*;
#(
    parameter int unsigned TabLanes  = TabBanks,
    parameter int unsigned SortLanes = TabSortLanes,
    parameter int unsigned ClLanes   = ClPerCycle
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   job_valid_i,
    output logic   job_ready_o,
    input  djob_t  job_i,
    output logic   idle_o,
    input  logic   dict_busy_i,
    input  logic   src_valid_i,
    output logic   src_ready_o,
    input  beat_t  src_i,
    output logic   tok_valid_o,
    input  logic   tok_ready_i,
    output token_t tok_o,
    input  logic   tab_par_inj_i,
    output logic   tab_par_evt_o
);

  `ABZ_ASSERT_RESET_SEEN
  dec_state_e                                        state_q;
  dec_state_e                                        state_d;

  // Job
  framing_e                                          framing_q;
  logic                                              dict_q;
  logic                                              take_ok;
  err_e                                              err_q;
  err_e                                              err_d;
  logic                                              trunc_q;
  logic                                              trunc_d;
  logic                                              bfinal_q;
  logic                                              bfinal_d;
  logic       [                  31:0]               check_q;
  logic       [                  31:0]               check_d;
  logic       [                  31:0]               isize_q;
  logic       [                  31:0]               isize_d;

  // Stream
  logic                                              cont_q;
  logic                                              more_q;
  logic       [                  31:0]               hist_sum_q;
  logic                                              open_q;
  logic                                              open_d;
  logic                                              ended_q;
  logic       [                   2:0]               rest_count_q;
  logic       [                   2:0]               rest_count_d;
  logic       [                   6:0]               rest_bits_q;
  logic       [                   6:0]               rest_bits_d;
  logic       [                   2:0]               lead_count;
  logic       [                   6:0]               lead_bits;
  logic       [                  63:0]               start_word;

  // Bit window
  logic       [           WinBits-1:0]               win_q;
  logic       [           WinBits-1:0]               win_plus;
  logic       [           WinBits-1:0]               win_d;
  logic       [           WinCntW-1:0]               nbits_q;
  logic       [           WinCntW-1:0]               nbits_plus;
  logic       [           WinCntW-1:0]               nbits_d;
  logic       [                   2:0]               phase_q;
  logic       [          ConsumeW-1:0]               consume;
  logic       [              PosW-1:0]               bitpos_q;
  logic       [          ConsumeW-1:0]               consume_q;

  // Source
  logic                                              src_start;
  logic                                              src_take;
  logic       [                  63:0]               src_bytes;
  logic       [                   3:0]               src_avail;
  logic                                              src_exhausted;
  err_e                                              src_err;
  len_t                                              src_total;

  // Token output stage
  logic                                              emit;
  token_t                                            emit_tok;
  logic                                              tok_stage_valid_q;
  token_t                                            tok_stage_q;
  logic                                              fifo_ready;
  logic       [$clog2(TokDepth+1)-1:0]               fifo_count;
  logic                                              can_emit;

  // Framing header
  logic                                              frame_busy;
  logic                                              frame_abort;
  logic                                              frame_wait;
  logic       [                   6:0]               frame_consume;
  logic                                              frame_done;
  err_e                                              frame_err;
  logic                                              frame_fdict;
  logic       [                  31:0]               frame_dictid;

  // Stored block
  logic       [                  15:0]               stored_rem_q;
  logic       [                  15:0]               stored_rem_d;

  // Dynamic header and code lengths
  logic                                              hdr_start;
  logic                                              hdr_abort;
  logic       [          ConsumeW-1:0]               hdr_consume;
  logic                                              hdr_clear;
  logic                                              hdr_ll_known;
  logic                                              hdr_done;
  logic                                              hdr_stall;
  err_e                                              hdr_err;
  logic       [                   8:0]               hdr_nlen;
  logic       [    NumLitLenFixed-1:0][         3:0] ll_len_q;
  logic       [      NumDistFixed-1:0][         3:0] d_len_q;
  logic       [         MaxCodeBits:1][  LlCntW-1:0] ll_cnt_q;
  logic       [         MaxCodeBits:1][DistCntW-1:0] d_cnt_q;
  logic                                              lens_fixed;

  // Tables
  logic                                              tab_start;
  logic       [                   8:0]               tab_nsyms;
  logic                                              tab_done;
  err_e                                              tab_err;
  logic                                              tab_rd_en;
  logic       [          TabAddrW-1:0]               tab_rd_addr;
  logic       [          TabAddrW-1:0]               tab_rd_addr_q;
  tab_entry_t                                        entry;
  logic                                              entry_par_err;
  logic                                              entry_valid_q;
  logic                                              entry_valid_d;
  logic                                              dtab_start;
  logic                                              dtab_done;
  err_e                                              dtab_err;
  logic       [       MaxDistOffset:1]               dist_ok;
  logic       [       MaxDistOffset:1][ConsumeW-1:0] dist_step;
  logic       [       MaxDistOffset:1][         3:0] dist_len;
  logic       [       MaxDistOffset:1][         4:0] dist_rank;
  logic       [                   4:0]               match_rank_q;
  logic       [                   5:0]               match_skip_q;
  logic       [      MaxTokenBits-1:0]               match_bits_q;
  logic       [             DistW-1:0]               match_dist;
  logic                                              ll_started_q;
  logic                                              ll_started_d;
  logic                                              fixed_tab_q;
  logic                                              fixed_tab_d;
  logic                                              fixed_start_q;

  abz_inf_src u_src (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .src_valid_i(src_valid_i),
      .src_ready_o(src_ready_o),
      .src_i      (src_i),
      .start_i    (src_start),
      .take_i     (src_take),
      .bytes_o    (src_bytes),
      .avail_o    (src_avail),
      .exhausted_o(src_exhausted),
      .err_o      (src_err),
      .total_o    (src_total)
  );

  abz_inf_frame u_frame (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (src_start),
      .abort_i  (frame_abort),
      .framing_i(job_i.stream.cont ? FrameRaw : job_i.framing),
      .dict_i   (dict_q),
      .bits_i   (win_q[63:0]),
      .nbits_i  (nbits_q),
      .busy_o   (frame_busy),
      .wait_o   (frame_wait),
      .consume_o(frame_consume),
      .done_o   (frame_done),
      .err_o    (frame_err),
      .fdict_o  (frame_fdict),
      .dictid_o (frame_dictid)
  );

  abz_inf_hdr #(
      .ClLanes(ClLanes)
  ) u_hdr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (hdr_start),
      .abort_i    (hdr_abort),
      .fixed_i    (lens_fixed),
      .bits_i     (win_q),
      .nbits_i    (nbits_q),
      .exhausted_i(src_exhausted),
      .consume_o  (hdr_consume),
      .clear_o    (hdr_clear),
      .ll_known_o (hdr_ll_known),
      .done_o     (hdr_done),
      .stall_o    (hdr_stall),
      .err_o      (hdr_err),
      .nlen_o     (hdr_nlen),
      .ll_len_o   (ll_len_q),
      .d_len_o    (d_len_q),
      .ll_cnt_o   (ll_cnt_q),
      .d_cnt_o    (d_cnt_q)
  );

  // The fixed table has all 288 symbols, a dynamic one HLIT + 257
  assign tab_nsyms = fixed_tab_q ? 9'(NumLitLenFixed) : hdr_nlen;

  abz_inf_tab #(
      .FillLanes(TabLanes),
      .SortLanes(SortLanes)
  ) u_tab (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (tab_start),
      .nsyms_i     (tab_nsyms),
      .lens_i      (ll_len_q),
      .counts_i    (ll_cnt_q),
      .par_inj_i   (tab_par_inj_i),
      .done_o      (tab_done),
      .err_o       (tab_err),
      .rd_en_i     (tab_rd_en),
      .rd_addr_i   (tab_rd_addr),
      .rd_entry_o  (entry),
      .rd_par_err_o(entry_par_err)
  );

  abz_inf_dtab u_dtab (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (dtab_start),
      .lens_i      (d_len_q),
      .counts_i    (d_cnt_q),
      .done_o      (dtab_done),
      .err_o       (dtab_err),
      .window_i    (win_q[MaxDistOffset+MaxCodeBits-1:1]),
      .ok_o        (dist_ok),
      .step_o      (dist_step),
      .len_o       (dist_len),
      .rank_o      (dist_rank),
      .value_rank_i(match_rank_q),
      .value_bits_i(13'(match_bits_q >> match_skip_q)),
      .value_o     (match_dist)
  );

  // Refill the window while it has room for eight bytes
  always_comb begin
    src_take   = 1'b0;
    win_plus   = win_q;
    nbits_plus = nbits_q;
    if (state_q == DecDrain) begin
      src_take = 1'b1;
    end else if (state_q != DecIdle && nbits_q <= WinCntW'(RefillLimit)) begin
      src_take   = 1'b1;
      win_plus   = win_q | (WinBits'(src_bytes) << nbits_q);
      nbits_plus = nbits_q + WinCntW'({src_avail, 3'd0});
    end
  end

  assign can_emit = (32'(fifo_count) + 32'(tok_stage_valid_q)) < TokDepth;

  // Hold a job with a dictionary while the dictionary stream of the one before is still open
  assign take_ok  = can_emit && !(job_i.dict.len != '0 && dict_busy_i);

  // Bit helpers
  function automatic logic [31:0] bits_at(input logic [WinBits-1:0] win,
                                          input logic [ConsumeW-1:0] offset);
    return 32'(win >> offset);
  endfunction

  function automatic logic [PrimaryBits-1:0] primary_addr(input logic [PrimaryBits-1:0] bits);
    return PrimaryBits'(msb_first(MaxCodeBits'(bits), 4'(PrimaryBits)));
  endfunction

  // Main sequencer
  logic [        31:0] peek;
  logic [         2:0] pad;
  logic [         3:0] take_bytes;
  logic                step_ready;
  logic                first_whole;
  logic [ConsumeW-1:0] step_bits;
  logic [ConsumeW-1:0] shift;
  logic                primary_next;
  logic                sub_read;
  logic [TabAddrW-1:0] sub_addr;
  logic [         8:0] match_len;
  logic [         4:0] len_extra;
  logic [         4:0] dist_off;

  always_comb begin
    state_d       = state_q;
    err_d         = err_q;
    trunc_d       = trunc_q;
    bfinal_d      = bfinal_q;
    check_d       = check_q;
    isize_d       = isize_q;
    open_d        = open_q;
    rest_count_d  = rest_count_q;
    rest_bits_d   = rest_bits_q;
    consume       = '0;
    emit          = 1'b0;
    emit_tok      = '0;
    src_start     = 1'b0;
    job_ready_o   = 1'b0;
    stored_rem_d  = stored_rem_q;
    hdr_start     = 1'b0;
    lens_fixed    = 1'b0;
    tab_start     = 1'b0;
    dtab_start    = 1'b0;
    ll_started_d  = ll_started_q;
    fixed_tab_d   = fixed_tab_q;
    step_ready    = 1'b0;
    first_whole   = 1'b0;
    step_bits     = '0;
    shift         = '0;
    primary_next  = 1'b0;
    sub_read      = 1'b0;
    sub_addr      = '0;
    entry_valid_d = 1'b0;
    tab_par_evt_o = 1'b0;
    peek          = bits_at(win_q, '0);
    pad           = 3'd0 - phase_q;
    take_bytes    = '0;
    match_len     = '0;
    len_extra     = '0;
    dist_off      = '0;

    unique case (state_q)
      DecIdle: begin
        job_ready_o = take_ok;
        if (job_valid_i && take_ok) begin
          src_start     = 1'b1;
          emit          = 1'b1;
          emit_tok.kind = TokStart;
          emit_tok.data = start_word;
          err_d         = ErrNone;
          trunc_d       = 1'b0;
          bfinal_d      = 1'b0;
          check_d       = '0;
          isize_d       = '0;
          open_d        = 1'b0;
          rest_count_d  = '0;
          rest_bits_d   = '0;
          unique case (job_i.framing)
            FrameRaw: state_d = DecBlkHdr;
            FrameZlib, FrameGzip: state_d = DecFrame;
            default: begin
              err_d   = ErrDescField;
              state_d = DecDrain;
            end
          endcase
          // A cont job has no framing header and sends its history check first
          if (job_i.stream.cont && job_i.framing != FrameRsvd) state_d = DecDictId;
        end
      end

      DecFrame: begin
        consume = frame_consume;
        if (frame_done) begin
          if (frame_err != ErrNone) begin
            err_d   = frame_err;
            state_d = DecDrain;
          end else if (framing_q == FrameZlib && dict_q) begin
            state_d = DecDictId;
          end else begin
            state_d = DecBlkHdr;
          end
        end
      end

      // Tell the copier whether the dictionary is in force, and the checksum it must have
      DecDictId: begin
        if (can_emit) begin
          emit          = 1'b1;
          emit_tok.kind = TokDict;
          emit_tok.data = cont_q ? 64'({2'b11, hist_sum_q}) : 64'({frame_fdict, frame_dictid});
          state_d       = DecBlkHdr;
        end
      end

      // A more job reads a block header only with a whole byte in hand, because fewer bits at
      // the end of its input are the start of the next job's block
      DecBlkHdr: begin
        if (more_q && nbits_q < WinCntW'(8)) begin
          if (src_exhausted) begin
            open_d       = 1'b1;
            rest_count_d = nbits_q[2:0];
            rest_bits_d  = win_q[6:0];
            state_d      = DecDrain;
          end
        end else if (nbits_q >= WinCntW'(3)) begin
          consume  = 7'd3;
          bfinal_d = peek[0];
          unique case (peek[2:1])
            2'd0: state_d = DecStoredLen;
            2'd1: begin
              ll_started_d = 1'b1;
              if (!fixed_tab_q) begin
                lens_fixed  = 1'b1;
                dtab_start  = 1'b1;
                fixed_tab_d = 1'b1;
              end
              state_d = DecDynWait;
            end
            2'd2: begin
              hdr_start = 1'b1;
              state_d   = DecDynHdr;
            end
            default: begin
              err_d   = ErrBlockType;
              state_d = DecDrain;
            end
          endcase
        end
      end

      DecStoredLen: begin
        if (nbits_q >= WinCntW'(pad) + WinCntW'(32)) begin
          consume      = ConsumeW'(pad) + 7'd32;
          peek         = bits_at(win_q, ConsumeW'(pad));
          stored_rem_d = peek[15:0];
          if (peek[15:0] != ~peek[31:16]) begin
            err_d   = ErrStoredLen;
            state_d = DecDrain;
          end else if (peek[15:0] == '0) begin
            state_d = bfinal_q ? DecTrailer : DecBlkHdr;
          end else begin
            state_d = DecStored;
          end
        end
      end

      DecStored: begin
        take_bytes = (nbits_q >= WinCntW'(64)) ? 4'd8 : 4'(nbits_q >> 3);
        if (16'(take_bytes) > stored_rem_q) take_bytes = 4'(stored_rem_q);
        emit_tok.lit_bits = 4'd8;
        if (take_bytes != '0 && can_emit) begin
          consume       = ConsumeW'({take_bytes, 3'd0});
          emit          = 1'b1;
          emit_tok.kind = TokLits;
          emit_tok.nlit = take_bytes;
          emit_tok.data = win_q[63:0];
          stored_rem_d  = stored_rem_q - 16'(take_bytes);
          if (stored_rem_q == 16'(take_bytes)) state_d = bfinal_q ? DecTrailer : DecBlkHdr;
        end
      end

      DecDynHdr: begin
        consume = hdr_consume;
        // The cached fixed table no longer matches the lengths once they are cleared
        if (hdr_clear) fixed_tab_d = 1'b0;
        if (hdr_err != ErrNone) begin
          err_d   = hdr_err;
          state_d = DecDrain;
        end else if (hdr_done) begin
          dtab_start = 1'b1;
          state_d    = DecDynWait;
        end
        if (!ll_started_q && hdr_ll_known) begin
          tab_start    = 1'b1;
          ll_started_d = 1'b1;
          fixed_tab_d  = 1'b0;
        end
      end

      DecDynWait: begin
        // Start the literal/length table once the fixed lengths are in, as the table reads the
        // counts in its start cycle
        if (fixed_start_q) begin
          tab_start = 1'b1;
        end else if (!ll_started_q) begin
          // A header whose last write also ends the literal/length set starts the table in the
          // first cycle of the wait, as that write lands in the cycle of done
          tab_start    = 1'b1;
          ll_started_d = 1'b1;
          fixed_tab_d  = 1'b0;
        end else if (tab_done && dtab_done && !tab_start) begin
          if (ll_len_q[EobSym] == 4'd0) begin
            err_d   = ErrNoEob;
            state_d = DecDrain;
          end else if (tab_err != ErrNone) begin
            err_d   = tab_err;
            state_d = DecDrain;
          end else if (dtab_err != ErrNone) begin
            err_d   = dtab_err;
            state_d = DecDrain;
          end else begin
            state_d = DecDecode;
          end
        end
      end

      DecDecode: begin
        step_ready  = entry_valid_q && (nbits_q >= WinCntW'(MaxTokenBits) || src_exhausted);
        first_whole = entry.kind == EntLit2 && WinCntW'(entry.payload[19:16]) <= nbits_q;

        // Size and form the token of the entry
        unique case (entry.kind)
          EntLit1, EntLit2: begin
            step_bits         = ConsumeW'(entry.nbits);
            emit_tok.kind     = TokLits;
            emit_tok.nlit     = (entry.kind == EntLit2) ? 4'd2 : 4'd1;
            emit_tok.lit_bits = 4'(entry.nbits) - entry.payload[19:16];
            emit_tok.data     = 64'(entry.payload[15:0]);
          end
          EntLen: begin
            dist_off = entry.payload[16:12];
            len_extra = 5'(bits_at(win_q, ConsumeW'(entry.nbits))) &
                ((5'd1 << entry.payload[11:9]) - 5'd1);
            match_len = entry.payload[8:0] + 9'(len_extra);
            step_bits = dist_step[dist_off];
            emit_tok.kind = TokMatch;
            emit_tok.data = 64'(match_len);
          end
          EntSub:  step_bits = '0;
          default: step_bits = ConsumeW'(entry.nbits);
        endcase

        // Move the window and read the next entry from ready and room alone, because the checks
        // below come too late for the loop. Neither matters once the job has failed.
        primary_next = !entry_valid_q ||
                       (step_ready && can_emit && entry.kind inside {EntLit1, EntLit2, EntLen});
        if (step_ready && (can_emit || !(entry.kind inside {EntLit1, EntLit2, EntLen}))) begin
          shift = step_bits;
        end

        // Check the token
        if (entry_valid_q && entry_par_err) begin
          tab_par_evt_o = 1'b1;
          err_d         = ErrParity;
          state_d       = DecDrain;
        end else if (step_ready) begin
          consume = step_bits;
          if (src_exhausted && (WinCntW'(step_bits) > nbits_q ||
                                (entry.kind == EntSub && nbits_q <= WinCntW'(PrimaryBits)))) begin
            consume = '0;
            if (!first_whole || can_emit) begin
              err_d   = ErrTruncated;
              trunc_d = 1'b1;
              state_d = DecDrain;
            end
            // Send the first literal of a cut pair alone when its own code is complete. It
            // waits for room like any literal, and the window shift it takes does not matter
            // once the job has failed.
            if (first_whole && can_emit) begin
              emit          = 1'b1;
              emit_tok.nlit = 4'd1;
              consume       = ConsumeW'(entry.payload[19:16]);
            end
          end else if (entry.kind == EntSub) begin
            sub_read = 1'b1;
            sub_addr      = TabAddrW'(PrimaryEntries) + TabAddrW'(entry.payload[10:0]) +
                            TabAddrW'(msb_first(MaxCodeBits'(win_q[PrimaryBits+:MaxSubBits]),
                                                4'(entry.payload[13:11])));
          end else if (entry.kind == EntBad) begin
            err_d   = ErrLitLenSym;
            state_d = DecDrain;
          end else if (entry.kind inside {EntLit1, EntLit2, EntLen} && !can_emit) begin
            // Wait for room before taking an unused distance code, because the window moves
            // only with room. Consuming the token without the shift would leave stale bits
            // above the count.
            consume = '0;
          end else if (entry.kind == EntLen && !dist_ok[dist_off]) begin
            err_d   = ErrDistSym;
            state_d = DecDrain;
          end else if (entry.kind == EntEob) begin
            state_d = bfinal_q ? DecTrailer : DecBlkHdr;
          end else if (can_emit) begin
            emit = 1'b1;
          end
        end
      end

      DecTrailer: begin
        if (framing_q == FrameRaw) begin
          state_d = DecDrain;
        end else if (framing_q == FrameZlib) begin
          if (nbits_q >= WinCntW'(pad) + WinCntW'(32)) begin
            consume = ConsumeW'(pad) + 7'd32;
            peek    = bits_at(win_q, ConsumeW'(pad));
            check_d = {peek[7:0], peek[15:8], peek[23:16], peek[31:24]};
            state_d = DecDrain;
          end
        end else if (nbits_q >= WinCntW'(pad) + WinCntW'(64)) begin
          consume = ConsumeW'(pad) + 7'd64;
          check_d = bits_at(win_q, ConsumeW'(pad));
          isize_d = bits_at(win_q, ConsumeW'(pad) + 7'd32);
          state_d = DecDrain;
        end
      end

      DecDrain: begin
        if (src_exhausted && can_emit) begin
          emit = 1'b1;
          emit_tok.kind = TokEnd;
          emit_tok.data = open_q ? 64'({rest_bits_q, rest_count_q}) : {isize_q, check_q};
          emit_tok.nlit[EndOpenBit] = open_q;
          emit_tok.nlit[EndFinalBit] = ended_q;
          emit_tok.err  = (err_q == ErrNone || err_q == ErrTruncated) && src_err != ErrNone ?
                          src_err : err_q;
          state_d = DecIdle;
        end
      end

      default: state_d = DecIdle;
    endcase

    // Stop at the end of the source
    if (src_exhausted && state_q inside {DecBlkHdr, DecStoredLen, DecTrailer} &&
        consume == '0 && state_d == state_q) begin
      err_d   = (src_err != ErrNone) ? src_err : ErrTruncated;
      trunc_d = 1'b1;
      state_d = DecDrain;
    end
    if (src_exhausted && ((state_q == DecStored && nbits_q < WinCntW'(8)) ||
                          (state_q == DecFrame && frame_wait)) && state_d == state_q) begin
      err_d   = (src_err != ErrNone) ? src_err : ErrTruncated;
      trunc_d = 1'b1;
      state_d = DecDrain;
    end
    if (src_exhausted && state_q == DecDynHdr && hdr_stall) begin
      err_d   = (src_err != ErrNone) ? src_err : ErrTruncated;
      trunc_d = 1'b1;
      state_d = DecDrain;
    end

    // Consume from the refilled window
    if (state_q != DecDecode) shift = consume;
    win_d       = win_plus >> shift;
    nbits_d     = nbits_plus - WinCntW'(consume);

    // Next table read. The read enable does not wait for the checks, because a spare read of a
    // finished table is harmless.
    tab_rd_en   = (state_q == DecDecode) || (state_q == DecDynWait && tab_done);
    tab_rd_addr = tab_rd_addr_q;
    if (state_q != DecDecode || primary_next) begin
      tab_rd_addr   = TabAddrW'(primary_addr(win_d[PrimaryBits-1:0]));
      entry_valid_d = (nbits_d >= WinCntW'(PrimaryBits)) || src_exhausted;
    end else if (sub_read) begin
      tab_rd_addr   = sub_addr;
      entry_valid_d = (nbits_q >= WinCntW'(MaxCodeBits)) || src_exhausted;
    end else begin
      entry_valid_d = entry_valid_q;
    end
    if (state_q == DecDecode && state_d != DecDecode) entry_valid_d = 1'b0;
    if (tab_start) entry_valid_d = 1'b0;
  end

  // Sequencer state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= DecIdle;
      framing_q         <= FrameRaw;
      dict_q            <= 1'b0;
      err_q             <= ErrNone;
      trunc_q           <= 1'b0;
      bfinal_q          <= 1'b0;
      check_q           <= '0;
      isize_q           <= '0;
      cont_q            <= 1'b0;
      more_q            <= 1'b0;
      hist_sum_q        <= '0;
      open_q            <= 1'b0;
      ended_q           <= 1'b0;
      rest_count_q      <= '0;
      rest_bits_q       <= '0;
      win_q             <= '0;
      nbits_q           <= '0;
      phase_q           <= '0;
      bitpos_q          <= '0;
      consume_q         <= '0;
      tok_stage_valid_q <= 1'b0;
      tok_stage_q       <= '0;
      match_rank_q      <= '0;
      match_skip_q      <= '0;
      match_bits_q      <= '0;
      stored_rem_q      <= '0;
      tab_rd_addr_q     <= '0;
      entry_valid_q     <= 1'b0;
      ll_started_q      <= 1'b0;
      fixed_tab_q       <= 1'b0;
      fixed_start_q     <= 1'b0;
    end else begin
      state_q      <= state_d;
      err_q        <= err_d;
      trunc_q      <= trunc_d;
      bfinal_q     <= bfinal_d;
      check_q      <= check_d;
      isize_q      <= isize_d;
      open_q       <= open_d;
      rest_count_q <= rest_count_d;
      rest_bits_q  <= rest_bits_d;
      if (state_d == DecTrailer) ended_q <= 1'b1;
      win_q             <= win_d;
      nbits_q           <= nbits_d;
      phase_q           <= phase_q + consume[2:0];
      bitpos_q          <= bitpos_q + PosW'(consume_q);
      consume_q         <= consume;
      stored_rem_q      <= stored_rem_d;
      tab_rd_addr_q     <= tab_rd_addr;
      entry_valid_q     <= entry_valid_d;
      ll_started_q      <= ll_started_d;
      fixed_tab_q       <= fixed_tab_d;
      fixed_start_q     <= lens_fixed;

      // Token stage; its position and distance are known one cycle later
      tok_stage_valid_q <= emit;
      if (emit) tok_stage_q <= emit_tok;
      if (emit && emit_tok.kind == TokMatch) begin
        match_rank_q <= dist_rank[dist_off];
        match_skip_q <= 6'(dist_off) + 6'(dist_len[dist_off]);
        match_bits_q <= win_q[MaxTokenBits-1:0];
      end

      // Start a cont job with the bits the job before left, which end on a byte boundary.
      // The bit position starts below zero by their count, so that it counts source bits.
      if (state_q == DecIdle && state_d != DecIdle) begin
        framing_q  <= job_i.framing;
        dict_q     <= job_i.dict.len != '0;
        cont_q     <= job_i.stream.cont;
        more_q     <= job_i.stream.more;
        hist_sum_q <= job_i.stream.hist_adler32;
        ended_q    <= 1'b0;
        win_q      <= WinBits'(lead_bits);
        nbits_q    <= WinCntW'(lead_count);
        phase_q    <= 3'd0 - lead_count;
        bitpos_q   <= PosW'(0) - PosW'(lead_count);
        consume_q  <= '0;
      end
      if (hdr_clear) ll_started_q <= 1'b0;

      // Drop the cached fixed table after a parity error, because every entry of a build that
      // took the fault is wrong and a later fixed block would use it again
      if (err_q == ErrParity) fixed_tab_q <= 1'b0;
    end
  end

  // Start token
  assign start_word = 64'({
    job_i.stream.save, job_i.dict.len, job_i.framing, job_i.tag, job_i.dst_len
  });

  // Leftover bits of a cont job, clean above their count
  assign lead_count = job_i.stream.cont ? job_i.stream.bit_count : 3'd0;
  assign lead_bits = job_i.stream.bits & ~(7'h7f << lead_count);

  // Token FIFO
  token_t push_tok;

  always_comb begin
    push_tok          = tok_stage_q;
    push_tok.pos_bits = bitpos_q + PosW'(consume_q);
    if (tok_stage_q.kind == TokMatch) push_tok.data[31:16] = match_dist;
    if (tok_stage_q.kind == TokEnd && (trunc_q || open_q)) push_tok.pos_bits = {src_total, 3'd0};
  end

  // Flops, as abz_fifo_ram would keep three head tokens in flops and six in RAM, more than eight
  abz_fifo #(
      .T    (token_t),
      .Depth(TokDepth)
  ) u_tok_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (tok_stage_valid_q),
      .in_ready_o (fifo_ready),
      .in_data_i  (push_tok),
      .out_valid_o(tok_valid_o),
      .out_ready_i(tok_ready_i),
      .out_data_o (tok_o),
      .count_o    (fifo_count)
  );

  // Leave the header parsers when the source ends inside a header. Both are formed from the exits
  // of their own state rather than from state_d, to keep the consume of the other states off
  // their paths.
  assign frame_abort = (state_q == DecFrame) && !frame_done && src_exhausted && frame_wait;
  assign hdr_abort = (state_q == DecDynHdr) &&
      (hdr_err != ErrNone || hdr_done || (src_exhausted && hdr_stall));

  assign idle_o = state_q == DecIdle;

  // Checks
  `ABZ_ASSERT_HANDSHAKE(DecJobHold_A, job_valid_i, job_ready_o, job_i)
  `ABZ_ASSERT(DecDictIdZlib_A,
              state_q == DecDictId |-> cont_q || (framing_q == FrameZlib && dict_q))
  `ABZ_ASSERT(DecOpenOnlyMore_A, open_q |-> more_q && err_q == ErrNone)
  `ABZ_ASSERT(DecOpenRest_A, open_q |-> (rest_bits_q >> rest_count_q) == '0)
  `ABZ_ASSERT_HANDSHAKE(DecTokHold_A, tok_valid_o, tok_ready_i, tok_o)
  `ABZ_ASSERT(DecTokFifoRoom_A, tok_stage_valid_q |-> fifo_ready)
  `ABZ_ASSERT(DecWindowBound_A, nbits_q <= WinCntW'(WinBits))
  `ABZ_ASSERT(DecConsumeFits_A, consume != '0 |-> WinCntW'(consume) <= nbits_plus)
  `ABZ_ASSERT(
      DecShiftAgrees_A,
      state_q == DecDecode && state_d inside {DecDecode, DecBlkHdr, DecTrailer} |-> shift == consume)
  `ABZ_ASSERT(DecWindowClean_A, (win_q >> nbits_q) == '0)
  `ABZ_ASSERT(DecPairFirst_A,
              state_q == DecDecode && entry_valid_q && !entry_par_err && entry.kind == EntLit2 |->
              entry.payload[19:16] != '0 && 5'(entry.payload[19:16]) < entry.nbits)
  `ABZ_ASSERT(DecFrameInStep_A, (state_q == DecFrame) == frame_busy)
  `ABZ_ASSERT(DecFixedStartWaits_A, fixed_start_q |-> state_q == DecDynWait && !lens_fixed)
  `ABZ_ASSERT(DecFrameAbortExits_A,
              frame_abort == (state_q == DecFrame && state_d != DecFrame && !frame_done))
  `ABZ_ASSERT(DecHdrAbortExits_A, hdr_abort == (state_q == DecDynHdr && state_d != DecDynHdr))
  `ABZ_ASSERT(DecTabCountHeld_A,
              ll_started_q && !tab_start && state_q inside {DecDynHdr, DecDynWait, DecDecode} |->
              $stable(tab_nsyms))
  `ABZ_ASSERT_KNOWN(DecStateKnown_A, state_q)

`ifndef SYNTHESIS
  logic block_seen_q;

  // Note whether the job has read a block header
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_seen_q <= 1'b0;
    end else if (state_q == DecIdle) begin
      block_seen_q <= 1'b0;
    end else if (state_q == DecBlkHdr && consume != '0) begin
      block_seen_q <= 1'b1;
    end
  end

  // Ends of a more job, and a cont job that starts with leftover bits
  `ABZ_COVER(DecOpenLeftover_C, state_q == DecBlkHdr && open_d && !open_q && rest_count_d != '0)
  `ABZ_COVER(DecOpenOnByte_C,
             state_q == DecBlkHdr && open_d && !open_q && rest_count_d == '0 && block_seen_q)
  `ABZ_COVER(DecOpenAfterHeader_C, state_q == DecBlkHdr && open_d && !open_q && !block_seen_q)
  `ABZ_COVER(DecMoreEnded_C, more_q && state_q != DecTrailer && state_d == DecTrailer)
  `ABZ_COVER(DecMoreTruncated_C, more_q && !trunc_q && trunc_d && err_d == ErrTruncated)
  `ABZ_COVER(DecContLeadBits_C,
             state_q == DecIdle && state_d != DecIdle && job_i.stream.cont && lead_count != '0)
`endif

endmodule
