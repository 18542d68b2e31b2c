// Decompressor source byte buffer

`include "abz_assert.svh"

module abz_inf_src
  import abz_pkg::*;
  import abz_inflate_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         src_valid_i,
    output logic         src_ready_o,
    input  beat_t        src_i,
    input  logic         start_i,
    input  logic         take_i,
    output logic  [63:0] bytes_o,
    output logic  [ 3:0] avail_o,
    output logic         exhausted_o,
    output err_e         err_o,
    output len_t         total_o
);

  `ABZ_ASSERT_RESET_SEEN
  localparam int unsigned BufBytes = 2 * BeatBytes;
  localparam int unsigned CountW = $clog2(BufBytes + 1);

  // Flops, as the buffer shifts down by up to eight bytes in every cycle
  logic [8*BufBytes-1:0] buf_q;
  logic [8*BufBytes-1:0] buf_d;
  logic [    CountW-1:0] count_q;
  logic [    CountW-1:0] count_d;
  logic                  seen_last_q;
  err_e                  err_q;
  len_t                  total_q;
  logic [    CountW-1:0] taken;
  logic [    CountW-1:0] insert_at;
  logic                  load;
  logic [8*BufBytes-1:0] base;
  logic [8*BufBytes-1:0] beat_placed;
  logic [8*BufBytes-1:0] keep;

  // Offer up to eight bytes from the bottom
  always_comb begin
    avail_o = (count_q >= CountW'(RefillBytes)) ? 4'(RefillBytes) : 4'(count_q);
    bytes_o = buf_q[63:0];
    for (int unsigned b = 0; b < RefillBytes; b++) begin
      if (4'(b) >= avail_o) bytes_o[8*b+:8] = 8'd0;
    end
  end

  // Load a beat while the upper half is free. Loading waits for start_i, so a job's
  // beats are never counted against the job before it.
  assign src_ready_o = !seen_last_q && (count_q <= CountW'(BeatBytes));
  assign load        = src_valid_i && src_ready_o;

  always_comb begin
    taken       = take_i ? CountW'(avail_o) : '0;
    insert_at   = count_q - taken;
    base        = take_i ? (buf_q >> 64) : buf_q;
    beat_placed = '0;
    unique case (insert_at[CountW-1:3])
      4'd0: beat_placed = {{(8 * BufBytes - AxiDataW) {1'b0}}, src_i.data};
      4'd1: beat_placed = {{(8 * BufBytes - AxiDataW - 64) {1'b0}}, src_i.data, 64'd0};
      4'd2: beat_placed = {{(8 * BufBytes - AxiDataW - 128) {1'b0}}, src_i.data, 128'd0};
      4'd3: beat_placed = {{(8 * BufBytes - AxiDataW - 192) {1'b0}}, src_i.data, 192'd0};
      default: beat_placed = {src_i.data, 256'd0};
    endcase
    // Drop whatever lies above the valid bytes, such as the tail of a job's last beat
    keep    = {(8 * BufBytes) {1'b1}} >> {CountW'(BufBytes) - insert_at, 3'd0};
    buf_d   = load ? ((base & keep) | beat_placed) : base;
    count_d = load ? (insert_at + CountW'(src_i.nbytes)) : insert_at;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_q       <= '0;
      count_q     <= '0;
      seen_last_q <= 1'b1;
      err_q       <= ErrNone;
      total_q     <= '0;
    end else begin
      buf_q   <= buf_d;
      count_q <= count_d;
      if (start_i) begin
        seen_last_q <= 1'b0;
        err_q       <= ErrNone;
        total_q     <= '0;
      end else if (load) begin
        seen_last_q <= src_i.last;
        total_q     <= total_q + len_t'(src_i.nbytes);
        if (src_i.last) err_q <= src_i.err;
      end
    end
  end

  assign exhausted_o = seen_last_q && (count_q == '0);
  assign err_o       = err_q;
  assign total_o     = total_q;

  // Checks
  `ABZ_ASSERT_HANDSHAKE(SrcHold_A, src_valid_i, src_ready_o, src_i)
  `ABZ_ASSERT(SrcCountRange_A, count_q <= CountW'(BufBytes))
  `ABZ_ASSERT(SrcFullBeats_A, load && !src_i.last |-> src_i.nbytes == BeatCntW'(BeatBytes))
  `ABZ_ASSERT(SrcAligned_A, !seen_last_q |-> count_q[2:0] == 3'd0)
  `ABZ_ASSERT(SrcNoStartWhileBusy_A, start_i |-> count_q == '0 && !load)

endmodule
