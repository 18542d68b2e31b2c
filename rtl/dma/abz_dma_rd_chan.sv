// DMA read channel

module abz_dma_rd_chan
  import abz_pkg::*;
  import abz_dma_pkg::*;
#(
    parameter int unsigned DataDepth = 64,
    parameter int unsigned InfoDepth = 32,
    parameter err_e ReadErr = ErrSrcRead
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // extents of each job, ending with a last one
    input  logic                      ext_valid_i,
    output logic                      ext_ready_o,
    input  extent_t                   ext_i,
    // failed beats of this extent report DICT_READ
    input  logic                      ext_dict_i,
    input  logic                      abort_i,
    output logic                      ext_abandon_o,
    // burst requests
    output logic                      ar_req_o,
    input  logic                      ar_gnt_i,
    output burst_req_t                ar_o,
    // read data for this channel's ID
    input  logic                      r_valid_i,
    input  logic                      r_err_i,
    input  logic       [AxiDataW-1:0] r_data_i,
    // packed stream
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output beat_t                     out_o,
    output logic                      idle_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned PtrW = $clog2(DataDepth);
  localparam int unsigned UsedW = $clog2(DataDepth + 1);
  localparam int unsigned JobCntW = $clog2(InfoDepth + 8) + 1;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);
  localparam int unsigned RoomW = BurstOffW + 1;

  // Burst generator

  logic                       gen_active_q;
  logic                       gen_last_q;
  logic                       gen_skip_q;
  logic                       gen_abort_q;
  err_e                       gen_err_q;
  addr_t                      gen_addr_q;
  len_t                       gen_rem_q;
  logic     [    JobCntW-1:0] gen_jobs_q;
  logic     [    JobCntW-1:0] gen_jobs_d;
  logic     [    JobCntW-1:0] aln_jobs_q;
  logic     [    JobCntW-1:0] aln_jobs_d;
  logic     [    JobCntW-1:0] out_jobs_q;

  logic     [      RoomW-1:0] room;
  logic                       burst_final;
  logic     [BurstBytesW-1:0] burst_bytes;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the beat index bits of the last byte's offset are used
  logic     [      RoomW-1:0] burst_span;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [  BurstLenW-1:0] burst_len;
  logic     [      UsedW-1:0] used_q;
  logic                       credit_ok;

  logic                       info_in_valid;
  logic                       info_in_ready;
  rd_info_t                   info_in;
  logic                       info_out_valid;
  logic                       info_out_ready;
  rd_info_t                   info_out;

  logic                       ext_take;
  logic                       ext_empty_end;
  logic                       ar_take;
  logic                       abort_push;
  logic                       pack_err_abort;
  logic                       pack_job_done;
  logic                       cons_abort;
  logic                       gen_abort_hit;

  // Split the extent at the next 128-byte block boundary
  assign room          = RoomW'(BurstBytes) - RoomW'(gen_addr_q[BurstOffW-1:0]);
  assign burst_final   = (gen_rem_q[LenW-1:RoomW] == '0) && (gen_rem_q[RoomW-1:0] <= room);
  assign burst_bytes   = burst_final ? BurstBytesW'(gen_rem_q[RoomW-1:0]) : BurstBytesW'(room);
  assign burst_span    = RoomW'(gen_addr_q[BeatOffW-1:0]) + RoomW'(burst_bytes) - 1'b1;
  assign burst_len     = burst_span[RoomW-2-:BurstLenW];

  assign credit_ok     = (used_q + UsedW'(burst_len) + 1'b1) <= UsedW'(DataDepth);
  assign ar_req_o      = gen_active_q && !gen_abort_q && credit_ok && info_in_ready;
  assign ar_take       = ar_req_o && ar_gnt_i;

  assign ar_o.addr     = {gen_addr_q[AxiAddrW-1:BeatOffW], BeatOffW'(0)};
  assign ar_o.len      = burst_len;

  // Take a new extent only while no burst or terminator is pending
  assign ext_ready_o   = !gen_active_q && !gen_abort_q && (gen_skip_q || info_in_ready);
  assign ext_take      = ext_valid_i && ext_ready_o;
  assign ext_empty_end = (ext_i.err != ErrNone) || ((ext_i.len == '0) && ext_i.last);
  assign abort_push    = gen_abort_q && info_in_ready;

  // Tell the extent source when the rest of a job's extents will be skipped
  assign ext_abandon_o = abort_push && !(gen_active_q && gen_last_q);

  always_comb begin
    info_in_valid = 1'b0;
    info_in       = '0;
    if (abort_push) begin
      info_in_valid   = 1'b1;
      info_in.term    = 1'b1;
      info_in.job_end = 1'b1;
      info_in.err     = ErrNone;
    end else if (ext_take && !gen_skip_q && ext_empty_end) begin
      info_in_valid   = 1'b1;
      info_in.term    = 1'b1;
      info_in.job_end = 1'b1;
      info_in.err     = ext_i.err;
    end else if (ar_take) begin
      info_in_valid   = 1'b1;
      info_in.lo      = gen_addr_q[BeatOffW-1:0];
      info_in.bytes   = burst_bytes;
      info_in.job_end = gen_last_q && burst_final;
      info_in.err     = gen_err_q;
    end
  end

  assign gen_jobs_d = gen_jobs_q + JobCntW'(info_in_valid && info_in_ready && info_in.job_end);

  // Abort the generator only if it is still on the job being abandoned
  assign gen_abort_hit = (cons_abort && (out_jobs_q == gen_jobs_d))
                      || (pack_err_abort && (aln_jobs_q == gen_jobs_d));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_active_q <= 1'b0;
      gen_last_q   <= 1'b0;
      gen_skip_q   <= 1'b0;
      gen_abort_q  <= 1'b0;
      gen_err_q    <= ReadErr;
      gen_addr_q   <= '0;
      gen_rem_q    <= '0;
      gen_jobs_q   <= '0;
    end else begin
      gen_jobs_q <= gen_jobs_d;

      if (abort_push) begin
        gen_abort_q  <= 1'b0;
        gen_active_q <= 1'b0;
        gen_skip_q   <= !(gen_active_q && gen_last_q);
      end else if (gen_abort_hit) begin
        gen_abort_q <= 1'b1;
      end

      if (ext_take) begin
        if (gen_skip_q) begin
          gen_skip_q <= !ext_i.last;
        end else if (!ext_empty_end && (ext_i.len != '0)) begin
          gen_active_q <= 1'b1;
          gen_err_q    <= ext_dict_i ? ErrDictRead : ReadErr;
          gen_addr_q   <= ext_i.addr;
          gen_rem_q    <= ext_i.len;
          gen_last_q   <= ext_i.last;
        end
      end

      if (ar_take) begin
        gen_addr_q <= {gen_addr_q[AxiAddrW-1:BurstOffW] + 1'b1, BurstOffW'(0)};
        gen_rem_q  <= gen_rem_q - LenW'(burst_bytes);
        if (burst_final) begin
          gen_active_q <= 1'b0;
        end
      end
    end
  end

  logic [$clog2(InfoDepth+1)-1:0] info_count;

  abz_fifo_ram #(
      .T    (rd_info_t),
      .Depth(InfoDepth)
  ) u_info_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (info_in_valid),
      .in_ready_o (info_in_ready),
      .in_data_i  (info_in),
      .out_valid_o(info_out_valid),
      .out_ready_i(info_out_ready),
      .out_data_o (info_out),
      .count_o    (info_count)
  );

  // Data buffer

  logic     [     PtrW-1:0] wr_ptr_q;
  logic     [     PtrW-1:0] rd_ptr_q;
  logic     [    UsedW-1:0] stored_q;
  logic                     ram_rd_en;
  logic                     ram_rd_pend_q;
  logic     [DataDepth-1:0] err_flags_q;
  logic                     ram_rd_err_q;
  rd_beat_t                 ram_rd_data;
  logic     [  OutCntW-1:0] beat_count;
  logic                     beat_valid;
  logic                     beat_ready;
  logic                     beat_in_ready;
  rd_beat_t                 beat;

  // Keep response flags in flops so the RAM stays one beat wide
  assign ram_rd_data.err = ram_rd_err_q;

  // Keep one read in flight per free slot of the output FIFO
  assign ram_rd_en = (stored_q != '0)
                  && ((OutCntW'(beat_count) + OutCntW'(ram_rd_pend_q)) < OutCntW'(OutDepth));

  abz_ram_1r1w #(
      .Width(AxiDataW),
      .Depth(DataDepth)
  ) u_buf_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (r_valid_i),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(r_data_i),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(ram_rd_data.data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      stored_q      <= '0;
      ram_rd_pend_q <= 1'b0;
      err_flags_q   <= '0;
      ram_rd_err_q  <= 1'b0;
    end else begin
      ram_rd_pend_q <= ram_rd_en;
      if (r_valid_i) begin
        wr_ptr_q              <= wr_ptr_q + 1'b1;
        err_flags_q[wr_ptr_q] <= r_err_i;
      end
      if (ram_rd_en) begin
        rd_ptr_q     <= rd_ptr_q + 1'b1;
        ram_rd_err_q <= err_flags_q[rd_ptr_q];
      end
      stored_q <= stored_q + UsedW'(r_valid_i) - UsedW'(ram_rd_en);
    end
  end

  // Keep the output FIFO in flops, because a RAM FIFO would hold three of its four beats in flops
  abz_fifo #(
      .T    (rd_beat_t),
      .Depth(OutDepth)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ram_rd_pend_q),
      .in_ready_o (beat_in_ready),
      .in_data_i  (ram_rd_data),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_ready),
      .out_data_o (beat),
      .count_o    (beat_count)
  );

  // Count reserved beats from the burst request until the beat is used
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= used_q + (ar_take ? UsedW'(burst_len) + 1'b1 : '0)
                       - UsedW'(beat_valid && beat_ready);
    end
  end

  // Item stage

  logic                    info_loaded_q;
  rd_info_t                cur_q;
  rd_info_t                cur;
  logic                    have_info;
  logic     [   RoomW-1:0] beat_room;
  logic                    burst_done;
  logic     [BeatCntW-1:0] item_bytes;
  logic                    item_valid_q;
  rd_item_t                item_q;
  logic                    item_ready;
  logic                    item_advance;
  logic                    item_new;
  rd_item_t                item_d;

  assign cur            = info_loaded_q ? cur_q : info_out;
  assign have_info      = info_loaded_q || info_out_valid;

  assign beat_room      = RoomW'(BeatBytes) - RoomW'(cur.lo);
  assign burst_done     = RoomW'(cur.bytes) <= beat_room;
  assign item_bytes     = burst_done ? BeatCntW'(cur.bytes) : BeatCntW'(beat_room);

  assign item_advance   = !item_valid_q || item_ready;
  assign item_new       = item_advance && have_info && (cur.term || beat_valid);
  assign beat_ready     = item_new && !cur.term;
  assign info_out_ready = item_new && !info_loaded_q;

  always_comb begin
    item_d        = '0;
    item_d.data   = beat.data;
    item_d.lo     = cur.lo;
    item_d.nbytes = item_bytes;
    item_d.last   = cur.job_end && burst_done;
    item_d.term   = 1'b0;
    item_d.err    = beat.err ? cur.err : ErrNone;
    if (cur.term) begin
      item_d.nbytes = '0;
      item_d.last   = 1'b1;
      item_d.term   = 1'b1;
      item_d.err    = cur.err;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_loaded_q <= 1'b0;
      cur_q         <= '0;
      item_valid_q  <= 1'b0;
    end else begin
      if (item_advance) begin
        item_valid_q <= item_new;
      end
      if (item_new) begin
        if (cur.term || burst_done) begin
          info_loaded_q <= 1'b0;
        end else begin
          info_loaded_q <= 1'b1;
          cur_q         <= cur;
          cur_q.lo      <= '0;
          cur_q.bytes   <= cur.bytes - BurstBytesW'(item_bytes);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_new) begin
      item_q <= item_d;
    end
  end

  // Packer and output

  logic  pack_valid;
  logic  pack_ready;
  beat_t pack_beat;
  logic  pack_idle;
  logic  pack_flush;
  logic  out_disc_q;
  logic  out_last_take;

  assign cons_abort = abort_i;
  assign aln_jobs_d = aln_jobs_q + JobCntW'(pack_job_done);
  assign pack_flush = cons_abort && (aln_jobs_d == out_jobs_q);

  abz_dma_rd_pack u_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .item_valid_i(item_valid_q),
      .item_ready_o(item_ready),
      .item_i      (item_q),
      .flush_i     (pack_flush),
      .out_valid_o (pack_valid),
      .out_ready_i (pack_ready),
      .out_o       (pack_beat),
      .err_abort_o (pack_err_abort),
      .job_done_o  (pack_job_done),
      .idle_o      (pack_idle)
  );

  // Discard the rest of an abandoned job at the output
  assign out_valid_o   = pack_valid && !out_disc_q;
  assign out_o         = pack_beat;
  assign pack_ready    = out_ready_i || out_disc_q;
  assign out_last_take = pack_valid && pack_ready && pack_beat.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_disc_q <= 1'b0;
      aln_jobs_q <= '0;
      out_jobs_q <= '0;
    end else begin
      aln_jobs_q <= aln_jobs_d;
      if (out_last_take) begin
        out_jobs_q <= out_jobs_q + 1'b1;
        out_disc_q <= 1'b0;
      end else if (cons_abort) begin
        out_disc_q <= 1'b1;
      end
    end
  end

  assign idle_o = !gen_active_q && !gen_skip_q && !gen_abort_q && !info_out_valid
               && !info_loaded_q && (used_q == '0) && !item_valid_q && pack_idle
               && !out_disc_q;

  // Checks

  // An abandoned job may withdraw its beat
  `ABZ_ASSERT(OutHold_A, out_valid_o && !out_ready_i && !abort_i |=> out_valid_o && $stable(out_o))
  `ABZ_ASSERT(ExtHold_A, ext_valid_i && !ext_ready_o |=> ext_valid_i && $stable(ext_i))
  `ABZ_ASSERT(ArLenHold_A, ar_req_o && !ar_gnt_i |=> ar_req_o && $stable(ar_o) || gen_abort_q)
  `ABZ_ASSERT(GntOnlyOnReq_A, ar_gnt_i |-> ar_req_o)
  `ABZ_ASSERT(
      BurstInBlock_A,
      ar_req_o |-> (RoomW'(gen_addr_q[BeatOffW+:BurstLenW]) + RoomW'(burst_len)) < RoomW'(BurstBeats))
  `ABZ_ASSERT(BufferNoOverflow_A, used_q <= UsedW'(DataDepth))
  `ABZ_ASSERT(RBeatReserved_A,
              r_valid_i |-> (stored_q + UsedW'(beat_count) + UsedW'(ram_rd_pend_q)) < used_q)
  `ABZ_ASSERT(AbortNotSkipping_A, abort_push |-> !gen_skip_q)
  `ABZ_ASSERT(BeatFifoRoom_A, ram_rd_pend_q |-> beat_in_ready)
  `ABZ_ASSERT(InfoCountAgrees_A, (info_count != '0) == info_out_valid)
  `ABZ_ASSERT(BeatHasInfo_A, beat_valid |-> have_info)
  `ABZ_ASSERT(AbortOnlyWithoutTake_A, abort_i |-> !(out_valid_o && out_ready_i))
  `ABZ_STATIC_ASSERT(DepthPow2_A, DataDepth == 2 ** $clog2(DataDepth))

  `ABZ_COVER(ReadFailed_C, pack_err_abort)
  `ABZ_COVER(ConsumerAbort_C, cons_abort && pack_flush)
  `ABZ_COVER(GeneratorAbort_C, abort_push && gen_active_q)
  `ABZ_COVER(ExtentsSkipped_C, ext_take && gen_skip_q)

endmodule
