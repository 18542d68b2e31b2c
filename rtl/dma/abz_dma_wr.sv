// DMA write engine

module abz_dma_wr
  import abz_pkg::*;
  import abz_dma_pkg::*;
#(
    // Beats and bursts each client holds
    parameter int unsigned WDepth      = 8,
    parameter int unsigned TrackDepth  = MaxWrOutstanding,
    // Clients present, for a reduced build
    parameter bit          DecompWrite = 1'b1,
    parameter bit          RecordWrite = 1'b1,
    parameter bit          CtxWrite    = 1'b1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // compressor output
    input  logic                    cdst_req_valid_i,
    output logic                    cdst_req_ready_o,
    input  buf_req_t                cdst_req_i,
    input  logic                    cout_valid_i,
    output logic                    cout_ready_o,
    input  beat_t                   cout_i,
    output logic                    cwr_done_valid_o,
    input  logic                    cwr_done_ready_i,
    output wr_done_t                cwr_done_o,
    // decompressor output
    input  logic                    ddst_req_valid_i,
    output logic                    ddst_req_ready_o,
    input  buf_req_t                ddst_req_i,
    input  logic                    dout_valid_i,
    output logic                    dout_ready_o,
    input  beat_t                   dout_i,
    output logic                    dwr_done_valid_o,
    input  logic                    dwr_done_ready_i,
    output wr_done_t                dwr_done_o,
    // completion records
    input  logic                    rec_req_valid_i,
    output logic                    rec_req_ready_o,
    input  buf_req_t                rec_req_i,
    input  logic                    rec_valid_i,
    output logic                    rec_ready_o,
    input  beat_t                   rec_i,
    output logic                    rec_done_valid_o,
    input  logic                    rec_done_ready_i,
    output wr_done_t                rec_done_o,
    // Context saves
    input  logic                    cctx_req_valid_i,
    output logic                    cctx_req_ready_o,
    input  ctx_req_t                cctx_req_i,
    input  logic                    cctx_valid_i,
    output logic                    cctx_ready_o,
    input  beat_t                   cctx_i,
    output logic                    cctx_done_valid_o,
    input  logic                    cctx_done_ready_i,
    output wr_done_t                cctx_done_o,
    input  logic                    dctx_req_valid_i,
    output logic                    dctx_req_ready_o,
    input  ctx_req_t                dctx_req_i,
    input  logic                    dctx_valid_i,
    output logic                    dctx_ready_o,
    input  beat_t                   dctx_i,
    output logic                    dctx_done_valid_o,
    input  logic                    dctx_done_ready_i,
    output wr_done_t                dctx_done_o,
    // destination walks in the read engine
    output logic                    cdst_walk_valid_o,
    input  logic                    cdst_walk_ready_i,
    output buf_req_t                cdst_walk_o,
    input  logic                    cdst_ext_valid_i,
    output logic                    cdst_ext_ready_o,
    input  extent_t                 cdst_ext_i,
    output logic                    ddst_walk_valid_o,
    input  logic                    ddst_walk_ready_i,
    output buf_req_t                ddst_walk_o,
    input  logic                    ddst_ext_valid_i,
    output logic                    ddst_ext_ready_o,
    input  extent_t                 ddst_ext_i,
    // AXI4 write channels
    output logic                    m_axi_awvalid_o,
    input  logic                    m_axi_awready_i,
    output logic     [  AxiIdW-1:0] m_axi_awid_o,
    output logic     [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic     [ AxiLenW-1:0] m_axi_awlen_o,
    output logic     [         2:0] m_axi_awsize_o,
    output logic     [         1:0] m_axi_awburst_o,
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    output logic     [AxiDataW-1:0] m_axi_wdata_o,
    output logic     [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    input  logic                    m_axi_bvalid_i,
    output logic                    m_axi_bready_o,
    input  logic     [  AxiIdW-1:0] m_axi_bid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bit 1 alone tells a failed response from OKAY or EXOKAY
    input  logic     [         1:0] m_axi_bresp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    wr_idle_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned ClientIdxW = $clog2(NumWrClients);
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned OrderCntW = $clog2(OrderDepth + 1);
  localparam logic [2:0] SizeFullBeat = 3'($clog2(BeatBytes));
  localparam logic [1:0] BurstIncr = 2'b01;

  // Client index equals the AXI ID of the client
  localparam logic [ClientIdxW-1:0] CliCompOut = ClientIdxW'(WrIdCompOut);
  localparam logic [ClientIdxW-1:0] CliDecompOut = ClientIdxW'(WrIdDecompOut);
  localparam logic [ClientIdxW-1:0] CliRecord = ClientIdxW'(WrIdRecord);
  localparam logic [ClientIdxW-1:0] CliCompCtx = ClientIdxW'(WrIdCompCtx);
  localparam logic [ClientIdxW-1:0] CliDecompCtx = ClientIdxW'(WrIdDecompCtx);

  logic       [NumWrClients-1:0] aw_req;
  logic       [NumWrClients-1:0] aw_drop;
  logic       [NumWrClients-1:0] aw_gnt;
  burst_req_t [NumWrClients-1:0] aw_burst;
  logic       [NumWrClients-1:0] w_valid;
  logic       [NumWrClients-1:0] w_ready;
  wr_beat_t   [NumWrClients-1:0] w_beat;
  logic       [NumWrClients-1:0] b_valid;
  logic       [NumWrClients-1:0] client_idle;
  logic                          b_err;
  logic       [  ClientIdxW-1:0] b_idx;

  // SLVERR and DECERR fail a burst, OKAY and EXOKAY pass
  assign b_err = m_axi_bresp_i[1];
  assign b_idx = m_axi_bid_i[ClientIdxW-1:0];

  // Clients

  abz_dma_wr_chan #(
      .WDepth    (WDepth),
      .TrackDepth(TrackDepth)
  ) u_cout (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (cdst_req_valid_i),
      .req_ready_o (cdst_req_ready_o),
      .req_i       (cdst_req_i),
      .walk_valid_o(cdst_walk_valid_o),
      .walk_ready_i(cdst_walk_ready_i),
      .walk_o      (cdst_walk_o),
      .ext_valid_i (cdst_ext_valid_i),
      .ext_ready_o (cdst_ext_ready_o),
      .ext_i       (cdst_ext_i),
      .in_valid_i  (cout_valid_i),
      .in_ready_o  (cout_ready_o),
      .in_i        (cout_i),
      .aw_req_o    (aw_req[CliCompOut]),
      .aw_drop_o   (aw_drop[CliCompOut]),
      .aw_gnt_i    (aw_gnt[CliCompOut]),
      .aw_o        (aw_burst[CliCompOut]),
      .w_valid_o   (w_valid[CliCompOut]),
      .w_ready_i   (w_ready[CliCompOut]),
      .w_o         (w_beat[CliCompOut]),
      .b_valid_i   (b_valid[CliCompOut]),
      .b_err_i     (b_err),
      .done_valid_o(cwr_done_valid_o),
      .done_ready_i(cwr_done_ready_i),
      .done_o      (cwr_done_o),
      .idle_o      (client_idle[CliCompOut])
  );

  if (DecompWrite) begin : g_dout
    abz_dma_wr_chan #(
        .WDepth    (WDepth),
        .TrackDepth(TrackDepth)
    ) u_dout (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .req_valid_i (ddst_req_valid_i),
        .req_ready_o (ddst_req_ready_o),
        .req_i       (ddst_req_i),
        .walk_valid_o(ddst_walk_valid_o),
        .walk_ready_i(ddst_walk_ready_i),
        .walk_o      (ddst_walk_o),
        .ext_valid_i (ddst_ext_valid_i),
        .ext_ready_o (ddst_ext_ready_o),
        .ext_i       (ddst_ext_i),
        .in_valid_i  (dout_valid_i),
        .in_ready_o  (dout_ready_o),
        .in_i        (dout_i),
        .aw_req_o    (aw_req[CliDecompOut]),
        .aw_drop_o   (aw_drop[CliDecompOut]),
        .aw_gnt_i    (aw_gnt[CliDecompOut]),
        .aw_o        (aw_burst[CliDecompOut]),
        .w_valid_o   (w_valid[CliDecompOut]),
        .w_ready_i   (w_ready[CliDecompOut]),
        .w_o         (w_beat[CliDecompOut]),
        .b_valid_i   (b_valid[CliDecompOut]),
        .b_err_i     (b_err),
        .done_valid_o(dwr_done_valid_o),
        .done_ready_i(dwr_done_ready_i),
        .done_o      (dwr_done_o),
        .idle_o      (client_idle[CliDecompOut])
    );
  end else begin : g_no_dout
    // Tie off the absent client
    logic unused_dout;

    assign unused_dout = ^{ddst_req_valid_i, ddst_req_i, dout_valid_i, dout_i, dwr_done_ready_i,
                           ddst_walk_ready_i, ddst_ext_valid_i, ddst_ext_i, aw_gnt[CliDecompOut],
                           w_ready[CliDecompOut], b_valid[CliDecompOut]};
    assign ddst_req_ready_o = 1'b0;
    assign dout_ready_o = 1'b0;
    assign dwr_done_valid_o = 1'b0;
    assign dwr_done_o = '0;
    assign ddst_walk_valid_o = 1'b0;
    assign ddst_walk_o = '0;
    assign ddst_ext_ready_o = 1'b0;
    assign aw_req[CliDecompOut] = 1'b0;
    assign aw_drop[CliDecompOut] = 1'b0;
    assign aw_burst[CliDecompOut] = '0;
    assign w_valid[CliDecompOut] = 1'b0;
    assign w_beat[CliDecompOut] = '0;
    assign client_idle[CliDecompOut] = 1'b1;
  end

  if (RecordWrite) begin : g_rec
    // A record slot is always a plain buffer, so its extent comes straight from the request
    logic     rec_walk_valid;
    logic     rec_walk_ready;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the address and length of a record slot are needed
    buf_req_t rec_walk;
    /* verilator lint_on UNUSEDSIGNAL */
    extent_t  rec_ext;
    logic     rec_walk_valid_q;
    logic     rec_ext_ready;
    extent_t  rec_ext_q;

    assign rec_ext.addr = rec_walk.addr;
    assign rec_ext.len  = rec_walk.len;
    assign rec_ext.last = 1'b1;
    assign rec_ext.err  = ErrNone;

    abz_dma_wr_chan #(
        .WDepth    (WDepth),
        .TrackDepth(TrackDepth)
    ) u_rec (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .req_valid_i (rec_req_valid_i),
        .req_ready_o (rec_req_ready_o),
        .req_i       (rec_req_i),
        .walk_valid_o(rec_walk_valid),
        .walk_ready_i(rec_walk_ready),
        .walk_o      (rec_walk),
        .ext_valid_i (rec_walk_valid_q),
        .ext_ready_o (rec_ext_ready),
        .ext_i       (rec_ext_q),
        .in_valid_i  (rec_valid_i),
        .in_ready_o  (rec_ready_o),
        .in_i        (rec_i),
        .aw_req_o    (aw_req[CliRecord]),
        .aw_drop_o   (aw_drop[CliRecord]),
        .aw_gnt_i    (aw_gnt[CliRecord]),
        .aw_o        (aw_burst[CliRecord]),
        .w_valid_o   (w_valid[CliRecord]),
        .w_ready_i   (w_ready[CliRecord]),
        .w_o         (w_beat[CliRecord]),
        .b_valid_i   (b_valid[CliRecord]),
        .b_err_i     (b_err),
        .done_valid_o(rec_done_valid_o),
        .done_ready_i(rec_done_ready_i),
        .done_o      (rec_done_o),
        .idle_o      (client_idle[CliRecord])
    );

    // Hold the record extent for the channel, which takes it a cycle after the request
    assign rec_walk_ready = !rec_walk_valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rec_walk_valid_q <= 1'b0;
        rec_ext_q        <= '0;
      end else if (rec_walk_valid && rec_walk_ready) begin
        rec_walk_valid_q <= 1'b1;
        rec_ext_q        <= rec_ext;
      end else if (rec_ext_ready) begin
        rec_walk_valid_q <= 1'b0;
      end
    end
  end else begin : g_no_rec
    // Tie off the absent client
    logic unused_rec;

    assign unused_rec = ^{rec_req_valid_i, rec_req_i, rec_valid_i, rec_i, rec_done_ready_i,
                          aw_gnt[CliRecord], w_ready[CliRecord], b_valid[CliRecord]};
    assign rec_req_ready_o = 1'b0;
    assign rec_ready_o = 1'b0;
    assign rec_done_valid_o = 1'b0;
    assign rec_done_o = '0;
    assign aw_req[CliRecord] = 1'b0;
    assign aw_drop[CliRecord] = 1'b0;
    assign aw_burst[CliRecord] = '0;
    assign w_valid[CliRecord] = 1'b0;
    assign w_beat[CliRecord] = '0;
    assign client_idle[CliRecord] = 1'b1;
  end

  if (CtxWrite) begin : g_cctx
    abz_dma_wr_ctx #(
        .WDepth    (WDepth),
        .TrackDepth(TrackDepth)
    ) u_cctx (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .req_valid_i (cctx_req_valid_i),
        .req_ready_o (cctx_req_ready_o),
        .req_i       (cctx_req_i),
        .in_valid_i  (cctx_valid_i),
        .in_ready_o  (cctx_ready_o),
        .in_i        (cctx_i),
        .aw_req_o    (aw_req[CliCompCtx]),
        .aw_drop_o   (aw_drop[CliCompCtx]),
        .aw_gnt_i    (aw_gnt[CliCompCtx]),
        .aw_o        (aw_burst[CliCompCtx]),
        .w_valid_o   (w_valid[CliCompCtx]),
        .w_ready_i   (w_ready[CliCompCtx]),
        .w_o         (w_beat[CliCompCtx]),
        .b_valid_i   (b_valid[CliCompCtx]),
        .b_err_i     (b_err),
        .done_valid_o(cctx_done_valid_o),
        .done_ready_i(cctx_done_ready_i),
        .done_o      (cctx_done_o),
        .idle_o      (client_idle[CliCompCtx])
    );
  end else begin : g_no_cctx
    // Tie off the absent client
    logic unused_cctx;

    assign unused_cctx = ^{cctx_req_valid_i, cctx_req_i, cctx_valid_i, cctx_i, cctx_done_ready_i,
                           aw_gnt[CliCompCtx], w_ready[CliCompCtx], b_valid[CliCompCtx]};
    assign cctx_req_ready_o = 1'b0;
    assign cctx_ready_o = 1'b0;
    assign cctx_done_valid_o = 1'b0;
    assign cctx_done_o = '0;
    assign aw_req[CliCompCtx] = 1'b0;
    assign aw_drop[CliCompCtx] = 1'b0;
    assign aw_burst[CliCompCtx] = '0;
    assign w_valid[CliCompCtx] = 1'b0;
    assign w_beat[CliCompCtx] = '0;
    assign client_idle[CliCompCtx] = 1'b1;
  end

  // The decompressor's context client goes with its output client
  if (CtxWrite && DecompWrite) begin : g_dctx
    abz_dma_wr_ctx #(
        .WDepth    (WDepth),
        .TrackDepth(TrackDepth)
    ) u_dctx (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .req_valid_i (dctx_req_valid_i),
        .req_ready_o (dctx_req_ready_o),
        .req_i       (dctx_req_i),
        .in_valid_i  (dctx_valid_i),
        .in_ready_o  (dctx_ready_o),
        .in_i        (dctx_i),
        .aw_req_o    (aw_req[CliDecompCtx]),
        .aw_drop_o   (aw_drop[CliDecompCtx]),
        .aw_gnt_i    (aw_gnt[CliDecompCtx]),
        .aw_o        (aw_burst[CliDecompCtx]),
        .w_valid_o   (w_valid[CliDecompCtx]),
        .w_ready_i   (w_ready[CliDecompCtx]),
        .w_o         (w_beat[CliDecompCtx]),
        .b_valid_i   (b_valid[CliDecompCtx]),
        .b_err_i     (b_err),
        .done_valid_o(dctx_done_valid_o),
        .done_ready_i(dctx_done_ready_i),
        .done_o      (dctx_done_o),
        .idle_o      (client_idle[CliDecompCtx])
    );
  end else begin : g_no_dctx
    // Tie off the absent client
    logic unused_dctx;

    assign unused_dctx = ^{dctx_req_valid_i, dctx_req_i, dctx_valid_i, dctx_i, dctx_done_ready_i,
                           aw_gnt[CliDecompCtx], w_ready[CliDecompCtx], b_valid[CliDecompCtx]};
    assign dctx_req_ready_o = 1'b0;
    assign dctx_ready_o = 1'b0;
    assign dctx_done_valid_o = 1'b0;
    assign dctx_done_o = '0;
    assign aw_req[CliDecompCtx] = 1'b0;
    assign aw_drop[CliDecompCtx] = 1'b0;
    assign aw_burst[CliDecompCtx] = '0;
    assign w_valid[CliDecompCtx] = 1'b0;
    assign w_beat[CliDecompCtx] = '0;
    assign client_idle[CliDecompCtx] = 1'b1;
  end

  // Address channel

  logic                          aw_valid_q;
  logic       [  ClientIdxW-1:0] aw_id_q;
  burst_req_t                    aw_q;
  logic       [NumWrClients-1:0] aw_eligible;
  logic       [NumWrClients-1:0] gnt_raw;
  logic       [  ClientIdxW-1:0] gnt_idx;
  logic                          aw_free;
  logic                          order_room;
  logic                          grant;
  logic                          grant_drop;
  logic                          aw_take;

  logic                          order_in_valid;
  logic                          order_in_ready;
  wr_order_t                     order_in;
  logic                          order_valid;
  logic                          order_ready;
  wr_order_t                     order;
  logic       [   OrderCntW-1:0] order_count;

  assign aw_free    = !aw_valid_q || m_axi_awready_i;
  assign aw_take    = m_axi_awvalid_o && m_axi_awready_i;
  assign order_room = (OrderCntW'(order_count) + OrderCntW'(aw_valid_q)) < OrderCntW'(OrderDepth);

  // A dropped burst needs only a place in the data order, and waits for a free AW slot
  // so that it never pushes into the order in the same cycle as an AW handshake
  always_comb begin
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      aw_eligible[c] = aw_req[c] && order_room && (aw_drop[c] ? !aw_valid_q : aw_free);
    end
  end

  abz_rr_arb #(
      .N(NumWrClients)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (aw_eligible),
      .advance_i(grant),
      .gnt_o    (gnt_raw),
      .gnt_idx_o(gnt_idx)
  );

  assign grant      = aw_eligible != '0;
  assign grant_drop = grant && aw_drop[gnt_idx];
  assign aw_gnt     = gnt_raw;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_id_q    <= '0;
      aw_q       <= '0;
    end else begin
      if (grant && !grant_drop) begin
        aw_valid_q <= 1'b1;
        aw_id_q    <= gnt_idx;
        aw_q       <= aw_burst[gnt_idx];
      end else if (m_axi_awready_i) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awid_o    = AxiIdW'(aw_id_q);
  assign m_axi_awaddr_o  = aw_q.addr;
  assign m_axi_awlen_o   = AxiLenW'(aw_q.len);
  assign m_axi_awsize_o  = SizeFullBeat;
  assign m_axi_awburst_o = BurstIncr;

  // Order data by AW handshake, or by grant for a dropped burst
  always_comb begin
    order_in_valid = 1'b0;
    order_in       = '0;
    if (aw_take) begin
      order_in_valid  = 1'b1;
      order_in.client = aw_id_q;
      order_in.len    = aw_q.len;
      order_in.drop   = 1'b0;
    end else if (grant_drop) begin
      order_in_valid  = 1'b1;
      order_in.client = gnt_idx;
      order_in.len    = aw_burst[gnt_idx].len;
      order_in.drop   = 1'b1;
    end
  end

  abz_fifo #(
      .T    (wr_order_t),
      .Depth(OrderDepth)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (order_in_valid),
      .in_ready_o (order_in_ready),
      .in_data_i  (order_in),
      .out_valid_o(order_valid),
      .out_ready_i(order_ready),
      .out_data_o (order),
      .count_o    (order_count)
  );

  // Data channel

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } w_out_t;

  logic   [BurstLenW-1:0] wcnt_q;
  logic                   sel_valid;
  logic                   sel_take;
  logic                   sel_last;
  logic                   skid_in_ready;
  w_out_t                 skid_in;
  w_out_t                 skid_out;

  assign sel_valid = order_valid && w_valid[order.client];
  assign sel_last  = wcnt_q == order.len;
  assign sel_take  = sel_valid && (order.drop || skid_in_ready);

  always_comb begin
    w_ready               = '0;
    w_ready[order.client] = sel_take;
  end

  assign order_ready  = sel_take && sel_last;

  assign skid_in.data = w_beat[order.client].data;
  assign skid_in.strb = w_beat[order.client].strb;
  assign skid_in.last = sel_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wcnt_q <= '0;
    end else if (sel_take) begin
      wcnt_q <= sel_last ? '0 : wcnt_q + 1'b1;
    end
  end

  abz_skid #(
      .T(w_out_t)
  ) u_w_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sel_valid && !order.drop),
      .in_ready_o (skid_in_ready),
      .in_data_i  (skid_in),
      .out_valid_o(m_axi_wvalid_o),
      .out_ready_i(m_axi_wready_i),
      .out_data_o (skid_out)
  );

  assign m_axi_wdata_o = skid_out.data;
  assign m_axi_wstrb_o = skid_out.strb;
  assign m_axi_wlast_o = skid_out.last;

  // Response channel

  logic bready_q;

  // Hold BREADY low only in reset, because every channel queues its responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign m_axi_bready_o = bready_q;

  always_comb begin
    b_valid = '0;
    if (m_axi_bvalid_i && m_axi_bready_o && (m_axi_bid_i < AxiIdW'(NumWrClients))) begin
      b_valid[b_idx] = 1'b1;
    end
  end

  assign wr_idle_o = !aw_valid_q && !order_valid && !m_axi_wvalid_o && (client_idle == '1);

  // Checks

  `ABZ_ASSERT_HANDSHAKE(AwHold_A, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awid_o, m_axi_awaddr_o,
                                                                     m_axi_awlen_o})
  `ABZ_ASSERT_HANDSHAKE(WOutHold_A, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                                     m_axi_wlast_o})
  `ABZ_ASSERT_HANDSHAKE(CdoneHold_A, cwr_done_valid_o, cwr_done_ready_i, cwr_done_o)
  `ABZ_ASSERT_HANDSHAKE(DdoneHold_A, dwr_done_valid_o, dwr_done_ready_i, dwr_done_o)
  `ABZ_ASSERT_HANDSHAKE(RecDoneHold_A, rec_done_valid_o, rec_done_ready_i, rec_done_o)
  `ABZ_ASSERT_HANDSHAKE(CctxDoneHold_A, cctx_done_valid_o, cctx_done_ready_i, cctx_done_o)
  `ABZ_ASSERT_HANDSHAKE(DctxDoneHold_A, dctx_done_valid_o, dctx_done_ready_i, dctx_done_o)
  `ABZ_ASSERT(CdstWalkHold_A,
              cdst_walk_valid_o && !cdst_walk_ready_i |=> cdst_walk_valid_o && $stable(cdst_walk_o))
  `ABZ_ASSERT(DdstWalkHold_A,
              ddst_walk_valid_o && !ddst_walk_ready_i |=> ddst_walk_valid_o && $stable(ddst_walk_o))
  `ABZ_ASSERT(AwAligned_A, m_axi_awvalid_o |-> m_axi_awaddr_o[BeatOffW-1:0] == '0)
  `ABZ_ASSERT(AwLenMax_A, m_axi_awvalid_o |-> m_axi_awlen_o < AxiLenW'(BurstBeats))
  `ABZ_ASSERT(
      AwNo4kCross_A,
      m_axi_awvalid_o |-> (m_axi_awaddr_o[11:0] >> BeatOffW) + 12'(m_axi_awlen_o) < 12'(4096 / BeatBytes))
  `ABZ_ASSERT(AwIdKnown_A, m_axi_awvalid_o |-> m_axi_awid_o < AxiIdW'(NumWrClients))
  `ABZ_ASSERT(OrderPushRoom_A, order_in_valid |-> order_in_ready)
  `ABZ_ASSERT(WStrbNotEmpty_A, m_axi_wvalid_o |-> m_axi_wstrb_o != '0)
  `ABZ_ASSERT(BIdKnown_A, m_axi_bvalid_i |-> m_axi_bid_i < AxiIdW'(NumWrClients))
  `ABZ_ASSERT_KNOWN(AwValidKnown_A, m_axi_awvalid_o)
  `ABZ_ASSERT_KNOWN(WValidKnown_A, m_axi_wvalid_o)

`ifndef SYNTHESIS
  // Track bursts in AW order to check WLAST, and bursts per ID awaiting B
  logic [AxiLenW-1:0] wr_len_fifo [$];
  logic [AxiLenW-1:0] wr_beat_cnt;
  localparam int unsigned PendW = $clog2(MaxWrOutstanding + 2);
  logic [PendW-1:0] b_pending       [NumWrClients];
  logic             w_has_aw;
  logic             w_last_expected;
  logic             b_has_burst;
  logic             b_pending_ok;

  always_comb begin
    w_has_aw        = wr_len_fifo.size() != 0;
    w_last_expected = w_has_aw && (wr_beat_cnt == wr_len_fifo[0]);
    b_has_burst     = (m_axi_bid_i < AxiIdW'(NumWrClients)) && (b_pending[b_idx] != '0);
    b_pending_ok    = 1'b1;
    for (int c = 0; c < NumWrClients; c++) begin
      if (int'(b_pending[c]) > MaxWrOutstanding) begin
        b_pending_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_len_fifo.delete();
      wr_beat_cnt <= '0;
      for (int c = 0; c < NumWrClients; c++) begin
        b_pending[c] <= '0;
      end
    end else begin
      if (aw_take) begin
        wr_len_fifo.push_back(m_axi_awlen_o);
      end
      if (m_axi_wvalid_o && m_axi_wready_i && w_has_aw) begin
        if (m_axi_wlast_o) begin
          wr_beat_cnt <= '0;
          void'(wr_len_fifo.pop_front());
        end else begin
          wr_beat_cnt <= wr_beat_cnt + 1'b1;
        end
      end
      for (int c = 0; c < NumWrClients; c++) begin
        b_pending[c] <= b_pending[c] + PendW'(aw_take && (int'(aw_id_q) == c))
                        - PendW'(m_axi_bvalid_i && m_axi_bready_o && (int'(m_axi_bid_i) == c)
                                 && (b_pending[c] != '0));
      end
    end
  end

  `ABZ_ASSERT(WAfterAw_A, m_axi_wvalid_o |-> w_has_aw)
  `ABZ_ASSERT(WLastMatchesLen_A, m_axi_wvalid_o |-> m_axi_wlast_o == w_last_expected)
  `ABZ_ASSERT(BHasBurst_A, m_axi_bvalid_i |-> b_has_burst)
  `ABZ_ASSERT(BOutstandingMax_A, b_pending_ok)
`endif

endmodule
