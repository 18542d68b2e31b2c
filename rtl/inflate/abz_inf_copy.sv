// History copier

`include "abz_assert.svh"

module abz_inf_copy
  import abz_pkg::*;
  import abz_inflate_pkg::*;
#(
    parameter int unsigned HistBytes = HistoryBytes
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     tok_valid_i,
    output logic     tok_ready_o,
    input  token_t   tok_i,
    input  logic     dict_valid_i,
    output logic     dict_ready_o,
    input  beat_t    dict_i,
    output logic     chunk_valid_o,
    input  logic     chunk_ready_i,
    output chunk_t   chunk_o,
    input  ecc_inj_t hist_ecc_inj_i,
    output ecc_evt_t hist_ecc_evt_o,
    input  logic     drained_i,
    input  addr_t    ctx_addr_i,
    output logic     ctx_req_valid_o,
    input  logic     ctx_req_ready_i,
    output ctx_req_t ctx_req_o,
    output logic     ctx_valid_o,
    input  logic     ctx_ready_i,
    output beat_t    ctx_o
);

  `ABZ_ASSERT_RESET_SEEN
  localparam int unsigned HistAddrW = $clog2(HistBytes);
  localparam int unsigned HistWords = HistBytes / 8;
  localparam int unsigned HistBankWords = HistWords / 2;
  localparam int unsigned WordAddrW = $clog2(HistWords);
  localparam int unsigned RowW = $clog2(HistBankWords);
  localparam int unsigned AvailW = 17;
  localparam int unsigned WordLaneW = $clog2(BeatBytes / 8);
  localparam int unsigned SumSettle = 3;

  // A window below the format's 32 KiB rejects the distances it cannot hold
  localparam bit ShortWindow = HistBytes < MaxDist;

  // Work item between the generator and the writer
  typedef struct packed {
    logic                 job_end;
    logic                 open;
    logic                 ended;
    logic                 dict;
    logic                 copy;
    logic                 from_hist;
    logic [3:0]           nbytes;
    logic [63:0]          lits;
    logic [7:0][4:0]      back;
    logic [HistAddrW-1:0] src_addr;
    logic [HistAddrW-1:0] dst_addr;
    err_e                 err;
    logic [PosW-1:0]      pos_bits;
    logic [31:0]          check;
    logic [31:0]          isize;
  } item_t;

  // Generator state
  len_t                                 dst_len_q;
  tag_t                                 tag_q;
  framing_e                             framing_q;
  len_t                                 pos_q;
  logic     [            8:0]           done_q;
  logic                                 drop_a_q;
  logic     [  HistAddrW-1:0]           hist_q;
  logic     [     AvailW-1:0]           avail_q;
  logic     [     AvailW-1:0]           avail_next;

  // Dictionary preload
  logic     [   DictLenW-1:0]           dict_len_q;
  logic                                 pre_q;
  logic     [  WordLaneW-1:0]           lane_q;
  logic                                 lane_end;
  logic                                 discard;
  err_e                                 dict_err_q;
  logic     [            1:0]           settle_q;
  logic     [           31:0]           dict_sum;
  logic     [           31:0]           dict_sum_q;

  // History save
  logic                                 save_q;
  logic                                 saved_q;
  logic                                 save_start;
  logic                                 save_busy;
  logic                                 save_done;
  logic                                 save_hold;
  logic     [   DictLenW-1:0]           save_len;
  logic     [   DictLenW-1:0]           saved_len_q;
  logic     [           31:0]           save_sum;
  logic     [           31:0]           saved_sum_q;
  logic                                 save_uncorr;
  logic                                 save_rd;
  logic     [       RowW-1:0]           save_row;
  ecc_evt_t                             save_evt;
  item_t                                item;
  logic                                 item_valid;
  logic                                 pop;
  logic                                 advance;

  // Writer state
  logic                                 b_valid_q;
  item_t                                b_q;
  logic                                 b_fire;
  logic                                 b_drop_q;
  err_e                                 b_err_q;
  logic     [       PosW-1:0]           b_err_pos_q;
  logic                                 b_quiet;
  // Flops, as the bypass shifts in up to eight bytes and reads eight bytes in every cycle
  logic     [RecentBytes-1:0][     7:0] recent_q;
  logic     [           63:0]           asm_q;
  logic     [          127:0]           asm_merged;

  // History banks, even and odd words
  logic     [            1:0]           hist_wr;
  logic     [  WordAddrW-1:0]           wr_word;
  logic     [           63:0]           wr_data;
  logic     [            1:0]           hist_wr_q;
  logic     [  WordAddrW-1:0]           wr_word_q;
  logic     [           63:0]           wr_data_q;
  ecc_inj_t                             wr_inj_q;
  logic                                 rd_hist;
  logic     [            1:0][RowW-1:0] rd_row;
  logic     [            1:0][    63:0] rd_data;
  logic     [            1:0]           rd_corrected;
  logic     [            1:0]           rd_uncorrectable;
  ecc_inj_t                             inj_pending_q;
  logic     [  WordAddrW-1:0]           rd_word;

  // Back distance of each output byte, replicating patterns shorter than 8
  function automatic logic [7:0][4:0] back_of(input logic [DistW-1:0] distance);
    logic [7:0][4:0] back;
    for (int unsigned i = 0; i < 8; i++) begin
      logic [3:0] m;
      m = 4'(i);
      if (distance < DistW'(8)) begin
        for (int unsigned k = 0; k < 8; k++) begin
          if (m >= 4'(distance)) m = m - 4'(distance);
        end
      end
      back[i] = 5'(distance) - 5'(m);
    end
    return back;
  endfunction

  // Generator: one item of up to 8 bytes per cycle
  always_comb begin
    logic [ DistW-1:0] distance;
    logic [       8:0] mlen;
    logic [       8:0] left;
    logic [       3:0] n;
    len_t              room;
    logic [BeatCntW:0] rest;
    logic [       3:0] later_lits;
    logic [       6:0] tail_bits;

    item          = '0;
    item_valid    = 1'b0;
    pop           = 1'b0;
    distance      = tok_i.data[31:16];
    mlen          = tok_i.data[8:0];
    left          = mlen - done_q;
    room          = dst_len_q - pos_q;
    n             = '0;
    later_lits    = '0;
    tail_bits     = '0;

    rest          = (BeatCntW + 1)'(dict_i.nbytes) - (BeatCntW + 1)'({lane_q, 3'd0});

    item.dst_addr = hist_q;
    item.pos_bits = tok_i.pos_bits;
    dict_ready_o  = 1'b0;
    lane_end      = 1'b0;
    discard       = 1'b0;

    // Preload eight dictionary bytes a cycle, or drop whole beats once the job has ended
    if (pre_q) begin
      lane_end = rest <= (BeatCntW + 1)'(8);
      discard  = tok_valid_i && tok_i.kind == TokEnd;
      if (discard) begin
        dict_ready_o = dict_valid_i;
      end else if (dict_valid_i) begin
        item_valid   = 1'b1;
        item.dict    = 1'b1;
        item.lits    = dict_i.data[64*lane_q+:64];
        n            = lane_end ? 4'(rest) : 4'd8;
        dict_ready_o = advance && lane_end;
      end
    end else if (tok_valid_i) begin
      unique case (tok_i.kind)
        TokStart: begin
          pop = 1'b1;
        end
        TokLits: begin
          pop = 1'b1;
          if (!drop_a_q) begin
            n          = tok_i.nlit;
            item_valid = 1'b1;
            item.lits  = tok_i.data;
            if (len_t'(n) > room) begin
              n             = 4'(room);
              item.err      = ErrDstOverflow;
              // End the count with the literal that does not fit, not with the whole run
              later_lits    = tok_i.nlit - 4'(room) - 4'd1;
              tail_bits     = 7'(later_lits) * 7'(tok_i.lit_bits);
              item.pos_bits = tok_i.pos_bits - PosW'(tail_bits);
            end
          end
        end
        TokMatch: begin
          if (drop_a_q) begin
            pop = 1'b1;
          end else if (AvailW'(distance) > avail_q ||
                       (ShortWindow && len_t'(distance) > len_t'(HistBytes))) begin
            pop        = 1'b1;
            item_valid = 1'b1;
            item.err   = ErrDistTooFar;
          end else begin
            n              = (left > 9'd8) ? 4'd8 : 4'(left);
            pop            = (left <= 9'd8);
            item_valid     = 1'b1;
            item.copy      = 1'b1;
            item.from_hist = (distance > DistW'(RecentBytes));
            item.back      = back_of(distance);
            item.src_addr  = hist_q - HistAddrW'(distance);
            if (len_t'(n) > room) begin
              n        = 4'(room);
              pop      = 1'b1;
              item.err = ErrDstOverflow;
            end
          end
        end
        // A dictionary in force must be the one the stream names, and the history of a cont
        // job the one its context describes
        TokDict: begin
          if (drop_a_q || !tok_i.data[DictFdictBit]) begin
            pop = 1'b1;
          end else if (settle_q == '0) begin
            pop = 1'b1;
            if (tok_i.data[31:0] != dict_sum_q) begin
              item_valid = 1'b1;
              item.err   = tok_i.data[DictCtxBit] ? ErrCtx : ErrZlibDict;
            end
          end
        end
        default: begin
          pop          = 1'b1;
          item_valid   = 1'b1;
          item.job_end = 1'b1;
          item.err     = (dict_err_q != ErrNone) ? dict_err_q : tok_i.err;
          item.check   = tok_i.data[31:0];
          item.isize   = tok_i.data[63:32];
          item.open    = tok_i.nlit[EndOpenBit];
          item.ended   = tok_i.nlit[EndFinalBit];
        end
      endcase
    end
    item.nbytes = n;
  end

  assign advance     = !b_valid_q || b_fire;
  assign tok_ready_o = advance && pop;

  // Count history up to twice the window, which is all a distance can ask for
  assign avail_next  = avail_q[AvailW-1] ? avail_q : avail_q + AvailW'(item.nbytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dst_len_q  <= '0;
      tag_q      <= '0;
      framing_q  <= FrameRaw;
      pos_q      <= '0;
      done_q     <= '0;
      drop_a_q   <= 1'b0;
      hist_q     <= '0;
      avail_q    <= '0;
      dict_len_q <= '0;
      pre_q      <= 1'b0;
      lane_q     <= '0;
      dict_err_q <= ErrNone;
      save_q     <= 1'b0;
    end else if (pre_q) begin
      if (advance && item_valid) begin
        hist_q  <= hist_q + HistAddrW'(item.nbytes);
        avail_q <= avail_next;
        lane_q  <= lane_q + WordLaneW'(1);
      end
      if (dict_valid_i && dict_ready_o) begin
        lane_q <= '0;
        if (dict_i.last) begin
          pre_q <= 1'b0;
          if (dict_i.err != ErrNone) begin
            dict_err_q <= ErrDictRead;
            drop_a_q   <= 1'b1;
          end
        end
      end
    end else if (advance && tok_valid_i) begin
      unique case (tok_i.kind)
        TokStart: begin
          dst_len_q  <= tok_i.data[31:0];
          tag_q      <= tok_i.data[35:32];
          framing_q  <= framing_e'(tok_i.data[37:36]);
          dict_len_q <= tok_i.data[38+:DictLenW];
          pre_q      <= tok_i.data[38+:DictLenW] != '0;
          save_q     <= tok_i.data[StartSaveBit];
          lane_q     <= '0;
          dict_err_q <= ErrNone;
          pos_q      <= '0;
          hist_q     <= '0;
          avail_q    <= '0;
          done_q     <= '0;
          drop_a_q   <= 1'b0;
        end
        TokEnd: begin
          drop_a_q <= 1'b0;
          done_q   <= '0;
        end
        // Decode a zlib stream without FDICT on an empty history
        TokDict: begin
          if (!drop_a_q && !tok_i.data[32]) avail_q <= '0;
          if (item_valid) drop_a_q <= 1'b1;
        end
        default: begin
          if (item_valid) begin
            pos_q   <= pos_q + len_t'(item.nbytes);
            hist_q  <= hist_q + HistAddrW'(item.nbytes);
            avail_q <= avail_next;
            if (item.err != ErrNone) drop_a_q <= 1'b1;
          end
          done_q <= pop ? 9'd0 : done_q + 9'(item.nbytes);
        end
      endcase
    end
  end

  // Wait for the last dictionary word to settle in its checksum. The checksum is registered
  // once more, because its final reduction and the DICTID compare do not fit in one cycle with
  // the generator.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q   <= '0;
      dict_sum_q <= '0;
    end else begin
      dict_sum_q <= dict_sum;
      if ((pre_q && dict_valid_i && dict_ready_o && dict_i.last) ||
          (tok_valid_i && tok_ready_o && tok_i.kind == TokStart)) begin
        settle_q <= 2'(SumSettle);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 2'd1;
      end
    end
  end

  abz_adler32 u_dict_sum (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (tok_valid_i && tok_ready_o && tok_i.kind == TokStart),
      .seed_i   (32'd1),
      .valid_i  (b_fire && b_q.dict && b_q.nbytes != '0),
      .data_i   (b_q.lits),
      .nbytes_i (b_q.nbytes),
      .adler32_o(dict_sum)
  );

  // Writer stage
  logic     [ 3:0]      emit_n;
  logic     [63:0]      emit_data;
  logic                 ecc_fail;
  logic                 needs_out;
  logic     [15:0][7:0] hist_bytes;

  // Output stage
  chunk_t               chunk;
  logic                 out_push;
  logic                 out_room;
  ecc_evt_t             hist_ecc_evt_d;
  ecc_evt_t             hist_ecc_evt_q;

  always_comb begin
    logic odd;
    logic hi_used;
    odd = b_q.src_addr[3];
    hi_used = (4'(b_q.src_addr[2:0]) + b_q.nbytes) > 4'd8;

    // Sixteen bytes from the two banks, low word first
    hist_bytes = odd ? {rd_data[0], rd_data[1]} : {rd_data[1], rd_data[0]};
    ecc_fail   = b_q.copy && b_q.from_hist && b_q.nbytes != '0 &&
                 (rd_uncorrectable[odd] || (hi_used && rd_uncorrectable[!odd]));

    emit_data = b_q.lits;
    if (b_q.copy) begin
      for (int unsigned i = 0; i < 8; i++) begin
        emit_data[8*i+:8] = b_q.from_hist ? hist_bytes[4'(b_q.src_addr[2:0])+4'(i)]
                                          : recent_q[b_q.back[i]-5'd1];
      end
    end
    for (int unsigned i = 0; i < 8; i++) begin
      if (4'(i) >= b_q.nbytes) emit_data[8*i+:8] = 8'd0;
    end

    emit_n    = (b_drop_q || ecc_fail) ? 4'd0 : b_q.nbytes;
    needs_out = b_q.job_end || (emit_n != '0 && !b_q.dict);
  end

  // The writer waits only on the full flag of the output stage, never on chunk_ready_i. An item
  // that fails ECC waits as well, so that neither the downstream ready nor the SECDED result
  // reaches tok_ready_o or the history read address. Dictionary bytes go to the history alone.
  // The end of a job that saves its history waits for the save.
  assign b_quiet = !b_q.job_end && (b_drop_q || b_q.nbytes == '0 || b_q.dict);
  assign b_fire = b_valid_q && (out_room || b_quiet) && !save_hold;
  assign out_push = b_fire && needs_out;

  assign chunk.data = emit_data;
  assign chunk.nbytes = b_q.job_end ? 4'd0 : emit_n;
  assign chunk.last = b_q.job_end;
  assign chunk.err = (b_err_q != ErrNone) ? b_err_q :
                     (b_q.job_end && b_q.err == ErrNone && save_q && save_uncorr) ? ErrEccUncorr :
                     b_q.err;
  assign chunk.consumed = len_t'(((b_err_q != ErrNone) ? b_err_pos_q : b_q.pos_bits) +
                                 PosW'(7) >> 3);
  assign chunk.check = b_q.check;
  assign chunk.isize = b_q.isize;
  assign chunk.framing = framing_q;
  assign chunk.tag = tag_q;
  assign chunk.open = b_q.open;
  assign chunk.ended = b_q.ended;
  assign chunk.bit_count = b_q.open ? b_q.check[2:0] : 3'd0;
  assign chunk.bits = b_q.open ? b_q.check[9:3] : 7'd0;
  assign chunk.hist_len = save_q ? saved_len_q : '0;
  assign chunk.hist_adler32 = save_q ? saved_sum_q : 32'd1;

  // Save the history once its last write has landed and the jobs before have completed, so
  // that the context address in front is this job's. A failed job saves nothing.
  assign save_hold = b_q.job_end && save_q && !saved_q;
  assign save_start = b_valid_q && save_hold && !save_busy && drained_i && !chunk_valid_o &&
                      hist_wr_q == '0;
  assign save_len = (b_err_q != ErrNone || b_q.err != ErrNone) ? '0 :
                    avail_q >= AvailW'(HistBytes) ? DictLenW'(HistBytes) : DictLenW'(avail_q);

  abz_inf_save #(
      .HistBytes(HistBytes)
  ) u_save (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (save_start),
      .end_i             (b_q.dst_addr),
      .len_i             (save_len),
      .tail_i            (asm_q),
      .tag_i             (tag_q),
      .addr_i            (ctx_addr_i),
      .busy_o            (save_busy),
      .done_o            (save_done),
      .adler32_o         (save_sum),
      .uncorrectable_o   (save_uncorr),
      .rd_active_o       (save_rd),
      .rd_row_o          (save_row),
      .rd_data_i         (rd_data),
      .rd_corrected_i    (rd_corrected),
      .rd_uncorrectable_i(rd_uncorrectable),
      .ecc_evt_o         (save_evt),
      .ctx_req_valid_o   (ctx_req_valid_o),
      .ctx_req_ready_i   (ctx_req_ready_i),
      .ctx_req_o         (ctx_req_o),
      .ctx_valid_o       (ctx_valid_o),
      .ctx_ready_i       (ctx_ready_i),
      .ctx_o             (ctx_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saved_q     <= 1'b0;
      saved_len_q <= '0;
      saved_sum_q <= 32'd1;
    end else begin
      if (save_start) saved_len_q <= save_len;
      if (save_done) begin
        saved_q     <= 1'b1;
        saved_sum_q <= save_sum;
      end
      if (b_fire && b_q.job_end) saved_q <= 1'b0;
    end
  end

  // Register the chunk after the SECDED correction
  abz_skid #(
      .T(chunk_t)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (out_room),
      .in_data_i  (chunk),
      .out_valid_o(chunk_valid_o),
      .out_ready_i(chunk_ready_i),
      .out_data_o (chunk_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q   <= 1'b0;
      b_q         <= '0;
      b_drop_q    <= 1'b0;
      b_err_q     <= ErrNone;
      b_err_pos_q <= '0;
      recent_q    <= '0;
      asm_q       <= '0;
    end else begin
      if (advance) begin
        b_valid_q <= item_valid;
        if (item_valid) b_q <= item;
      end

      if (b_fire) begin
        if (b_q.job_end) begin
          b_drop_q    <= 1'b0;
          b_err_q     <= ErrNone;
          b_err_pos_q <= '0;
          asm_q       <= '0;
        end else begin
          if (!b_drop_q && (ecc_fail || b_q.err != ErrNone)) begin
            b_drop_q    <= 1'b1;
            b_err_q     <= ecc_fail ? ErrEccUncorr : b_q.err;
            b_err_pos_q <= b_q.pos_bits;
          end
          if (emit_n != '0) begin
            asm_q <= ((4'(b_q.dst_addr[2:0]) + emit_n) >= 4'd8) ? asm_merged[127:64]
                                                               : asm_merged[63:0];
            for (int unsigned k = 0; k < RecentBytes; k++) begin
              if (k < 8) begin
                recent_q[k] <= (4'(k) < emit_n) ? emit_data[8*(emit_n-4'(k)-4'd1)+:8]
                                                : recent_q[5'(k)-5'(emit_n)];
              end else begin
                recent_q[k] <= recent_q[5'(k)-5'(emit_n)];
              end
            end
          end
        end
      end
    end
  end

  // History write of each completed word
  assign asm_merged = {64'd0, asm_q} | ({64'd0, emit_data} << {b_q.dst_addr[2:0], 3'd0});

  always_comb begin
    wr_data = asm_merged[63:0];
    wr_word = b_q.dst_addr[HistAddrW-1:3];
    hist_wr = '0;
    if (b_fire && !b_q.job_end && emit_n != '0 && (4'(b_q.dst_addr[2:0]) + emit_n) >= 4'd8) begin
      hist_wr[wr_word[0]] = 1'b1;
    end
  end

  // Write each completed word a cycle later, so that the SECDED decode of a copy and the
  // encode of its write-back fall in different cycles. The bytes still in flight stay within
  // the 32 recent bytes, which serve every distance up to RecentBytes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_wr_q <= '0;
      wr_word_q <= '0;
      wr_data_q <= '0;
      wr_inj_q  <= '0;
    end else begin
      hist_wr_q <= hist_wr;
      if (hist_wr != '0) begin
        wr_word_q <= wr_word;
        wr_data_q <= wr_data;
        wr_inj_q  <= inj_pending_q | hist_ecc_inj_i;
      end
    end
  end

  // Read the two words under the source of the item entering the writer
  always_comb begin
    logic take;
    take      = advance && item_valid;
    rd_word   = take ? item.src_addr[HistAddrW-1:3] : b_q.src_addr[HistAddrW-1:3];
    rd_hist   = take ? item.copy && item.from_hist : b_valid_q && b_q.copy && b_q.from_hist;
    // The word after an odd word sits one row further down the even bank
    rd_row[0] = rd_word[WordAddrW-1:1] + RowW'(rd_word[0]);
    rd_row[1] = rd_word[WordAddrW-1:1];
    if (save_rd) begin
      rd_row[0] = save_row;
      rd_row[1] = save_row;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_pending_q <= '0;
    end else if (hist_wr != '0) begin
      inj_pending_q <= hist_ecc_inj_i;
    end else if (hist_ecc_inj_i != '0) begin
      inj_pending_q <= hist_ecc_inj_i;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : gen_hist
    abz_ram_1r1w_ecc #(
        .DataW(64),
        .Depth(HistBankWords)
    ) u_ram (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .wr_en_i           (hist_wr_q[b]),
        .wr_addr_i         (wr_word_q[WordAddrW-1:1]),
        .wr_data_i         (wr_data_q),
        .inj_i             (hist_wr_q[b] ? wr_inj_q : '0),
        .rd_en_i           (1'b1),
        .rd_addr_i         (rd_row[b]),
        .rd_data_o         (rd_data[b]),
        .rd_corrected_o    (rd_corrected[b]),
        .rd_uncorrectable_o(rd_uncorrectable[b])
    );
  end

  // Count ECC results only for words the item uses
  always_comb begin
    logic odd;
    logic hi_used;
    odd            = b_q.src_addr[3];
    hi_used        = (4'(b_q.src_addr[2:0]) + b_q.nbytes) > 4'd8;
    hist_ecc_evt_d = '0;
    if (b_fire && b_q.copy && b_q.from_hist && !b_drop_q && b_q.nbytes != '0) begin
      hist_ecc_evt_d.corrected     = rd_corrected[odd] || (hi_used && rd_corrected[!odd]);
      hist_ecc_evt_d.uncorrectable = ecc_fail;
    end
  end

  // Register the ECC events, which reach the counters one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_ecc_evt_q <= '0;
    end else begin
      hist_ecc_evt_q <= hist_ecc_evt_d | save_evt;
    end
  end

  assign hist_ecc_evt_o = hist_ecc_evt_q;

  // Checks
  `ABZ_ASSERT_HANDSHAKE(CopyTokHold_A, tok_valid_i, tok_ready_o, tok_i)
  `ABZ_ASSERT_HANDSHAKE(CopyChunkHold_A, chunk_valid_o, chunk_ready_i, chunk_o)
  `ABZ_ASSERT(CopyWithinJob_A, b_valid_q && b_q.copy && !b_drop_q |-> b_q.nbytes <= 4'd8)
  `ABZ_ASSERT(
      CopyNoOverflow_A,
      item_valid && !item.dict && !item.job_end |-> pos_q + len_t'(item.nbytes) <= dst_len_q)
  `ABZ_ASSERT(CopyDistChecked_A,
              item_valid && item.copy |-> len_t'(tok_i.data[31:16]) <= pos_q + len_t'(dict_len_q))
  `ABZ_ASSERT(CopyHistPointer_A,
              item_valid && !pre_q && !item.job_end |->
                  item.dst_addr == HistAddrW'(pos_q + len_t'(dict_len_q)))
  `ABZ_ASSERT(CopyPreloadRate_A, b_valid_q && b_q.dict |-> b_fire)
  `ABZ_ASSERT(CopyDictInJob_A, pre_q |-> !tok_ready_o)
  `ABZ_ASSERT(CopyDictOnlyInPreload_A, dict_ready_o |-> pre_q)
  `ABZ_ASSERT_HANDSHAKE(CopyDictHold_A, dict_valid_i, dict_ready_o, dict_i)
  `ABZ_COVER(DictDiscarded_C, pre_q && discard && dict_valid_i)
  `ABZ_COVER(
      ContHistoryBad_C,
      !pre_q && tok_valid_i && tok_i.kind == TokDict && !drop_a_q && tok_i.data[DictFdictBit] && settle_q == '0 && tok_i.data[DictCtxBit] && tok_i.data[31:0] != dict_sum_q)
  `ABZ_COVER(SaveHoldsNextJob_C, b_valid_q && save_hold && tok_valid_i)
  `ABZ_COVER(SaveFailedJob_C, save_start && (b_err_q != ErrNone || b_q.err != ErrNone))
  `ABZ_ASSERT(CopyAsmClean_A,
              (asm_q >> {b_q.dst_addr[2:0], 3'd0}) == '0 || !b_valid_q || b_q.job_end || b_drop_q)
  `ABZ_ASSERT(CopyOneWrite_A, !(hist_wr[0] && hist_wr[1]))
  `ABZ_ASSERT(CopyReadNotPending_A,
              rd_hist |->
                  !(hist_wr_q != '0 && (rd_word == wr_word_q || rd_word + 1'b1 == wr_word_q)) &&
                  !(hist_wr != '0 && (rd_word == wr_word || rd_word + 1'b1 == wr_word)))
  `ABZ_STATIC_ASSERT(HistBytesPow2_A, HistBytes == 2 ** $clog2(HistBytes))
  `ABZ_ASSERT(
      CopyHistBehind_A,
      b_valid_q && b_q.copy && b_q.from_hist |->
          HistAddrW'(b_q.dst_addr - b_q.src_addr) > HistAddrW'(RecentBytes) ||
          b_q.dst_addr == b_q.src_addr)
  `ABZ_ASSERT(CopyOutAccepted_A, out_push |-> out_room)
  `ABZ_ASSERT(CopyQuietSilent_A, b_valid_q && b_quiet |-> !needs_out)
  `ABZ_ASSERT(CopySaveOwnsRead_A, save_rd |-> !rd_hist && hist_wr == '0 && hist_wr_q == '0)
  `ABZ_ASSERT(CopySaveAtEnd_A, save_busy |-> b_valid_q && save_hold)
  `ABZ_ASSERT(CopyNoSaveWithout_A, save_start |-> save_q)

`ifndef SYNTHESIS
  // Keep the chunks the output stage holds, oldest first
  chunk_t out_pending[$];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_pending.delete();
    end else begin
      if (chunk_valid_o && chunk_ready_i && out_pending.size() != 0) begin
        void'(out_pending.pop_front());
      end
      if (out_push) out_pending.push_back(chunk);
    end
  end

  `ABZ_ASSERT(CopyOutDepth_A, out_pending.size() <= 2)
  `ABZ_ASSERT(CopyOutNoLoss_A, chunk_valid_o == (out_pending.size() != 0))
  `ABZ_ASSERT(CopyOutOrder_A, chunk_valid_o |-> chunk_o == out_pending[0])
`endif

endmodule
