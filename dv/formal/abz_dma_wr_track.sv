// Write burst tracker

module abz_dma_wr_track
  import abz_pkg::*;
#(
    parameter int unsigned QueueDepth = 8,
    parameter int unsigned NumIds = 3,
    parameter int unsigned CmpW = AxiAddrW,
    localparam int unsigned QueueCntW = $clog2(QueueDepth + 1),
    localparam int unsigned QueuePtrW = $clog2(QueueDepth),
    localparam int unsigned IdxW = $clog2(NumIds)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // destination of each ID, loaded when a job names it
    input  logic  [   NumIds-1:0] dst_load_i,
    input  addr_t [   NumIds-1:0] dst_addr_i,
    input  len_t  [   NumIds-1:0] dst_len_i,
    // AXI write address and data
    input  logic                  awvalid_i,
    input  logic                  awready_i,
    input  logic  [   AxiIdW-1:0] awid_i,
    input  addr_t                 awaddr_i,
    input  logic  [  AxiLenW-1:0] awlen_i,
    input  logic                  wvalid_i,
    input  logic                  wready_i,
    input  logic  [ AxiStrbW-1:0] wstrb_i,
    // what the next W beat must look like
    output logic  [QueueCntW-1:0] queue_count_o,
    output logic  [     IdxW-1:0] w_id_o,
    output logic                  w_last_o,
    output logic  [ AxiStrbW-1:0] w_allowed_o,
    output logic                  w_after_prev_o
);

  localparam int unsigned BeatOffW = $clog2(BeatBytes);
  localparam int unsigned OffW = BeatOffW + 1;

  typedef logic [CmpW-1:0] cmp_addr_t;

  typedef struct packed {
    logic [IdxW-1:0]    id;
    cmp_addr_t          addr;
    logic [AxiLenW-1:0] len;
  } aw_entry_t;

  aw_entry_t                 queue_q   [QueueDepth];
  logic      [QueuePtrW-1:0] wr_ptr_q;
  logic      [QueuePtrW-1:0] rd_ptr_q;
  logic      [QueueCntW-1:0] count_q;
  logic      [  AxiLenW-1:0] beat_q;
  cmp_addr_t [   NumIds-1:0] lo_q;
  cmp_addr_t [   NumIds-1:0] hi_q;
  logic      [   NumIds-1:0] seen_q;
  cmp_addr_t [   NumIds-1:0] prev_q;
  aw_entry_t                 head;
  cmp_addr_t                 beat_addr;
  logic      [     OffW-1:0] lo_off;
  logic      [     OffW-1:0] hi_off;
  logic                      aw_take;
  logic                      w_take;

  assign aw_take       = awvalid_i && awready_i;
  assign w_take        = wvalid_i && wready_i;
  assign head          = queue_q[rd_ptr_q];
  assign beat_addr     = head.addr + (cmp_addr_t'(beat_q) << BeatOffW);

  assign queue_count_o = count_q;
  assign w_id_o        = head.id;
  assign w_last_o      = (beat_q == head.len);

  // Find the lanes of this beat inside the destination
  always_comb begin
    lo_off = '0;
    hi_off = OffW'(BeatBytes);
    if (lo_q[head.id] > beat_addr) begin
      lo_off = ((lo_q[head.id] - beat_addr) >= cmp_addr_t'(BeatBytes)) ? OffW'(BeatBytes)
                                                                 : OffW'(lo_q[head.id] - beat_addr);
    end
    if (hi_q[head.id] <= beat_addr) begin
      hi_off = '0;
    end else if ((hi_q[head.id] - beat_addr) < cmp_addr_t'(BeatBytes)) begin
      hi_off = OffW'(hi_q[head.id] - beat_addr);
    end
    for (int unsigned b = 0; b < AxiStrbW; b++) begin
      w_allowed_o[b] = (OffW'(b) >= lo_off) && (OffW'(b) < hi_off);
    end
  end

  assign w_after_prev_o = !seen_q[head.id] || (beat_addr > prev_q[head.id]);

  // Queue the accepted bursts in AW order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      beat_q   <= '0;
      lo_q     <= '0;
      hi_q     <= '0;
      seen_q   <= '0;
      prev_q   <= '0;
    end else begin
      if (aw_take) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (w_take && w_last_o) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + QueueCntW'(aw_take) - QueueCntW'(w_take && w_last_o);
      if (w_take) begin
        beat_q <= w_last_o ? '0 : beat_q + 1'b1;
        if (wstrb_i != '0) begin
          seen_q[head.id] <= 1'b1;
          prev_q[head.id] <= beat_addr;
        end
      end
      for (int unsigned i = 0; i < NumIds; i++) begin
        if (dst_load_i[i]) begin
          lo_q[i]   <= cmp_addr_t'(dst_addr_i[i]);
          hi_q[i]   <= cmp_addr_t'(dst_addr_i[i] + addr_t'(dst_len_i[i]));
          seen_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      queue_q[wr_ptr_q] <= '{id: IdxW'(awid_i), addr: cmp_addr_t'(awaddr_i), len: awlen_i};
    end
  end

endmodule
