// DMA read stream packer

module abz_dma_rd_pack
  import abz_pkg::*;
  import abz_dma_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     item_valid_i,
    output logic     item_ready_o,
    input  rd_item_t item_i,
    input  logic     flush_i,
    output logic     out_valid_o,
    input  logic     out_ready_i,
    output beat_t    out_o,
    output logic     err_abort_o,
    output logic     job_done_o,
    output logic     idle_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned FillW = BeatOffW;
  localparam int unsigned SumW = BeatOffW + 1;

  logic  [AxiDataW-1:0] res_q;
  logic  [AxiDataW-1:0] res_d;
  logic  [   FillW-1:0] fill_q;
  logic  [   FillW-1:0] fill_d;
  logic                 drain_q;
  logic                 drain_d;
  logic                 flushed_q;
  logic                 flushed_d;
  logic                 tail_q;
  logic                 tail_d;
  logic                 out_valid_q;
  logic                 out_valid_d;
  beat_t                out_q;
  beat_t                out_d;

  logic                 can_emit;
  logic                 take;
  logic  [   FillW-1:0] shift;
  logic  [AxiDataW-1:0] rotated;
  logic  [AxiDataW-1:0] keep_mask;
  logic  [AxiDataW-1:0] merged;
  logic  [    SumW-1:0] sum;

  assign can_emit = !out_valid_q || out_ready_i;

  // Rotate the memory beat so its first stream byte lands at the fill point
  assign shift    = item_i.lo - fill_q;
  assign rotated  = AxiDataW'({item_i.data, item_i.data} >> {shift, 3'b000});
  assign sum      = SumW'(fill_q) + SumW'(item_i.nbytes);

  always_comb begin
    keep_mask = '0;
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      keep_mask[8*b+:8] = {8{b < int'(fill_q)}};
    end
  end

  assign merged = (res_q & keep_mask) | (rotated & ~keep_mask);

  // Accept an item only when its output beat, if any, has room
  always_comb begin
    if (tail_q) begin
      item_ready_o = 1'b0;
    end else if (drain_q) begin
      item_ready_o = !(flushed_q && item_i.last) || can_emit;
    end else if (!item_i.term && (item_i.err == ErrNone) && !item_i.last
                 && (sum < SumW'(BeatBytes))) begin
      item_ready_o = 1'b1;
    end else begin
      item_ready_o = can_emit;
    end
  end

  assign take = item_valid_i && item_ready_o;

  always_comb begin
    res_d       = res_q;
    fill_d      = fill_q;
    drain_d     = drain_q;
    flushed_d   = flushed_q;
    tail_d      = tail_q;
    out_valid_d = out_valid_q && !out_ready_i;
    out_d       = out_q;
    err_abort_o = 1'b0;
    job_done_o  = 1'b0;

    if (tail_q && can_emit) begin
      // Send the bytes left over from the last item
      out_valid_d  = 1'b1;
      out_d.data   = res_q;
      out_d.nbytes = BeatCntW'(fill_q);
      out_d.last   = 1'b1;
      out_d.err    = ErrNone;
      fill_d       = '0;
      tail_d       = 1'b0;
    end else if (take && drain_q) begin
      // Drop the rest of a failed or abandoned job, ending an abandoned one with an empty
      // beat so that the output knows where the job stops
      if (item_i.last) begin
        drain_d    = 1'b0;
        flushed_d  = 1'b0;
        job_done_o = 1'b1;
        if (flushed_q) begin
          out_valid_d  = 1'b1;
          out_d.nbytes = '0;
          out_d.last   = 1'b1;
          out_d.err    = ErrNone;
        end
      end
    end else if (take && ((item_i.err != ErrNone) || item_i.term)) begin
      // End the stream, handing over the bytes before the failed beat
      out_valid_d  = 1'b1;
      out_d.data   = res_q;
      out_d.nbytes = BeatCntW'(fill_q);
      out_d.last   = 1'b1;
      out_d.err    = item_i.err;
      fill_d       = '0;
      if (item_i.last) begin
        job_done_o = 1'b1;
      end else begin
        drain_d     = 1'b1;
        err_abort_o = 1'b1;
      end
    end else if (take) begin
      // Pack the item behind the bytes already held
      if (sum < SumW'(BeatBytes)) begin
        res_d  = merged;
        fill_d = FillW'(sum);
        if (item_i.last) begin
          out_valid_d  = 1'b1;
          out_d.data   = merged;
          out_d.err    = ErrNone;
          out_d.nbytes = BeatCntW'(sum);
          out_d.last   = 1'b1;
          fill_d       = '0;
        end
      end else begin
        out_valid_d  = 1'b1;
        out_d.data   = merged;
        out_d.err    = ErrNone;
        out_d.nbytes = BeatCntW'(BeatBytes);
        out_d.last   = item_i.last && (sum == SumW'(BeatBytes));
        res_d        = rotated;
        fill_d       = FillW'(sum - SumW'(BeatBytes));
        if (item_i.last && (sum != SumW'(BeatBytes))) begin
          tail_d = 1'b1;
        end
      end
      if (item_i.last) begin
        job_done_o = 1'b1;
      end
    end

    // Abandon the current job on request
    if (flush_i) begin
      drain_d   = 1'b1;
      flushed_d = 1'b1;
      fill_d    = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q      <= '0;
      drain_q     <= 1'b0;
      flushed_q   <= 1'b0;
      tail_q      <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      fill_q      <= fill_d;
      drain_q     <= drain_d;
      flushed_q   <= flushed_d;
      tail_q      <= tail_d;
      out_valid_q <= out_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    res_q <= res_d;
    out_q <= out_d;
  end

  assign out_valid_o = out_valid_q;
  assign out_o       = out_q;
  assign idle_o      = !out_valid_q && !tail_q && !drain_q && (fill_q == '0);

  `ABZ_ASSERT_HANDSHAKE(OutHold_A, out_valid_o, out_ready_i, out_o)
  `ABZ_ASSERT_HANDSHAKE(ItemHold_A, item_valid_i, item_ready_o, item_i)
  `ABZ_ASSERT(
      ItemBytesInBeat_A,
      item_valid_i && !item_i.term |-> (SumW'(item_i.lo) + SumW'(item_i.nbytes)) <= SumW'(BeatBytes))
  `ABZ_ASSERT(TermIsLast_A, item_valid_i && item_i.term |-> item_i.last)
  `ABZ_ASSERT(OutFullUnlessLast_A,
              out_valid_o && !out_o.last |-> out_o.nbytes == BeatCntW'(BeatBytes))
  `ABZ_ASSERT(TailNotDraining_A, tail_q |-> !drain_q)
  `ABZ_ASSERT(FlushedDraining_A, flushed_q |-> drain_q)

endmodule
