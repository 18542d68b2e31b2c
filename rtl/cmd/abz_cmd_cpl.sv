// Job tags and completion records

module abz_cmd_cpl
  import abz_pkg::*;
  import abz_cmd_pkg::*;
#(
    parameter int unsigned Queues = NumQueues,
    parameter int unsigned Tags   = NumTags
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Dispatch
    input  logic                               alloc_valid_i,
    input  tag_alloc_t                         alloc_i,
    output logic       [  NumTags-1:0]         tags_free_o,
    // Datapath and write engine results
    input  logic                               cdone_valid_i,
    output logic                               cdone_ready_o,
    // The record reports bytes written, so bytes_produced of a datapath result is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_done_t                          cdone_i,
    input  logic                               cwr_done_valid_i,
    output logic                               cwr_done_ready_o,
    input  wr_done_t                           cwr_done_i,
    input  logic                               ddone_valid_i,
    output logic                               ddone_ready_o,
    input  job_done_t                          ddone_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               dwr_done_valid_i,
    output logic                               dwr_done_ready_o,
    input  wr_done_t                           dwr_done_i,
    // Context history writes of save jobs, of which only the tag and the response matter
    input  logic                               cctx_done_valid_i,
    output logic                               cctx_done_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wr_done_t                           cctx_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               dctx_done_valid_i,
    output logic                               dctx_done_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wr_done_t                           dctx_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Record writes
    output logic                               rec_req_valid_o,
    input  logic                               rec_req_ready_i,
    output buf_req_t                           rec_req_o,
    output logic                               rec_valid_o,
    input  logic                               rec_ready_i,
    output beat_t                              rec_o,
    input  logic                               rec_done_valid_i,
    output logic                               rec_done_ready_o,
    // Only the tag and the response of a record write matter
    /* verilator lint_off UNUSEDSIGNAL */
    input  wr_done_t                           rec_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Queues
    input  rec_mode_e  [NumQueues-1:0]         rec_mode_i,
    input  q_cfg_t     [NumQueues-1:0]         cfg_i,
    output logic       [NumQueues-1:0][TagW:0] jobs_o,
    output logic       [NumQueues-1:0]         rec_ok_o,
    output logic       [NumQueues-1:0]         rec_fail_o,
    output ring_idx_t                          rec_fail_slot_o,
    output logic       [NumQueues-1:0]         discard_o,
    output logic       [NumQueues-1:0]         rec_busy_o,
    output logic                               idle_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned CqeShift = $clog2(CqeBytes);
  localparam int unsigned StateWords = CtxStateBytes / 8;
  localparam int unsigned CheckedBytes = CtxStateBytes - 4;
  localparam int unsigned WordCntW = $clog2(StateWords + 2);

  logic                       live_q;

  // Tag table state
  logic       [  NumTags-1:0] in_use_q;
  logic       [  NumTags-1:0] local_q;
  logic       [  NumTags-1:0] dp_done_q;
  logic       [  NumTags-1:0] wr_done_q;
  logic       [  NumTags-1:0] rec_sent_q;
  logic       [  NumTags-1:0] save_q;
  logic       [  NumTags-1:0] ctx_done_q;
  logic       [  NumTags-1:0] ctx_fail_q;
  logic       [  NumTags-1:0] fail_q;
  logic       [  NumTags-1:0] state_out_q;
  logic       [  NumTags-1:0] state_done_q;
  logic       [  NumTags-1:0] state_fail_q;
  qid_t       [  NumTags-1:0] qid_q;
  ring_idx_t  [  NumTags-1:0] slot_q;
  logic       [  NumTags-1:0] complete;

  // Tag table words
  tag_job_t                   job_wr;
  tag_job_t                   job_rd;
  tag_dp_t                    cdp_wr;
  tag_dp_t                    cdp_rd;
  tag_dp_t                    ddp_wr;
  tag_dp_t                    ddp_rd;
  tag_dp_t                    dp_rd;
  tag_wr_t                    cwr_wr;
  tag_wr_t                    cwr_rd;
  tag_wr_t                    dwr_wr;
  tag_wr_t                    dwr_rd;
  tag_wr_t                    wr_rd;

  // Per-queue dispatch order
  logic       [NumQueues-1:0] order_push;
  logic       [NumQueues-1:0] order_in_ready;
  logic       [NumQueues-1:0] order_valid;
  logic       [NumQueues-1:0] order_pop;
  tag_t       [NumQueues-1:0] order_head;
  logic       [NumQueues-1:0] head_complete;
  logic       [NumQueues-1:0] rec_out_q;

  logic       [NumQueues-1:0] write_want;
  logic       [NumQueues-1:0] discard_now;
  logic       [NumQueues-1:0] write_gnt;
  qid_t                       write_idx;
  logic                       stage_free;
  logic                       load;
  tag_t                       load_tag;
  logic                       load_state;
  cqe_t                       cqe;
  ctx_state_t                 state_block;

  logic                       addr_pend_q;
  qid_t                       addr_qid_q;
  ring_idx_t                  addr_slot_q;
  tag_t                       addr_tag_q;
  logic                       rec_req_valid_q;
  logic                       rec_valid_q;
  buf_req_t                   rec_req_q;
  logic                       rec_local_q;
  logic                       rec_ctx_fail_q;

  // State block write
  logic                       state_q;
  logic                       state_second_q;
  logic       [ WordCntW-1:0] state_word_q;
  logic                       crc_clear;
  logic                       crc_valid;
  logic       [         63:0] crc_word;
  logic       [          3:0] crc_nbytes;
  logic       [         31:0] state_crc;
  logic                       crc_ready;
  logic                       state_beat_valid;
  logic                       beat_take;

  logic                       rec_done_fire;
  tag_t                       done_tag;
  qid_t                       done_qid;
  logic                       done_ok;
  logic                       done_discard;
  logic                       done_state;
  logic                       rec_done_record;
  logic                       cctx_fire;
  logic                       dctx_fire;

  logic       [  NumTags-1:0] free_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Results are always taken
  assign cdone_ready_o     = live_q;
  assign cwr_done_ready_o  = live_q;
  assign ddone_ready_o     = live_q;
  assign dwr_done_ready_o  = live_q;
  assign rec_done_ready_o  = live_q;
  assign cctx_done_ready_o = live_q;
  assign dctx_done_ready_o = live_q;
  assign cctx_fire         = cctx_done_valid_i && cctx_done_ready_o;
  assign dctx_fire         = dctx_done_valid_i && dctx_done_ready_o;

  // A save job also waits for its context write
  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      complete[t] = in_use_q[t]
          && (local_q[t] || (dp_done_q[t] && wr_done_q[t] && (!save_q[t] || ctx_done_q[t])));
    end
  end

  // Keep each queue's tags in dispatch order
  for (genvar q = 0; q < NumQueues; q++) begin : g_order
    logic [$clog2(NumTags+1)-1:0] count;

    assign order_push[q] = alloc_valid_i && (alloc_i.qid == qid_t'(q));

    if (q < Queues) begin : g_present
      abz_fifo #(
          .T    (tag_t),
          .Depth(NumTags)
      ) u_order (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (order_push[q]),
          .in_ready_o (order_in_ready[q]),
          .in_data_i  (alloc_i.tag),
          .out_valid_o(order_valid[q]),
          .out_ready_i(order_pop[q]),
          .out_data_o (order_head[q]),
          .count_o    (count)
      );
    end else begin : g_absent
      // Refuse tags for an absent queue
      logic unused_order;

      assign unused_order      = order_push[q] ^ order_pop[q];
      assign order_in_ready[q] = 1'b0;
      assign order_valid[q]    = 1'b0;
      assign order_head[q]     = '0;
      assign count             = '0;
    end

    assign jobs_o[q]        = (TagW + 1)'(count);
    assign head_complete[q] = order_valid[q] && complete[order_head[q]];
    assign write_want[q]    = head_complete[q] && !rec_out_q[q] && (rec_mode_i[q] == RecWrite);
    assign discard_now[q]   = head_complete[q] && !rec_out_q[q] && (rec_mode_i[q] == RecDiscard);
  end

  // Choose the next record to write
  abz_rr_arb #(
      .N(NumQueues)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (write_want),
      .advance_i(load),
      .gnt_o    (write_gnt),
      .gnt_idx_o(write_idx)
  );

  // A save job that has not failed writes its state block before its record
  assign stage_free       = !addr_pend_q && !rec_req_valid_q && !rec_valid_q && !state_q;
  assign load             = stage_free && (write_want != '0);
  assign load_tag         = order_head[write_idx];
  assign load_state       = save_q[load_tag] && !fail_q[load_tag] && !state_done_q[load_tag];

  // Write the job word at dispatch and each result as it arrives
  assign job_wr.opcode    = alloc_i.opcode;
  assign job_wr.job_id    = alloc_i.job_id;
  assign job_wr.phase     = alloc_i.phase;
  assign job_wr.sq_head   = alloc_i.sq_head;
  assign job_wr.local_err = alloc_i.local_err;
  assign job_wr.framing   = alloc_i.framing;
  assign job_wr.ctx_addr  = alloc_i.ctx_addr;
  assign job_wr.seq       = alloc_i.seq;

  assign cdp_wr.err       = cdone_i.err;
  assign cdp_wr.consumed  = cdone_i.bytes_consumed;
  assign cdp_wr.crc32     = cdone_i.crc32;
  assign cdp_wr.adler32   = cdone_i.adler32;
  assign cdp_wr.stream    = cdone_i.stream;
  assign ddp_wr.err       = ddone_i.err;
  assign ddp_wr.consumed  = ddone_i.bytes_consumed;
  assign ddp_wr.crc32     = ddone_i.crc32;
  assign ddp_wr.adler32   = ddone_i.adler32;
  assign ddp_wr.stream    = ddone_i.stream;

  assign cwr_wr.err       = cwr_done_i.err;
  assign cwr_wr.produced  = cwr_done_i.bytes_written;
  assign dwr_wr.err       = dwr_done_i.err;
  assign dwr_wr.produced  = dwr_done_i.bytes_written;

  // Give each writer its own RAM, because both datapaths and both write clients can finish in
  // one cycle. A result is written at least a cycle before its job is complete and loaded.
  abz_ram_1r1w #(
      .Width($bits(tag_job_t)),
      .Depth(NumTags)
  ) u_job_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (alloc_valid_i),
      .wr_addr_i(alloc_i.tag),
      .wr_data_i(job_wr),
      .rd_en_i  (load),
      .rd_addr_i(load_tag),
      .rd_data_o(job_rd)
  );

  abz_ram_1r1w #(
      .Width($bits(tag_dp_t)),
      .Depth(NumTags)
  ) u_cdp_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (cdone_valid_i && cdone_ready_o),
      .wr_addr_i(cdone_i.tag),
      .wr_data_i(cdp_wr),
      .rd_en_i  (load),
      .rd_addr_i(load_tag),
      .rd_data_o(cdp_rd)
  );

  abz_ram_1r1w #(
      .Width($bits(tag_dp_t)),
      .Depth(NumTags)
  ) u_ddp_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (ddone_valid_i && ddone_ready_o),
      .wr_addr_i(ddone_i.tag),
      .wr_data_i(ddp_wr),
      .rd_en_i  (load),
      .rd_addr_i(load_tag),
      .rd_data_o(ddp_rd)
  );

  abz_ram_1r1w #(
      .Width($bits(tag_wr_t)),
      .Depth(NumTags)
  ) u_cwr_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (cwr_done_valid_i && cwr_done_ready_o),
      .wr_addr_i(cwr_done_i.tag),
      .wr_data_i(cwr_wr),
      .rd_en_i  (load),
      .rd_addr_i(load_tag),
      .rd_data_o(cwr_rd)
  );

  abz_ram_1r1w #(
      .Width($bits(tag_wr_t)),
      .Depth(NumTags)
  ) u_dwr_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (dwr_done_valid_i && dwr_done_ready_o),
      .wr_addr_i(dwr_done_i.tag),
      .wr_data_i(dwr_wr),
      .rd_en_i  (load),
      .rd_addr_i(load_tag),
      .rd_data_o(dwr_rd)
  );

  // Build the record from the words read at the load, a datapath error ahead of a write error.
  // The read words hold until the next load, which waits for the record to be taken.
  assign dp_rd = (job_rd.opcode == OpDecompress) ? ddp_rd : cdp_rd;
  assign wr_rd = (job_rd.opcode == OpDecompress) ? dwr_rd : cwr_rd;

  always_comb begin
    cqe         = '0;
    cqe.job_id  = job_rd.job_id;
    cqe.opcode  = job_rd.opcode;
    cqe.qid     = 8'(addr_qid_q);
    cqe.sq_head = job_rd.sq_head;
    cqe.phase   = job_rd.phase;
    cqe.err     = job_rd.local_err;
    if (!rec_local_q) begin
      cqe.err = (dp_rd.err != ErrNone) ? dp_rd.err : wr_rd.err;
      if ((cqe.err == ErrNone) && rec_ctx_fail_q) begin
        cqe.err = ErrDstWrite;
      end
      cqe.bytes_consumed = dp_rd.consumed;
      cqe.bytes_produced = wr_rd.produced;
      cqe.crc32          = dp_rd.crc32;
      cqe.adler32        = dp_rd.adler32;
    end
  end

  // Build the state block from the same words
  always_comb begin
    state_block              = '0;
    state_block.magic        = CtxMagic;
    state_block.version      = CtxVersion;
    state_block.direction    = 8'(job_rd.opcode);
    state_block.framing      = 8'(job_rd.framing);
    state_block.flags        = 8'(dp_rd.stream.ended);
    state_block.seq          = job_rd.seq + 1'b1;
    state_block.hist_len     = 32'(dp_rd.stream.hist_len);
    state_block.crc32        = dp_rd.crc32;
    state_block.adler32      = dp_rd.adler32;
    state_block.total_len    = dp_rd.stream.total_len;
    state_block.hist_adler32 = dp_rd.stream.hist_adler32;
    state_block.bit_count    = 8'(dp_rd.stream.bit_count);
    state_block.bits         = 8'(dp_rd.stream.bits);
    state_block.crc          = state_crc;
  end

  // Run the CRC over bytes 0 to 59, eight a cycle, while the first beat goes out
  assign crc_clear  = state_q && (state_word_q == '0);
  assign crc_valid  = state_q && (state_word_q < WordCntW'(StateWords));
  assign crc_word   = state_block[64*state_word_q[$clog2(StateWords)-1:0]+:64];
  assign crc_nbytes = (state_word_q == WordCntW'(StateWords - 1)) ? 4'(CheckedBytes % 8) : 4'd8;
  assign crc_ready  = (state_word_q == WordCntW'(StateWords + 1));

  abz_crc32 u_state_crc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (crc_clear),
      .seed_i  (32'd0),
      .valid_i (crc_valid),
      .data_i  (crc_word),
      .nbytes_i(crc_nbytes),
      .crc32_o (state_crc)
  );

  assign state_beat_valid = state_q && (!state_second_q || crc_ready);
  assign beat_take        = rec_valid_o && rec_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= 1'b0;
      state_second_q <= 1'b0;
      state_word_q   <= '0;
    end else begin
      if (state_q && !crc_ready) begin
        state_word_q <= state_word_q + 1'b1;
      end
      if (state_q && beat_take) begin
        state_second_q <= 1'b1;
        if (state_second_q) begin
          state_q <= 1'b0;
        end
      end
      if (load && load_state) begin
        state_q        <= 1'b1;
        state_second_q <= 1'b0;
        state_word_q   <= '0;
      end
    end
  end

  // Form the address a cycle after the choice, so the add does not follow the arbiter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_pend_q     <= 1'b0;
      addr_qid_q      <= '0;
      addr_slot_q     <= '0;
      addr_tag_q      <= '0;
      rec_req_valid_q <= 1'b0;
      rec_valid_q     <= 1'b0;
      rec_req_q       <= '0;
      rec_local_q     <= 1'b0;
      rec_ctx_fail_q  <= 1'b0;
    end else begin
      if (rec_req_ready_i) begin
        rec_req_valid_q <= 1'b0;
      end
      if (rec_ready_i) begin
        rec_valid_q <= 1'b0;
      end

      if (load) begin
        addr_pend_q    <= 1'b1;
        addr_qid_q     <= write_idx;
        addr_slot_q    <= slot_q[load_tag];
        addr_tag_q     <= load_tag;
        rec_valid_q    <= !load_state;
        rec_local_q    <= local_q[load_tag];
        rec_ctx_fail_q <= ctx_fail_q[load_tag] || state_fail_q[load_tag];
      end

      if (addr_pend_q) begin
        addr_pend_q     <= 1'b0;
        rec_req_valid_q <= 1'b1;
        rec_req_q       <= '0;
        rec_req_q.tag   <= addr_tag_q;
        if (state_q) begin
          rec_req_q.addr <= job_rd.ctx_addr;
          rec_req_q.len  <= len_t'(CtxStateBytes);
        end else begin
          rec_req_q.addr <= cfg_i[addr_qid_q].cq_base + (addr_t'(addr_slot_q) << CqeShift);
          rec_req_q.len  <= len_t'(CqeBytes);
        end
      end
    end
  end

  assign rec_req_valid_o = rec_req_valid_q;
  assign rec_req_o       = rec_req_q;
  assign rec_valid_o     = rec_valid_q || state_beat_valid;

  always_comb begin
    rec_o        = '0;
    rec_o.data   = AxiDataW'(cqe);
    rec_o.nbytes = BeatCntW'(CqeBytes);
    rec_o.last   = 1'b1;
    rec_o.err    = ErrNone;
    if (state_q) begin
      rec_o.data = state_second_q ? state_block[2*AxiDataW-1:AxiDataW] : state_block[AxiDataW-1:0];
      rec_o.nbytes = BeatCntW'(BeatBytes);
      rec_o.last = state_second_q;
    end
  end

  // Record and state block write responses
  assign rec_done_fire   = rec_done_valid_i && rec_done_ready_o;
  assign done_tag        = rec_done_i.tag;
  assign done_qid        = qid_q[done_tag];
  assign done_ok         = (rec_done_i.err == ErrNone);
  assign done_discard    = rec_mode_i[done_qid] == RecDiscard;
  assign done_state      = state_out_q[done_tag];
  assign rec_done_record = rec_done_fire && !done_state;

  always_comb begin
    order_pop  = discard_now;
    rec_ok_o   = '0;
    rec_fail_o = '0;
    discard_o  = discard_now;
    free_now   = '0;
    for (int q = 0; q < NumQueues; q++) begin
      if (discard_now[q]) begin
        free_now[order_head[q]] = 1'b1;
      end
    end
    if (rec_done_record) begin
      if (done_ok || done_discard) begin
        order_pop[done_qid] = 1'b1;
        free_now[done_tag]  = 1'b1;
      end
      if (done_ok) begin
        rec_ok_o[done_qid] = 1'b1;
      end else if (done_discard) begin
        discard_o[done_qid] = 1'b1;
      end else begin
        rec_fail_o[done_qid] = 1'b1;
      end
    end
  end

  assign rec_fail_slot_o = slot_q[done_tag];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_out_q <= '0;
    end else begin
      if (rec_done_fire) begin
        rec_out_q[done_qid] <= 1'b0;
      end
      if (load) begin
        rec_out_q[write_idx] <= 1'b1;
      end
    end
  end

  // Tag table control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q     <= '0;
      local_q      <= '0;
      dp_done_q    <= '0;
      wr_done_q    <= '0;
      rec_sent_q   <= '0;
      save_q       <= '0;
      ctx_done_q   <= '0;
      ctx_fail_q   <= '0;
      fail_q       <= '0;
      state_out_q  <= '0;
      state_done_q <= '0;
      state_fail_q <= '0;
    end else begin
      for (int t = 0; t < Tags; t++) begin
        if (free_now[t]) begin
          in_use_q[t] <= 1'b0;
        end
        if (load && load_tag == tag_t'(t)) begin
          if (load_state) begin
            state_out_q[t] <= 1'b1;
          end else begin
            rec_sent_q[t] <= 1'b1;
          end
        end
        if (rec_done_record && !done_ok && !done_discard && done_tag == tag_t'(t)) begin
          rec_sent_q[t] <= 1'b0;
        end
        if (rec_done_fire && done_state && done_tag == tag_t'(t)) begin
          state_out_q[t]  <= 1'b0;
          state_done_q[t] <= 1'b1;
          state_fail_q[t] <= !done_ok;
        end
        if (cdone_valid_i && cdone_ready_o && cdone_i.tag == tag_t'(t)) begin
          dp_done_q[t] <= 1'b1;
          if (cdone_i.err != ErrNone) begin
            fail_q[t] <= 1'b1;
          end
        end
        if (ddone_valid_i && ddone_ready_o && ddone_i.tag == tag_t'(t)) begin
          dp_done_q[t] <= 1'b1;
          if (ddone_i.err != ErrNone) begin
            fail_q[t] <= 1'b1;
          end
        end
        if (cwr_done_valid_i && cwr_done_ready_o && cwr_done_i.tag == tag_t'(t)) begin
          wr_done_q[t] <= 1'b1;
          if (cwr_done_i.err != ErrNone) begin
            fail_q[t] <= 1'b1;
          end
        end
        if (dwr_done_valid_i && dwr_done_ready_o && dwr_done_i.tag == tag_t'(t)) begin
          wr_done_q[t] <= 1'b1;
          if (dwr_done_i.err != ErrNone) begin
            fail_q[t] <= 1'b1;
          end
        end
        if (cctx_fire && cctx_done_i.tag == tag_t'(t)) begin
          ctx_done_q[t] <= 1'b1;
          if (cctx_done_i.err != ErrNone) begin
            ctx_fail_q[t] <= 1'b1;
            fail_q[t]     <= 1'b1;
          end
        end
        if (dctx_fire && dctx_done_i.tag == tag_t'(t)) begin
          ctx_done_q[t] <= 1'b1;
          if (dctx_done_i.err != ErrNone) begin
            ctx_fail_q[t] <= 1'b1;
            fail_q[t]     <= 1'b1;
          end
        end
        if (alloc_valid_i && alloc_i.tag == tag_t'(t)) begin
          in_use_q[t]     <= 1'b1;
          local_q[t]      <= alloc_i.local_job;
          dp_done_q[t]    <= 1'b0;
          wr_done_q[t]    <= 1'b0;
          rec_sent_q[t]   <= 1'b0;
          save_q[t]       <= alloc_i.save;
          ctx_done_q[t]   <= 1'b0;
          ctx_fail_q[t]   <= 1'b0;
          fail_q[t]       <= 1'b0;
          state_out_q[t]  <= 1'b0;
          state_done_q[t] <= 1'b0;
          state_fail_q[t] <= 1'b0;
        end
      end
    end
  end

  // Keep queue and slot of each tag in flops, because a record response reads them in the
  // cycle it arrives
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < Tags; t++) begin
      if (alloc_valid_i && alloc_i.tag == tag_t'(t)) begin
        qid_q[t]  <= alloc_i.qid;
        slot_q[t] <= alloc_i.slot;
      end
    end
  end

  // Offer only the tags a reduced build keeps
  always_comb begin
    tags_free_o = '0;
    for (int t = 0; t < Tags; t++) begin
      tags_free_o[t] = !in_use_q[t];
    end
  end

  assign rec_busy_o = rec_out_q;
  assign idle_o     = (in_use_q == '0) && stage_free;

  // Handshakes
  `ABZ_ASSERT_HANDSHAKE(RecReqHold_A, rec_req_valid_o, rec_req_ready_i, rec_req_o)
  `ABZ_ASSERT_HANDSHAKE(RecHold_A, rec_valid_o, rec_ready_i, rec_o)

  // Results only for live jobs, once each
  `ABZ_ASSERT(
      CdoneLive_A,
      cdone_valid_i |-> in_use_q[cdone_i.tag] && !local_q[cdone_i.tag] && !dp_done_q[cdone_i.tag])
  `ABZ_ASSERT(
      DdoneLive_A,
      ddone_valid_i |-> in_use_q[ddone_i.tag] && !local_q[ddone_i.tag] && !dp_done_q[ddone_i.tag])
  `ABZ_ASSERT(
      CwrDoneLive_A,
      cwr_done_valid_i |-> in_use_q[cwr_done_i.tag] && !local_q[cwr_done_i.tag] && !wr_done_q[cwr_done_i.tag])
  `ABZ_ASSERT(
      DwrDoneLive_A,
      dwr_done_valid_i |-> in_use_q[dwr_done_i.tag] && !local_q[dwr_done_i.tag] && !wr_done_q[dwr_done_i.tag])
  `ABZ_ASSERT(OneResultPerTag_A, cdone_valid_i && ddone_valid_i |-> cdone_i.tag != ddone_i.tag)
  `ABZ_ASSERT(OneWrDonePerTag_A,
              cwr_done_valid_i && dwr_done_valid_i |-> cwr_done_i.tag != dwr_done_i.tag)
  `ABZ_ASSERT(
      CctxDoneLive_A,
      cctx_done_valid_i |-> in_use_q[cctx_done_i.tag] && save_q[cctx_done_i.tag] && !ctx_done_q[cctx_done_i.tag])
  `ABZ_ASSERT(
      DctxDoneLive_A,
      dctx_done_valid_i |-> in_use_q[dctx_done_i.tag] && save_q[dctx_done_i.tag] && !ctx_done_q[dctx_done_i.tag])
  `ABZ_ASSERT(OneCtxDonePerTag_A,
              cctx_done_valid_i && dctx_done_valid_i |-> cctx_done_i.tag != dctx_done_i.tag)

  // Exactly one record per job
  `ABZ_ASSERT(WriteGrant_A, load |-> write_gnt[write_idx])
  `ABZ_ASSERT(AllocFreeTag_A, alloc_valid_i |-> !in_use_q[alloc_i.tag])
  `ABZ_ASSERT(OrderRoom_A, alloc_valid_i |-> order_in_ready[alloc_i.qid])
  `ABZ_ASSERT(RecordOncePerJob_A, load |-> complete[load_tag] && !rec_sent_q[load_tag])
  `ABZ_ASSERT(StateOncePerJob_A, load && load_state |-> !state_out_q[load_tag])
  `ABZ_ASSERT(
      RecDoneExpected_A,
      rec_done_valid_i |-> in_use_q[done_tag] && (rec_sent_q[done_tag] != state_out_q[done_tag]) && rec_out_q[done_qid] && order_head[done_qid] == done_tag)
  `ABZ_ASSERT(StateOnlyForGoodSave_A, state_q |-> !rec_valid_q && !rec_local_q)
  `ABZ_ASSERT(FreeOnlyFinished_A, (free_now & ~in_use_q) == '0 && (free_now & ~complete) == '0)
  `ABZ_ASSERT(FreeWrittenOrDiscarded_A, rec_done_record && done_ok |-> rec_sent_q[done_tag])
  `ABZ_COVER(StateWriteFailed_C, rec_done_fire && done_state && !done_ok)

  // Record words
  `ABZ_ASSERT(LoadQueueMatches_A, load |-> qid_q[load_tag] == write_idx)
  `ABZ_ASSERT(
      LoadNoResultWrite_A,
      load |-> !(cdone_valid_i && cdone_i.tag == load_tag) && !(ddone_valid_i && ddone_i.tag == load_tag) && !(cwr_done_valid_i && cwr_done_i.tag == load_tag) && !(dwr_done_valid_i && dwr_done_i.tag == load_tag) && !(cctx_done_valid_i && cctx_done_i.tag == load_tag) && !(dctx_done_valid_i && dctx_done_i.tag == load_tag))

endmodule
