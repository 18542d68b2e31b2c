// Match finder history save

module abz_lz_save
  import abz_pkg::*;
  import abz_lz_match_pkg::*;
#(
    parameter int unsigned WindowSize = WindowBytes
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       job_take_i,
    // Only the stream fields and the dictionary length are taken from the job
    /* verilator lint_off UNUSEDSIGNAL */
    input  cjob_t                                      job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                       job_room_o,
    input  logic                                       adv_i,
    input  logic                                       hold_set_i,
    // Only the position, end and error fields of the selected group are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  lz_ctl_t                                    sel_ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       sel_ecc_err_i,
    output logic                                       hold_o,
    output logic                                       sel_o,
    output logic      [WinBankAddrW-1:0]               row_o,
    input  logic      [    WinBanks-1:0][WinWordW-1:0] data_i,
    input  logic      [    WinBanks-1:0]               corrected_i,
    input  logic      [    WinBanks-1:0]               uncorrectable_i,
    output ecc_evt_t                                   evt_o,
    output logic                                       ctx_req_valid_o,
    input  logic                                       ctx_req_ready_i,
    output ctx_req_t                                   ctx_req_o,
    output logic                                       ctx_valid_o,
    input  logic                                       ctx_ready_i,
    output beat_t                                      ctx_o,
    output logic                                       res_valid_o,
    input  logic                                       res_ready_i,
    output save_res_t                                  res_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned AddrBits = $clog2(WindowSize);
  localparam int unsigned RowBits = AddrBits - SaveOffW;
  localparam int unsigned RowDepth = 3;
  localparam int unsigned RowCntW = $clog2(RowDepth + 1);
  localparam int unsigned HistW = DictLenW;

  typedef logic [WinBanks-1:0][WinWordW-1:0] row_t;

  typedef enum logic [2:0] {
    SaveIdle,
    SaveSize,
    SavePlace,
    SaveRun,
    SaveDone
  } save_state_e;

  save_state_e                              state_q;
  logic                                     hold_q;
  logic                                     fail_q;
  logic                                     grp_fail;
  logic                                     start;
  logic                                     finish;

  // Keep the context address and history length of each save job in job order
  save_job_t                                job_in;
  logic                                     job_valid;
  save_job_t                                job_head;
  logic        [$clog2(SaveJobDepth+1)-1:0] job_count;

  assign job_in = '{ctx_addr: job_i.stream.ctx_addr, dict_len: job_i.dict.len};

  abz_fifo #(
      .T    (save_job_t),
      .Depth(SaveJobDepth)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_take_i && job_i.stream.save),
      .in_ready_o (job_room_o),
      .in_data_i  (job_in),
      .out_valid_o(job_valid),
      .out_ready_i(start),
      .out_data_o (job_head),
      .count_o    (job_count)
  );

  // Note each job's failure as its groups are selected
  assign grp_fail = sel_ctl_i.valid
                 && ((sel_ctl_i.err != ErrNone) || (sel_ecc_err_i && !sel_ctl_i.dict));
  assign start = adv_i && sel_ctl_i.valid && sel_ctl_i.last && sel_ctl_i.save;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q <= 1'b0;
    end else if (adv_i && sel_ctl_i.valid) begin
      fail_q <= !sel_ctl_i.last && (fail_q || grp_fail);
    end
  end

  // Hold the next job's groups from the save job's last group until the save is complete
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else if (hold_set_i) begin
      hold_q <= 1'b1;
    end else if (finish) begin
      hold_q <= 1'b0;
    end
  end

  assign hold_o = hold_q;

  // Size and place the history
  tag_t                    tag_q;
  addr_t                   ctx_addr_q;
  logic  [      HistW-1:0] dict_len_q;
  logic                    failed_q;
  logic  [   AddrBits-1:0] end_q;
  logic  [        LaneW:0] last_bytes_q;
  len_t                    job_bytes_q;
  logic  [      HistW-1:0] len_q;
  logic  [   SaveOffW-1:0] off_q;
  logic  [  SaveRowsW-1:0] rows_q;
  logic  [WinBankSelW-1:0] word_last_q;
  logic  [        HistW:0] hist_sum;
  logic  [     AddrBits:0] limit;
  logic  [      HistW-1:0] hist_len;
  logic  [   AddrBits-1:0] hist_start;
  logic  [        HistW:0] hist_reach;

  // A group's empty lanes overwrite the oldest window slot, so the history ends 8 - k bytes short
  // of a full window
  assign limit    = (AddrBits + 1)'(WindowSize - Lanes) + (AddrBits + 1)'(last_bytes_q);
  assign hist_sum = (HistW + 1)'(dict_len_q) + (HistW + 1)'(job_bytes_q[AddrBits:0]);
  always_comb begin
    hist_len = HistW'(hist_sum);
    if ((job_bytes_q >= len_t'(WindowSize)) || (hist_sum > (HistW + 1)'(limit))) begin
      hist_len = HistW'(limit);
    end
    if (failed_q) begin
      hist_len = '0;
    end
  end

  assign hist_start = end_q - AddrBits'(len_q);
  assign hist_reach = (HistW + 1)'(hist_start[SaveOffW-1:0]) + (HistW + 1)'(len_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SaveIdle;
      tag_q        <= '0;
      ctx_addr_q   <= '0;
      dict_len_q   <= '0;
      failed_q     <= 1'b0;
      end_q        <= '0;
      last_bytes_q <= '0;
      job_bytes_q  <= '0;
      len_q        <= '0;
      off_q        <= '0;
      rows_q       <= '0;
      word_last_q  <= '0;
    end else begin
      unique case (state_q)
        SaveIdle: begin
          if (start) begin
            state_q <= SaveSize;
            tag_q <= sel_ctl_i.tag;
            ctx_addr_q <= job_head.ctx_addr;
            dict_len_q <= job_head.dict_len;
            failed_q <= fail_q || grp_fail;
            end_q <= AddrBits'({sel_ctl_i.slot, {LaneW{1'b0}}}) + AddrBits'(sel_ctl_i.nbytes);
            last_bytes_q <= sel_ctl_i.nbytes;
            job_bytes_q <= len_t'({sel_ctl_i.gidx, {LaneW{1'b0}}}) + len_t'(sel_ctl_i.nbytes);
          end
        end
        SaveSize: begin
          state_q <= SavePlace;
          len_q   <= hist_len;
        end
        SavePlace: begin
          state_q     <= SaveRun;
          off_q       <= hist_start[SaveOffW-1:0];
          rows_q      <= (len_q == '0) ? '0
                       : SaveRowsW'((hist_reach + (HistW + 1)'(SaveRowBytes - 1)) >> SaveOffW);
          word_last_q <= WinBankSelW'((hist_reach - 1'b1) >> LaneW);
        end
        SaveRun: begin
          if (ctx_valid_o && ctx_ready_i && ctx_o.last) begin
            state_q <= SaveDone;
          end
        end
        SaveDone: begin
          if (finish) begin
            state_q <= SaveIdle;
          end
        end
        default: state_q <= SaveIdle;
      endcase
    end
  end

  // Announce the save once it is placed
  logic req_valid_q;
  logic req_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_done_q  <= 1'b0;
    end else begin
      if (state_q == SavePlace) begin
        req_valid_q <= 1'b1;
        req_done_q  <= 1'b0;
      end else if (req_valid_q && ctx_req_ready_i) begin
        req_valid_q <= 1'b0;
        req_done_q  <= 1'b1;
      end
    end
  end

  assign ctx_req_valid_o = req_valid_q;
  assign ctx_req_o       = '{tag: tag_q, addr: ctx_addr_q, len: len_q};

  // Read one window row on each pipeline advance while the row queue has room. The save takes
  // the read port of lane 0's copy for the whole run, and the port reads only on an advance.
  logic [SaveRowsW-1:0] rd_count_q;
  logic [  RowBits-1:0] rd_row_q;
  logic                 sel_q;
  logic                 read;
  logic                 rd_q;
  logic [ WinBanks-1:0] rd_used_q;
  logic [ WinBanks-1:0] rd_used;
  logic [  RowCntW-1:0] row_count;
  logic                 row_valid;
  row_t                 row_head;
  logic                 row_pop;
  logic                 row_in_ready;
  logic                 row_dbe;
  logic                 row_sbe;
  logic                 ecc_err_q;

  assign read  = sel_q && adv_i && (rd_count_q < rows_q)
              && ((row_count + RowCntW'(rd_q)) < RowCntW'(RowDepth));
  assign sel_o = sel_q;
  assign row_o = WinBankAddrW'(rd_row_q);

  // Count ECC results only for words that hold saved bytes
  always_comb begin
    for (int word = 0; word < WinBanks; word++) begin
      rd_used[word] = 1'b1;
      if ((rd_count_q == '0) && (WinBankSelW'(word) < off_q[SaveOffW-1:LaneW])) begin
        rd_used[word] = 1'b0;
      end
      if ((rd_count_q == rows_q - 1'b1) && (WinBankSelW'(word) > word_last_q)) begin
        rd_used[word] = 1'b0;
      end
    end
  end

  assign row_dbe = rd_q && |(uncorrectable_i & rd_used_q);
  assign row_sbe = rd_q && |(corrected_i & rd_used_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_count_q <= '0;
      rd_row_q   <= '0;
      sel_q      <= 1'b0;
      rd_q       <= 1'b0;
      rd_used_q  <= '0;
      ecc_err_q  <= 1'b0;
      evt_o      <= '0;
    end else begin
      rd_q                <= read;
      evt_o.corrected     <= row_sbe;
      evt_o.uncorrectable <= row_dbe;
      if (read) begin
        rd_count_q <= rd_count_q + 1'b1;
        rd_row_q   <= rd_row_q + 1'b1;
        rd_used_q  <= rd_used;
      end
      if (row_dbe) begin
        ecc_err_q <= 1'b1;
      end
      if (state_q == SavePlace) begin
        rd_count_q <= '0;
        rd_row_q   <= hist_start[AddrBits-1:SaveOffW];
        sel_q      <= 1'b1;
        ecc_err_q  <= 1'b0;
      end else if (state_q == SaveDone) begin
        sel_q <= 1'b0;
      end
    end
  end

  abz_fifo #(
      .T    (row_t),
      .Depth(RowDepth)
  ) u_row_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_q),
      .in_ready_o (row_in_ready),
      .in_data_i  (data_i),
      .out_valid_o(row_valid),
      .out_ready_i(row_pop),
      .out_data_o (row_head),
      .count_o    (row_count)
  );

  // Join each row's tail to the next row's head, so the beats start at the history's first byte
  row_t                  carry_q;
  logic                  carry_valid_q;
  logic  [SaveRowsW-1:0] pop_count_q;
  logic  [    HistW-1:0] left_q;
  logic                  beats_done_q;
  logic                  more_rows;
  logic                  carry_fill;
  logic                  beat_ok;
  logic                  beat_load;
  logic                  out_free;
  beat_t                 beat;
  beat_t                 ctx_q;
  logic                  ctx_valid_q;

  assign more_rows = (pop_count_q < rows_q);
  assign carry_fill = (state_q == SaveRun) && !carry_valid_q && (pop_count_q == '0) && more_rows
                   && row_valid;
  assign out_free = !ctx_valid_q || ctx_ready_i;
  assign beat_ok = (len_q == '0) || (carry_valid_q && (!more_rows || row_valid));
  assign beat_load = (state_q == SaveRun) && req_done_q && !beats_done_q && out_free && beat_ok;
  assign row_pop = carry_fill || (beat_load && more_rows);

  always_comb begin
    logic [2*AxiDataW-1:0] joined;
    joined      = {(more_rows ? row_head : row_t'('0)), carry_q};
    beat        = '0;
    beat.data   = AxiDataW'(joined >> (8 * off_q));
    beat.nbytes = (left_q >= HistW'(BeatBytes)) ? BeatCntW'(BeatBytes) : BeatCntW'(left_q);
    beat.last   = (left_q <= HistW'(BeatBytes));
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      if (BeatCntW'(b) >= beat.nbytes) begin
        beat.data[8*b+:8] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q       <= '0;
      carry_valid_q <= 1'b0;
      pop_count_q   <= '0;
      left_q        <= '0;
      beats_done_q  <= 1'b0;
      ctx_q         <= '0;
      ctx_valid_q   <= 1'b0;
    end else begin
      if (state_q == SavePlace) begin
        carry_valid_q <= 1'b0;
        pop_count_q   <= '0;
        left_q        <= len_q;
        beats_done_q  <= 1'b0;
      end
      if (row_pop) begin
        carry_q       <= row_head;
        carry_valid_q <= 1'b1;
        pop_count_q   <= pop_count_q + 1'b1;
      end else if (beat_load) begin
        carry_valid_q <= 1'b0;
      end
      if (beat_load) begin
        left_q       <= left_q - HistW'(beat.nbytes);
        beats_done_q <= beat.last;
        ctx_q        <= beat;
        ctx_valid_q  <= 1'b1;
      end else if (ctx_ready_i) begin
        ctx_valid_q <= 1'b0;
      end
    end
  end

  assign ctx_valid_o = ctx_valid_q;
  assign ctx_o       = ctx_q;

  // Sum the bytes as they leave
  logic        sum_busy;
  logic [31:0] sum;

  abz_lz_save_sum u_sum (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (state_q == SavePlace),
      .valid_i  (ctx_valid_q && ctx_ready_i),
      .data_i   (ctx_q.data),
      .nbytes_i (ctx_q.nbytes),
      .busy_o   (sum_busy),
      .adler32_o(sum)
  );

  // Report the save in job order once its last byte is out and summed
  logic                                   res_in_ready;
  save_res_t                              res_in;
  logic      [$clog2(SaveResDepth+1)-1:0] res_count;

  assign finish = (state_q == SaveDone) && !sum_busy && res_in_ready;
  assign res_in = '{hist_len: len_q, hist_adler32: sum, ecc_err: ecc_err_q};

  abz_fifo #(
      .T    (save_res_t),
      .Depth(SaveResDepth)
  ) u_res_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (finish),
      .in_ready_o (res_in_ready),
      .in_data_i  (res_in),
      .out_valid_o(res_valid_o),
      .out_ready_i(res_ready_i),
      .out_data_o (res_o),
      .count_o    (res_count)
  );

  `ABZ_ASSERT(PlaceWhenEmpty_A, state_q == SavePlace |-> row_count == '0 && !rd_q && !ctx_valid_q)
  `ABZ_ASSERT(StartWhenIdle_A, start |-> state_q == SaveIdle && hold_q)
  `ABZ_ASSERT(StartHasJob_A, start |-> job_valid)
  `ABZ_ASSERT(HoldSetOnce_A, hold_set_i |-> !hold_q)
  `ABZ_ASSERT(ResCount_A, res_count <= ($clog2(SaveResDepth + 1))'(SaveResDepth))
  `ABZ_ASSERT(JobCount_A, job_count <= ($clog2(SaveJobDepth + 1))'(SaveJobDepth))
  `ABZ_ASSERT(RowRoom_A, rd_q |-> row_in_ready)
  `ABZ_ASSERT(ReadInRun_A, sel_o |-> hold_q)
  `ABZ_ASSERT(BytesAfterRequest_A, ctx_valid_o |-> req_done_q)
  `ABZ_ASSERT(RowsAllUsed_A, ctx_valid_o && ctx_ready_i && ctx_o.last |-> pop_count_q == rows_q)
  `ABZ_ASSERT(SaveWithinWindow_A, len_q <= HistW'(WindowSize))
  `ABZ_ASSERT_HANDSHAKE(ReqHold_A, ctx_req_valid_o, ctx_req_ready_i, ctx_req_o)
  `ABZ_ASSERT_HANDSHAKE(CtxHold_A, ctx_valid_o, ctx_ready_i, ctx_o)
  `ABZ_ASSERT_HANDSHAKE(ResHold_A, res_valid_o, res_ready_i, res_o)
  `ABZ_COVER(SaveOffset_C, state_q == SaveRun && off_q != '0 && rows_q > 1)

  // Saves at the window cap, through a short group or the loaded history, and a failed job's
  `ABZ_COVER(SaveCapOpenGroup_C,
             state_q == SaveSize && !failed_q && hist_len == HistW'(limit)
             && last_bytes_q != (LaneW + 1)'(Lanes))
  `ABZ_COVER(SaveCapFullGroup_C,
             state_q == SaveSize && !failed_q && hist_len == HistW'(limit)
             && last_bytes_q == (LaneW + 1)'(Lanes))
  `ABZ_COVER(SaveCapFromHistory_C,
             state_q == SaveSize && !failed_q && job_bytes_q < len_t'(WindowSize)
             && hist_sum > (HistW + 1)'(limit))
  `ABZ_COVER(SaveFailedJob_C, state_q == SaveSize && failed_q)

endmodule
