// Write engine checks

module abz_dma_wr_sva
  import abz_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    cdst_ext_valid_i,
    input logic                    cdst_ext_ready_o,
    input extent_t                 cdst_ext_i,
    input logic                    ddst_ext_valid_i,
    input logic                    ddst_ext_ready_o,
    input extent_t                 ddst_ext_i,
    input logic                    rec_req_valid_i,
    input logic                    rec_req_ready_o,
    input buf_req_t                rec_req_i,
    input logic                    cctx_req_valid_i,
    input logic                    cctx_req_ready_o,
    input ctx_req_t                cctx_req_i,
    input logic                    cctx_done_valid_o,
    input logic                    cctx_done_ready_i,
    input logic                    dctx_req_valid_i,
    input logic                    dctx_req_ready_o,
    input ctx_req_t                dctx_req_i,
    input logic                    dctx_done_valid_o,
    input logic                    dctx_done_ready_i,
    input logic                    m_axi_awvalid_o,
    input logic                    m_axi_awready_i,
    input logic     [  AxiIdW-1:0] m_axi_awid_o,
    input addr_t                   m_axi_awaddr_o,
    input logic     [ AxiLenW-1:0] m_axi_awlen_o,
    input logic     [         2:0] m_axi_awsize_o,
    input logic     [         1:0] m_axi_awburst_o,
    input logic                    m_axi_wvalid_o,
    input logic                    m_axi_wready_i,
    input logic     [AxiDataW-1:0] m_axi_wdata_o,
    input logic     [AxiStrbW-1:0] m_axi_wstrb_o,
    input logic                    m_axi_wlast_o,
    input logic                    m_axi_bvalid_i,
    input logic                    m_axi_bready_o,
    input logic     [  AxiIdW-1:0] m_axi_bid_i
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned NumIds = 5;
  localparam int unsigned IdxW = $clog2(NumIds);
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueCntW = $clog2(QueueDepth + 1);
  localparam int unsigned CompIdx = int'(WrIdCompOut);
  localparam int unsigned DecompIdx = int'(WrIdDecompOut);
  localparam int unsigned RecordIdx = int'(WrIdRecord);
  localparam int unsigned CompCtxIdx = int'(WrIdCompCtx);
  localparam int unsigned DecompCtxIdx = int'(WrIdDecompCtx);
  localparam int unsigned CountW = 8;

  logic  [   NumIds-1:0] dst_load;
  addr_t [   NumIds-1:0] dst_addr;
  len_t  [   NumIds-1:0] dst_len;
  logic  [QueueCntW-1:0] queue_count;
  logic  [     IdxW-1:0] w_id;
  logic                  w_last;
  logic  [ AxiStrbW-1:0] w_allowed;
  logic                  w_after_prev;

  // Take each destination from its extent or record request
  assign dst_load[CompIdx]   = cdst_ext_valid_i && cdst_ext_ready_o && (cdst_ext_i.err == ErrNone);
  assign dst_addr[CompIdx]   = cdst_ext_i.addr;
  assign dst_len[CompIdx]    = cdst_ext_i.len;
  assign dst_load[DecompIdx] = ddst_ext_valid_i && ddst_ext_ready_o && (ddst_ext_i.err == ErrNone);
  assign dst_addr[DecompIdx] = ddst_ext_i.addr;
  assign dst_len[DecompIdx]  = ddst_ext_i.len;
  assign dst_load[RecordIdx] = rec_req_valid_i && rec_req_ready_o;
  assign dst_addr[RecordIdx] = rec_req_i.addr;
  assign dst_len[RecordIdx]  = rec_req_i.len;

  // Take each context save's whole history area as its destination
  assign dst_load[CompCtxIdx]   = cctx_req_valid_i && cctx_req_ready_o;
  assign dst_addr[CompCtxIdx]   = cctx_req_i.addr + addr_t'(CtxStateBytes);
  assign dst_len[CompCtxIdx]    = len_t'(CtxHistBytes);
  assign dst_load[DecompCtxIdx] = dctx_req_valid_i && dctx_req_ready_o;
  assign dst_addr[DecompCtxIdx] = dctx_req_i.addr + addr_t'(CtxStateBytes);
  assign dst_len[DecompCtxIdx]  = len_t'(CtxHistBytes);

  abz_dma_wr_track #(
      .QueueDepth(QueueDepth),
      .NumIds    (NumIds)
  ) u_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dst_load_i    (dst_load),
      .dst_addr_i    (dst_addr),
      .dst_len_i     (dst_len),
      .awvalid_i     (m_axi_awvalid_o),
      .awready_i     (m_axi_awready_i),
      .awid_i        (m_axi_awid_o),
      .awaddr_i      (m_axi_awaddr_o),
      .awlen_i       (m_axi_awlen_o),
      .wvalid_i      (m_axi_wvalid_o),
      .wready_i      (m_axi_wready_i),
      .wstrb_i       (m_axi_wstrb_o),
      .queue_count_o (queue_count),
      .w_id_o        (w_id),
      .w_last_o      (w_last),
      .w_allowed_o   (w_allowed),
      .w_after_prev_o(w_after_prev)
  );

  // Check the shape of every burst
  `ABZ_ASSERT(WrAwAligned_A, m_axi_awvalid_o |-> m_axi_awaddr_o[4:0] == '0)
  `ABZ_ASSERT(WrAwLenMax_A, m_axi_awvalid_o |-> m_axi_awlen_o <= 8'd3)
  `ABZ_ASSERT(WrAwInBlock_A,
              m_axi_awvalid_o |-> {1'b0, m_axi_awaddr_o[6:5]} + m_axi_awlen_o[2:0] <= 3'd3)
  `ABZ_ASSERT(WrAwNo4k_A,
              m_axi_awvalid_o |-> {1'b0, m_axi_awaddr_o[11:5]} + m_axi_awlen_o <= 8'd127)
  `ABZ_ASSERT(WrAwSizeBurst_A,
              m_axi_awvalid_o |-> (m_axi_awsize_o == 3'd5) && (m_axi_awburst_o == 2'b01))
  `ABZ_ASSERT(WrAwIdKnown_A, m_axi_awvalid_o |-> m_axi_awid_o < AxiIdW'(NumIds))

  // Check that data follows its address, ends with WLAST and stays inside the destination
  `ABZ_ASSERT(WrTrackRoom_A,
              m_axi_awvalid_o && m_axi_awready_i |-> queue_count != QueueCntW'(QueueDepth))
  `ABZ_ASSERT(WrWAfterAw_A, m_axi_wvalid_o |-> queue_count != '0)
  `ABZ_ASSERT(WrWLast_A, m_axi_wvalid_o |-> m_axi_wlast_o == w_last)
  `ABZ_ASSERT(WrStrbInDst_A, m_axi_wvalid_o |-> (m_axi_wstrb_o & ~w_allowed) == '0)
  `ABZ_ASSERT(WrNoRewrite_A, m_axi_wvalid_o && (m_axi_wstrb_o != '0) |-> w_after_prev)

  // Count open saves and the bursts of each context ID awaiting their response
  logic                   aw_take;
  logic                   b_take;
  logic [1:0]             save_start;
  logic [1:0]             save_end;
  logic [1:0]             ctx_aw;
  logic [1:0]             ctx_b;
  logic [1:0][CountW-1:0] open_q;
  logic [1:0][CountW-1:0] unanswered_q;

  assign aw_take       = m_axi_awvalid_o && m_axi_awready_i;
  assign b_take        = m_axi_bvalid_i && m_axi_bready_o;
  assign save_start[0] = cctx_req_valid_i && cctx_req_ready_o;
  assign save_start[1] = dctx_req_valid_i && dctx_req_ready_o;
  assign save_end[0]   = cctx_done_valid_o && cctx_done_ready_i;
  assign save_end[1]   = dctx_done_valid_o && dctx_done_ready_i;
  assign ctx_aw[0]     = aw_take && (m_axi_awid_o == AxiIdW'(WrIdCompCtx));
  assign ctx_aw[1]     = aw_take && (m_axi_awid_o == AxiIdW'(WrIdDecompCtx));
  assign ctx_b[0]      = b_take && (m_axi_bid_i == AxiIdW'(WrIdCompCtx));
  assign ctx_b[1]      = b_take && (m_axi_bid_i == AxiIdW'(WrIdDecompCtx));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= '0;
      unanswered_q <= '0;
    end else begin
      for (int unsigned s = 0; s < 2; s++) begin
        open_q[s]       <= open_q[s] + CountW'(save_start[s]) - CountW'(save_end[s]);
        unanswered_q[s] <= unanswered_q[s] + CountW'(ctx_aw[s]) - CountW'(ctx_b[s]);
      end
    end
  end

  // Check that a save writes only while it is open, and gives its result after every response.
  // The second check holds while each context client has one save at a time, as in the
  // testbench that binds this module.
  `ABZ_ASSERT(WrCctxAwInSave_A,
              m_axi_awvalid_o && (m_axi_awid_o == AxiIdW'(WrIdCompCtx)) |-> open_q[0] != '0)
  `ABZ_ASSERT(WrDctxAwInSave_A,
              m_axi_awvalid_o && (m_axi_awid_o == AxiIdW'(WrIdDecompCtx)) |-> open_q[1] != '0)
  `ABZ_ASSERT(WrCctxDoneAfterB_A, cctx_done_valid_o |-> unanswered_q[0] == '0)
  `ABZ_ASSERT(WrDctxDoneAfterB_A, dctx_done_valid_o |-> unanswered_q[1] == '0)

  // Check that AW and W hold while stalled
  `ABZ_ASSERT(WrAwHold_A, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                          ({m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o}))
  `ABZ_ASSERT(WrWHold_A, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                         ({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}))

endmodule
