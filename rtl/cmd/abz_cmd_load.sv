// Stream context load

module abz_cmd_load
  import abz_pkg::*;
  import abz_cmd_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Queue heads
    input  logic       [NumQueues-1:0] dispatch_ok_i,
    input  head_t      [NumQueues-1:0] head_i,
    // State block reads through the descriptor client
    output logic                       req_valid_o,
    input  logic                       req_ready_i,
    output addr_t                      req_addr_o,
    input  logic                       state_valid_i,
    input  beat_t                      state_i,
    // Loaded heads, one slot per datapath
    output logic       [NumQueues-1:0] ready_o,
    output logic       [NumQueues-1:0] failed_o,
    output load_slot_t                 comp_slot_o,
    output load_slot_t                 decomp_slot_o,
    output logic       [NumQueues-1:0] busy_o,
    output logic                       idle_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned StateWords = CtxStateBytes / 8;
  localparam int unsigned CheckedBytes = CtxStateBytes - 4;
  localparam int unsigned WordCntW = $clog2(StateWords + 3);
  localparam int unsigned SlotComp = 0;
  localparam int unsigned SlotDecomp = 1;

  typedef enum logic [2:0] {
    StIdle,
    StRequest,
    StData,
    StCrc,
    StCheck
  } state_e;

  state_e                         state_q;
  qid_t                           qid_q;
  logic                           target_q;
  opcode_e                        opcode_q;
  framing_e                       framing_q;
  logic       [             31:0] seq_q;
  addr_t                          ctx_addr_q;
  logic       [2*BeatBytes*8-1:0] block_q;
  logic                           second_q;
  logic                           read_err_q;
  logic       [     WordCntW-1:0] word_q;

  load_slot_t [              1:0] slots_q;

  logic       [    NumQueues-1:0] want;
  logic       [    NumQueues-1:0] gnt;
  qid_t                           gnt_idx;
  logic                           pick;
  logic       [    NumQueues-1:0] head_slot;

  logic                           crc_clear;
  logic                           crc_valid;
  logic       [             63:0] crc_word;
  logic       [              3:0] crc_nbytes;
  logic       [             31:0] crc;

  // The reserved bytes are covered by the CRC alone
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_state_t                     block;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [             31:0] hist_limit;
  logic                           block_bad;
  logic                           keep;
  load_slot_t                     result;

  // Datapath slot of each head
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      head_slot[q] = (head_i[q].kind == KindDecompress);
      want[q] = dispatch_ok_i[q] && head_i[q].cont && (head_i[q].err == ErrNone)
          && !slots_q[head_slot[q]].valid;
    end
  end

  // Choose the next queue to load
  abz_rr_arb #(
      .N(NumQueues)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (want),
      .advance_i(pick),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  assign pick       = (state_q == StIdle) && (want != '0);

  // Feed bytes 0 to 59 of the block, eight a cycle
  assign crc_clear  = (state_q == StCrc) && (word_q == '0);
  assign crc_valid  = (state_q == StCrc) && (word_q < WordCntW'(StateWords));
  assign crc_word   = block_q[64*word_q[$clog2(StateWords)-1:0]+:64];
  assign crc_nbytes = (word_q == WordCntW'(StateWords - 1)) ? 4'(CheckedBytes % 8) : 4'd8;

  abz_crc32 u_crc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (crc_clear),
      .seed_i  (32'd0),
      .valid_i (crc_valid),
      .data_i  (crc_word),
      .nbytes_i(crc_nbytes),
      .crc32_o (crc)
  );

  // Check the block against the descriptor
  assign block = ctx_state_t'(block_q);
  assign hist_limit = (opcode_q == OpCompress) ? 32'(CompHistMax) : 32'(DecompHistMax);

  assign block_bad = (block.magic != CtxMagic) || (block.version != CtxVersion)
      || (block.crc != crc) || (block.direction != 8'(opcode_q))
      || (block.framing != 8'(framing_q)) || (block.seq != seq_q)
      || (block.hist_len > hist_limit) || block.flags[CtxFlagEnded]
      || (block.bit_count > 8'd7) || ((opcode_q == OpCompress) && (block.bit_count != '0));

  // Keep the result only while the job can still be dispatched
  assign keep = (state_q == StCheck) && dispatch_ok_i[qid_q];

  always_comb begin
    result              = '0;
    result.valid        = 1'b1;
    result.qid          = qid_q;
    result.err          = read_err_q ? ErrDictRead : (block_bad ? ErrCtx : ErrNone);
    result.hist.addr    = ctx_addr_q + addr_t'(CtxBytes) - addr_t'(block.hist_len[DictLenW-1:0]);
    result.hist.len     = block.hist_len[DictLenW-1:0];
    result.crc32        = block.crc32;
    result.adler32      = block.adler32;
    result.total_len    = block.total_len;
    result.hist_adler32 = block.hist_adler32;
    result.bit_count    = block.bit_count[2:0];
    result.bits         = block.bits[6:0] & ~(7'h7f << block.bit_count[2:0]);
  end

  // Sequence the read, the CRC and the check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= StIdle;
      qid_q      <= '0;
      target_q   <= 1'b0;
      opcode_q   <= OpNop;
      framing_q  <= FrameRaw;
      seq_q      <= '0;
      ctx_addr_q <= '0;
      block_q    <= '0;
      second_q   <= 1'b0;
      read_err_q <= 1'b0;
      word_q     <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (pick) begin
            state_q    <= StRequest;
            qid_q      <= gnt_idx;
            target_q   <= head_slot[gnt_idx];
            opcode_q   <= head_i[gnt_idx].opcode;
            framing_q  <= head_i[gnt_idx].framing;
            seq_q      <= head_i[gnt_idx].stream_seq;
            ctx_addr_q <= head_i[gnt_idx].dict.addr;
            second_q   <= 1'b0;
            read_err_q <= 1'b0;
            word_q     <= '0;
          end
        end
        StRequest: begin
          if (req_ready_i) begin
            state_q <= StData;
          end
        end
        StData: begin
          if (state_valid_i) begin
            if (second_q) begin
              block_q[2*BeatBytes*8-1:BeatBytes*8] <= state_i.data;
            end else begin
              block_q[BeatBytes*8-1:0] <= state_i.data;
            end
            second_q <= 1'b1;
            // Fail a read that errs, comes short or ends after one beat
            if ((state_i.err != ErrNone) || (state_i.nbytes != BeatCntW'(BeatBytes))
                || (state_i.last != second_q)) begin
              read_err_q <= 1'b1;
            end
            if (state_i.last) begin
              state_q <= StCrc;
            end
          end
        end
        StCrc: begin
          word_q <= word_q + 1'b1;
          if (word_q == WordCntW'(StateWords + 1)) begin
            state_q <= StCheck;
          end
        end
        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  // Hold each result until its job is dispatched or can no longer be
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (slots_q[s].valid && !dispatch_ok_i[slots_q[s].qid]) begin
          slots_q[s].valid <= 1'b0;
        end
      end
      if (keep) begin
        slots_q[target_q] <= result;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      ready_o[q] = slots_q[head_slot[q]].valid && (slots_q[head_slot[q]].qid == qid_t'(q))
          && (slots_q[head_slot[q]].err == ErrNone);
      failed_o[q] = slots_q[head_slot[q]].valid && (slots_q[head_slot[q]].qid == qid_t'(q))
          && (slots_q[head_slot[q]].err != ErrNone);
      busy_o[q] = (state_q != StIdle) && (qid_q == qid_t'(q));
    end
  end

  assign req_valid_o   = (state_q == StRequest);
  assign req_addr_o    = ctx_addr_q;
  assign comp_slot_o   = slots_q[SlotComp];
  assign decomp_slot_o = slots_q[SlotDecomp];
  assign idle_o        = (state_q == StIdle);

  `ABZ_ASSERT(GrantRequested_A, pick |-> gnt[gnt_idx] && want[gnt_idx])
  `ABZ_ASSERT(BeatsOnlyWhenReading_A, state_valid_i |-> state_q == StData)
  `ABZ_ASSERT(OneLoadPerQueue_A, $onehot0(busy_o))
  `ABZ_ASSERT(SlotsApart_A,
              slots_q[0].valid && slots_q[1].valid |-> slots_q[0].qid != slots_q[1].qid)
  `ABZ_ASSERT(LoadOnlyIdleQueue_A, pick |-> dispatch_ok_i[gnt_idx] && head_i[gnt_idx].wait_idle)
  `ABZ_ASSERT(CtxAddrAligned_A, req_valid_o |-> req_addr_o[$clog2(CtxStateBytes)-1:0] == '0)
  `ABZ_STATIC_ASSERT(CheckedBytesFit_A, CheckedBytes % 8 == 4)

`ifndef SYNTHESIS
  logic [9:0] cause;
  logic       checked;

  // Name each check that fails a loaded block
  assign cause = {
    (opcode_q == OpCompress) && (block.bit_count != '0),
    block.bit_count > 8'd7,
    block.flags[CtxFlagEnded],
    block.hist_len > hist_limit,
    block.seq != seq_q,
    block.framing != 8'(framing_q),
    block.direction != 8'(opcode_q),
    block.crc != crc,
    block.version != CtxVersion,
    block.magic != CtxMagic
  };
  assign checked = keep && !read_err_q;

  // Each CTX cause alone, so that no other check stands in for it
  `ABZ_COVER(CtxMagic_C, checked && cause == 10'b00_0000_0001)
  `ABZ_COVER(CtxVersion_C, checked && cause == 10'b00_0000_0010)
  `ABZ_COVER(CtxCrc_C, checked && cause == 10'b00_0000_0100)
  `ABZ_COVER(CtxDirection_C, checked && cause == 10'b00_0000_1000)
  `ABZ_COVER(CtxFraming_C, checked && cause == 10'b00_0001_0000)
  `ABZ_COVER(CtxSeq_C, checked && cause == 10'b00_0010_0000)
  `ABZ_COVER(CtxHistLen_C, checked && cause == 10'b00_0100_0000)
  `ABZ_COVER(CtxEnded_C, checked && cause == 10'b00_1000_0000)
  `ABZ_COVER(CtxBitCount_C, checked && cause == 10'b01_0000_0000)
  `ABZ_COVER(CtxCompressBits_C, checked && cause == 10'b10_0000_0000)

  // Loads that pass with a full history, and a failed read of the block
  `ABZ_COVER(LoadFullWindow_C,
             checked && !block_bad && (opcode_q == OpCompress) && (block.hist_len == hist_limit))
  `ABZ_COVER(LoadFullHistory_C,
             checked && !block_bad && (opcode_q == OpDecompress) && (block.hist_len == hist_limit))
  `ABZ_COVER(LoadReadFailed_C, keep && read_err_q)
`endif

endmodule
