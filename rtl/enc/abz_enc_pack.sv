// Output bit packer

`include "abz_assert.svh"

module abz_enc_pack
  import abz_pkg::*;
  import abz_enc_pkg::*;
#(
    parameter int unsigned OutDepth = EncOutDepth
) (
    input logic clk_i,
    input logic rst_ni,

    // Bits in stream order
    input logic     in_valid_i,
    input pack_in_t in_i,

    // Job end details, one per flush item
    input  logic        flush_valid_i,
    output logic        flush_ready_o,
    input  flush_info_t flush_i,

    // Output words and job results
    output logic                                   beat_valid_o,
    input  logic                                   beat_ready_i,
    output beat_t                                  beat_o,
    output logic      [    $clog2(OutDepth+1)-1:0] out_count_o,
    output logic                                   done_valid_o,
    input  logic                                   done_ready_i,
    output job_done_t                              done_o,
    output logic      [$clog2(EncDoneDepth+1)-1:0] done_count_o
);

  `ABZ_ASSERT_RESET_SEEN
  localparam int unsigned FillW = PackBitsW + 1;

  logic [    PackW-1:0] acc_q;
  logic [PackBitsW-1:0] fill_q;
  err_e                 err_q;
  len_t                 bytes_q;

  logic [  2*PackW-1:0] joined;
  logic [    FillW-1:0] new_fill;
  logic [PackBitsW-1:0] add_bits;
  logic                 is_data;
  logic                 is_flush;
  logic                 keep;
  err_e                 job_err;
  logic [ BeatCntW-1:0] last_bytes;

  assign is_flush = in_valid_i && (in_i.kind == ItemFlush);
  assign is_data  = in_valid_i && !is_flush;

  // Drop everything after the first error of the job
  assign keep     = is_data && (err_q == ErrNone) && !in_i.err_ecc;

  always_comb begin
    add_bits = (in_i.kind == ItemAlign) ? PackBitsW'(3'(-fill_q[2:0])) : in_i.nbits;
    joined   = {PackW'(0), acc_q} |
        ({PackW'(0), ((in_i.kind == ItemAlign) ? PackW'(0) : in_i.data)} << fill_q);
    new_fill = FillW'(fill_q) + FillW'(add_bits);
  end

  assign job_err    = (err_q != ErrNone) ? err_q : flush_i.err;
  assign last_bytes = BeatCntW'(fill_q >> 3);

  // Beat out
  beat_t beat;
  logic  beat_push;
  logic  beat_room;

  always_comb begin
    beat      = '0;
    beat_push = 1'b0;
    if (keep && (new_fill > FillW'(PackW))) begin
      beat_push   = 1'b1;
      beat.data   = joined[PackW-1:0];
      beat.nbytes = BeatCntW'(BeatBytes);
    end else if (is_flush) begin
      beat_push = 1'b1;
      beat.last = 1'b1;
      if (job_err != ErrNone) begin
        beat.err = job_err;
      end else begin
        beat.data   = acc_q;
        beat.nbytes = last_bytes;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q   <= '0;
      fill_q  <= '0;
      err_q   <= ErrNone;
      bytes_q <= '0;
    end else if (is_flush) begin
      acc_q   <= '0;
      fill_q  <= '0;
      err_q   <= ErrNone;
      bytes_q <= '0;
    end else if (is_data) begin
      if (keep) begin
        if (new_fill > FillW'(PackW)) begin
          acc_q   <= joined[2*PackW-1:PackW];
          fill_q  <= PackBitsW'(new_fill - FillW'(PackW));
          bytes_q <= bytes_q + len_t'(BeatBytes);
        end else begin
          acc_q  <= joined[PackW-1:0];
          fill_q <= PackBitsW'(new_fill);
        end
      end else if (in_i.err_ecc && (err_q == ErrNone)) begin
        err_q <= ErrEccUncorr;
      end
    end
  end

  abz_fifo_ram #(
      .T    (beat_t),
      .Depth(OutDepth)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_push),
      .in_ready_o (beat_room),
      .in_data_i  (beat),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o (beat_o),
      .count_o    (out_count_o)
  );

  // Job result
  job_done_t done;
  logic      done_room;

  always_comb begin
    done                  = '0;
    done.tag              = flush_i.tag;
    done.err              = job_err;
    done.bytes_consumed   = flush_i.totals.bytes_consumed;
    done.bytes_produced   = bytes_q + ((job_err == ErrNone) ? len_t'(last_bytes) : '0);
    done.crc32            = flush_i.totals.crc32;
    done.adler32          = flush_i.totals.adler32;
    done.stream.total_len = flush_i.total_len;
  end

  assign flush_ready_o = is_flush;

  // Keep the four results in flops, which take less area than the four macros of their width
  abz_fifo #(
      .T    (job_done_t),
      .Depth(EncDoneDepth)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (is_flush),
      .in_ready_o (done_room),
      .in_data_i  (done),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o (done_o),
      .count_o    (done_count_o)
  );

  // Checks
  `ABZ_ASSERT(BeatRoom_A, beat_push |-> beat_room)
  `ABZ_ASSERT(DoneRoom_A, is_flush |-> done_room)
  `ABZ_ASSERT(FlushInfo_A, is_flush |-> flush_valid_i)
  `ABZ_ASSERT(FillRange_A, fill_q <= PackBitsW'(PackW))
  `ABZ_ASSERT(ItemBits_A, is_data |-> in_i.nbits <= PackBitsW'(PackW))
  `ABZ_ASSERT(FlushAligned_A, is_flush && job_err == ErrNone |-> fill_q[2:0] == '0)
  `ABZ_ASSERT(BlockBitPosition_A, keep && in_i.check_pos |-> fill_q[2:0] == in_i.bitpos)
  `ABZ_ASSERT_HANDSHAKE(BeatHandshake_A, beat_valid_o, beat_ready_i, beat_o)
  `ABZ_ASSERT_HANDSHAKE(DoneHandshake_A, done_valid_o, done_ready_i, done_o)

endmodule
