// DMA context write client

module abz_dma_wr_ctx
  import abz_pkg::*;
  import abz_dma_pkg::*;
#(
    parameter int unsigned WDepth     = 8,
    parameter int unsigned TrackDepth = MaxWrOutstanding
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    // history save of each job
    input  logic       req_valid_i,
    output logic       req_ready_o,
    input  ctx_req_t   req_i,
    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  beat_t      in_i,
    // bursts, issued on AW or dropped
    output logic       aw_req_o,
    output logic       aw_drop_o,
    input  logic       aw_gnt_i,
    output burst_req_t aw_o,
    output logic       w_valid_o,
    input  logic       w_ready_i,
    output wr_beat_t   w_o,
    // write responses of this client's ID
    input  logic       b_valid_i,
    input  logic       b_err_i,
    // one result per save
    output logic       done_valid_o,
    input  logic       done_ready_i,
    output wr_done_t   done_o,
    output logic       idle_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned HistLenW = $clog2(CtxHistBytes + 1);

  typedef logic [HistLenW-1:0] hist_len_t;

  hist_len_t hist_len;
  buf_req_t  chan_req;
  logic      walk_valid;
  logic      walk_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // The walk request repeats the channel request, of which only the address and length count
  buf_req_t  walk;
  /* verilator lint_on UNUSEDSIGNAL */
  extent_t   ext;
  logic      ext_valid_q;
  logic      ext_ready;
  extent_t   ext_q;

  // Clamp the length to the history area
  assign hist_len = (req_i.len > DictLenW'(CtxHistBytes)) ? hist_len_t'(CtxHistBytes)
                                                         : hist_len_t'(req_i.len);

  assign chan_req.tag      = req_i.tag;
  assign chan_req.addr     = req_i.addr;
  assign chan_req.len      = len_t'(hist_len);
  assign chan_req.sg       = 1'b0;
  assign chan_req.sg_count = '0;

  // Place the history so that it ends at the end of the area
  assign ext.addr = walk.addr + addr_t'(CtxBytes) - addr_t'(walk.len);
  assign ext.len  = walk.len;
  assign ext.last = 1'b1;
  assign ext.err  = ErrNone;

  abz_dma_wr_chan #(
      .WDepth    (WDepth),
      .TrackDepth(TrackDepth)
  ) u_chan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (req_valid_i),
      .req_ready_o (req_ready_o),
      .req_i       (chan_req),
      .walk_valid_o(walk_valid),
      .walk_ready_i(walk_ready),
      .walk_o      (walk),
      .ext_valid_i (ext_valid_q),
      .ext_ready_o (ext_ready),
      .ext_i       (ext_q),
      .in_valid_i  (in_valid_i),
      .in_ready_o  (in_ready_o),
      .in_i        (in_i),
      .aw_req_o    (aw_req_o),
      .aw_drop_o   (aw_drop_o),
      .aw_gnt_i    (aw_gnt_i),
      .aw_o        (aw_o),
      .w_valid_o   (w_valid_o),
      .w_ready_i   (w_ready_i),
      .w_o         (w_o),
      .b_valid_i   (b_valid_i),
      .b_err_i     (b_err_i),
      .done_valid_o(done_valid_o),
      .done_ready_i(done_ready_i),
      .done_o      (done_o),
      .idle_o      (idle_o)
  );

  // Hold the extent for the channel, which takes it a cycle after the request
  assign walk_ready = !ext_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_valid_q <= 1'b0;
      ext_q       <= '0;
    end else if (walk_valid && walk_ready) begin
      ext_valid_q <= 1'b1;
      ext_q       <= ext;
    end else if (ext_ready) begin
      ext_valid_q <= 1'b0;
    end
  end

  // Checks

`ifndef SYNTHESIS
  addr_t area_lo_q;

  // Keep the history area of the save in progress
  always_ff @(posedge clk_i) begin
    if (req_valid_i && req_ready_o) begin
      area_lo_q <= req_i.addr + addr_t'(CtxStateBytes);
    end
  end

  `ABZ_ASSERT(ExtInArea_A, ext_valid_q |-> ext_q.addr >= area_lo_q)
  `ABZ_ASSERT(ExtEndsArea_A,
              ext_valid_q |-> ext_q.addr + addr_t'(ext_q.len) == area_lo_q + addr_t'(CtxHistBytes))
`endif
  `ABZ_ASSERT_HANDSHAKE(ReqHold_A, req_valid_i, req_ready_o, req_i)
  `ABZ_COVER(HistWriteFailed_C, done_valid_o && done_ready_i && (done_o.err != ErrNone))

endmodule
