// Write engine formal harness

module abz_dma_wr_formal
  import abz_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  cdst_req_valid_i,
    input logic                  cctx_req_valid_i,
    input ctx_req_t              cctx_req_i,
    input logic                  cctx_valid_i,
    input beat_t                 cctx_i,
    input logic                  cctx_done_ready_i,
    input buf_req_t              cdst_req_i,
    input logic                  cout_valid_i,
    input beat_t                 cout_i,
    input logic                  cwr_done_ready_i,
    input logic                  cdst_walk_ready_i,
    input logic                  cdst_ext_valid_i,
    input extent_t               cdst_ext_i,
    input logic                  ddst_walk_ready_i,
    input logic                  m_axi_awready_i,
    input logic                  m_axi_wready_i,
    input logic                  m_axi_bvalid_i,
    input logic     [AxiIdW-1:0] m_axi_bid_i,
    input logic     [       1:0] m_axi_bresp_i
);

`ifdef FORMAL_CTX
  localparam bit CtxTask = 1'b1;
`else
  localparam bit CtxTask = 1'b0;
`endif
  localparam int unsigned NumIds = CtxTask ? 5 : 3;
  localparam int unsigned IdxW = $clog2(NumIds);
  localparam int unsigned CtxIdx = int'(WrIdCompCtx);
  localparam int unsigned PendW = 6;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueCntW = $clog2(QueueDepth + 1);
  localparam int unsigned AddrUsedW = 20;
  localparam int unsigned LenUsedW = 12;
  localparam int unsigned CmpW = AddrUsedW + 2;

  logic                    cdst_req_ready;
  logic                    cout_ready;
  logic                    cwr_done_valid;
  wr_done_t                cwr_done;
  logic                    ddst_req_ready;
  logic                    dout_ready;
  logic                    dwr_done_valid;
  wr_done_t                dwr_done;
  logic                    rec_req_ready;
  logic                    rec_ready;
  logic                    rec_done_valid;
  wr_done_t                rec_done;
  logic                    cdst_walk_valid;
  buf_req_t                cdst_walk;
  logic                    cdst_ext_ready;
  logic                    ddst_walk_valid;
  buf_req_t                ddst_walk;
  logic                    ddst_ext_ready;
  logic                    awvalid;
  logic     [  AxiIdW-1:0] awid;
  addr_t                   awaddr;
  logic     [ AxiLenW-1:0] awlen;
  logic     [         2:0] awsize;
  logic     [         1:0] awburst;
  logic                    wvalid;
  logic     [AxiDataW-1:0] wdata;
  logic     [AxiStrbW-1:0] wstrb;
  logic                    wlast;
  logic                    bready;
  logic                    wr_idle;
  logic                    cctx_req_valid;
  logic                    cctx_req_ready;
  logic                    cctx_valid;
  logic                    cctx_ready;
  logic                    cctx_done_valid;
  wr_done_t                cctx_done;
  logic                    dctx_req_ready;
  logic                    dctx_ready;
  logic                    dctx_done_valid;
  wr_done_t                dctx_done;

  logic                    cdst_req_valid;
  logic                    cout_valid;
  logic                    cdst_ext_valid;

  // Drive either the compressor output client or, in the context task, its context client
  assign cdst_req_valid = !CtxTask && cdst_req_valid_i;
  assign cout_valid     = !CtxTask && cout_valid_i;
  assign cdst_ext_valid = !CtxTask && cdst_ext_valid_i;
  assign cctx_req_valid = CtxTask && cctx_req_valid_i;
  assign cctx_valid     = CtxTask && cctx_valid_i;

  abz_dma_wr #(
      .DecompWrite(!CtxTask),
      .RecordWrite(!CtxTask),
      .CtxWrite   (CtxTask)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cdst_req_valid_i (cdst_req_valid),
      .cdst_req_ready_o (cdst_req_ready),
      .cdst_req_i       (cdst_req_i),
      .cout_valid_i     (cout_valid),
      .cout_ready_o     (cout_ready),
      .cout_i           (cout_i),
      .cwr_done_valid_o (cwr_done_valid),
      .cwr_done_ready_i (cwr_done_ready_i),
      .cwr_done_o       (cwr_done),
      .ddst_req_valid_i (1'b0),
      .ddst_req_ready_o (ddst_req_ready),
      .ddst_req_i       ('0),
      .dout_valid_i     (1'b0),
      .dout_ready_o     (dout_ready),
      .dout_i           ('0),
      .dwr_done_valid_o (dwr_done_valid),
      .dwr_done_ready_i (1'b1),
      .dwr_done_o       (dwr_done),
      .rec_req_valid_i  (1'b0),
      .rec_req_ready_o  (rec_req_ready),
      .rec_req_i        ('0),
      .rec_valid_i      (1'b0),
      .rec_ready_o      (rec_ready),
      .rec_i            ('0),
      .rec_done_valid_o (rec_done_valid),
      .rec_done_ready_i (1'b1),
      .rec_done_o       (rec_done),
      .cctx_req_valid_i (cctx_req_valid),
      .cctx_req_ready_o (cctx_req_ready),
      .cctx_req_i       (cctx_req_i),
      .cctx_valid_i     (cctx_valid),
      .cctx_ready_o     (cctx_ready),
      .cctx_i           (cctx_i),
      .cctx_done_valid_o(cctx_done_valid),
      .cctx_done_ready_i(cctx_done_ready_i),
      .cctx_done_o      (cctx_done),
      .dctx_req_valid_i (1'b0),
      .dctx_req_ready_o (dctx_req_ready),
      .dctx_req_i       ('0),
      .dctx_valid_i     (1'b0),
      .dctx_ready_o     (dctx_ready),
      .dctx_i           ('0),
      .dctx_done_valid_o(dctx_done_valid),
      .dctx_done_ready_i(1'b1),
      .dctx_done_o      (dctx_done),
      .cdst_walk_valid_o(cdst_walk_valid),
      .cdst_walk_ready_i(cdst_walk_ready_i),
      .cdst_walk_o      (cdst_walk),
      .cdst_ext_valid_i (cdst_ext_valid),
      .cdst_ext_ready_o (cdst_ext_ready),
      .cdst_ext_i       (cdst_ext_i),
      .ddst_walk_valid_o(ddst_walk_valid),
      .ddst_walk_ready_i(ddst_walk_ready_i),
      .ddst_walk_o      (ddst_walk),
      .ddst_ext_valid_i (1'b0),
      .ddst_ext_ready_o (ddst_ext_ready),
      .ddst_ext_i       ('0),
      .m_axi_awvalid_o  (awvalid),
      .m_axi_awready_i  (m_axi_awready_i),
      .m_axi_awid_o     (awid),
      .m_axi_awaddr_o   (awaddr),
      .m_axi_awlen_o    (awlen),
      .m_axi_awsize_o   (awsize),
      .m_axi_awburst_o  (awburst),
      .m_axi_wvalid_o   (wvalid),
      .m_axi_wready_i   (m_axi_wready_i),
      .m_axi_wdata_o    (wdata),
      .m_axi_wstrb_o    (wstrb),
      .m_axi_wlast_o    (wlast),
      .m_axi_bvalid_i   (m_axi_bvalid_i),
      .m_axi_bready_o   (bready),
      .m_axi_bid_i      (m_axi_bid_i),
      .m_axi_bresp_i    (m_axi_bresp_i),
      .wr_idle_o        (wr_idle)
  );

  // Destination of the compressor output
  logic  [   NumIds-1:0] dst_load;
  addr_t [   NumIds-1:0] dst_addr;
  len_t  [   NumIds-1:0] dst_len;
  logic  [QueueCntW-1:0] queue_count;
  logic  [     IdxW-1:0] w_id;
  logic                  w_last;
  logic  [ AxiStrbW-1:0] w_allowed;
  logic                  w_after_prev;

  // Take a save's whole history area as its destination
  always_comb begin
    dst_load    = '0;
    dst_addr    = '0;
    dst_len     = '0;
    dst_load[0] = cdst_ext_valid && cdst_ext_ready && (cdst_ext_i.err == ErrNone);
    dst_addr[0] = cdst_ext_i.addr;
    dst_len[0]  = cdst_ext_i.len;
    if (CtxTask) begin
      dst_load[CtxIdx] = cctx_req_valid && cctx_req_ready;
      dst_addr[CtxIdx] = cctx_req_i.addr + addr_t'(CtxStateBytes);
      dst_len[CtxIdx]  = len_t'(CtxHistBytes);
    end
  end

  abz_dma_wr_track #(
      .QueueDepth(QueueDepth),
      .NumIds    (NumIds),
      .CmpW      (CmpW)
  ) u_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dst_load_i    (dst_load),
      .dst_addr_i    (dst_addr),
      .dst_len_i     (dst_len),
      .awvalid_i     (awvalid),
      .awready_i     (m_axi_awready_i),
      .awid_i        (awid),
      .awaddr_i      (awaddr),
      .awlen_i       (awlen),
      .wvalid_i      (wvalid),
      .wready_i      (m_axi_wready_i),
      .wstrb_i       (wstrb),
      .queue_count_o (queue_count),
      .w_id_o        (w_id),
      .w_last_o      (w_last),
      .w_allowed_o   (w_allowed),
      .w_after_prev_o(w_after_prev)
  );

  // Bursts waiting for their response, jobs in the engine and the open save
  logic     [PendW-1:0] pending_b_q;
  logic     [PendW-1:0] jobs_open_q;
  logic     [PendW-1:0] unanswered_q;
  logic                 save_open_q;
  logic                 save_failed_q;
  ctx_req_t             save_q;
  logic                 b_take;
  logic                 save_start;
  logic                 save_end;

  assign b_take     = m_axi_bvalid_i && bready;
  assign save_start = cctx_req_valid && cctx_req_ready;
  assign save_end   = cctx_done_valid && cctx_done_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_b_q   <= '0;
      jobs_open_q   <= '0;
      unanswered_q  <= '0;
      save_open_q   <= 1'b0;
      save_failed_q <= 1'b0;
      save_q        <= '0;
    end else begin
      pending_b_q <= pending_b_q + PendW'(wvalid && m_axi_wready_i && wlast) - PendW'(b_take);
      jobs_open_q <= jobs_open_q + PendW'(cdst_req_valid && cdst_req_ready)
                   - PendW'(cwr_done_valid && cwr_done_ready_i);
      unanswered_q <= unanswered_q
                    + PendW'(awvalid && m_axi_awready_i && (awid == AxiIdW'(WrIdCompCtx)))
                    - PendW'(b_take && (m_axi_bid_i == AxiIdW'(WrIdCompCtx)));
      if (save_start) begin
        save_open_q   <= 1'b1;
        save_failed_q <= 1'b0;
        save_q        <= cctx_req_i;
      end else if (save_end) begin
        save_open_q <= 1'b0;
      end
      if (b_take && (m_axi_bid_i == AxiIdW'(WrIdCompCtx)) && m_axi_bresp_i[1]) begin
        save_failed_q <= 1'b1;
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  // Reset once at the start, then run free
  always_comb begin
    assume (init_q ? rst_ni : !rst_ni);
  end

  // Keep requests, extents and output beats until they are taken
  always_ff @(posedge clk_i) begin
    if (init_q && $past(rst_ni)) begin
      if ($past(cdst_req_valid_i && !cdst_req_ready)) begin
        assume (cdst_req_valid_i && (cdst_req_i == $past(cdst_req_i)));
      end
      if ($past(cdst_ext_valid_i && !cdst_ext_ready)) begin
        assume (cdst_ext_valid_i && (cdst_ext_i == $past(cdst_ext_i)));
      end
      if ($past(cout_valid_i && !cout_ready)) begin
        assume (cout_valid_i && (cout_i == $past(cout_i)));
      end
    end
  end

  // Give one job at a time a single extent in a small address range
  always_comb begin
    assume (!cdst_req_valid_i || (jobs_open_q == '0));
    assume (!cdst_ext_valid_i || cdst_ext_i.last);
    assume (cdst_ext_i.addr[AxiAddrW-1:AddrUsedW] == '0);
    assume (cdst_ext_i.len[LenW-1:LenUsedW] == '0);
    assume (cout_i.nbytes <= BeatCntW'(BeatBytes));
    assume (!cout_valid_i || cout_i.last || (cout_i.nbytes == BeatCntW'(BeatBytes)));
  end

  // Answer only bursts whose data is complete, on the ID of the task's client
  always_comb begin
    assume (!m_axi_bvalid_i || ((pending_b_q != '0)
                                && (m_axi_bid_i == (CtxTask ? AxiIdW'(WrIdCompCtx)
                                                            : AxiIdW'(WrIdCompOut)))));
  end

`ifdef FORMAL_CTX
  // Keep save requests and beats until they are taken
  always_ff @(posedge clk_i) begin
    if (init_q && $past(rst_ni)) begin
      if ($past(cctx_req_valid_i && !cctx_req_ready)) begin
        assume (cctx_req_valid_i && (cctx_req_i == $past(cctx_req_i)));
      end
      if ($past(cctx_valid_i && !cctx_ready)) begin
        assume (cctx_valid_i && (cctx_i == $past(cctx_i)));
      end
    end
  end

  // Give one save at a time any length in a small address range, with the output client idle
  always_comb begin
    assume (!cctx_req_valid_i || !save_open_q);
    assume (cctx_req_i.addr[AxiAddrW-1:AddrUsedW] == '0);
    assume (cctx_i.nbytes <= BeatCntW'(BeatBytes));
    assume (!cctx_valid_i || cctx_i.last || (cctx_i.nbytes == BeatCntW'(BeatBytes)));
  end

  logic [DictLenW-1:0] save_max;

  assign save_max = (save_q.len > DictLenW'(CtxHistBytes)) ? DictLenW'(CtxHistBytes) : save_q.len;

`ifdef FORMAL_CTX_COVER
  // Reach a save of more than one beat, a failed save and an empty save
  always_comb begin
    if (rst_ni) begin
      cover (save_end && (cctx_done.err == ErrNone)
             && (cctx_done.bytes_written > len_t'(BeatBytes)));
      cover (save_end && (cctx_done.err == ErrDstWrite));
      cover (save_end && (save_q.len == '0));
    end
  end
`elsif FORMAL_CTX_DONE
  // Check that the result comes after every response, with the tag, code and count of the save
  always_comb begin
    if (rst_ni && cctx_done_valid) begin
      assert (save_open_q);
      assert (unanswered_q == '0);
      assert (cctx_done.tag == save_q.tag);
      assert ((cctx_done.err == ErrDstWrite) == save_failed_q);
      assert (cctx_done.bytes_written <= len_t'(save_max));
    end
  end
`else
  // Check that every strobed byte of a save is inside its history area and written once
  always_comb begin
    if (rst_ni && wvalid && (queue_count != '0)) begin
      assert (w_id == IdxW'(CtxIdx));
      assert ((wstrb & ~w_allowed) == '0);
      assert ((wstrb == '0) || w_after_prev);
    end
  end

  // Check that a save issues bursts only while it is open
  always_comb begin
    if (rst_ni && awvalid) begin
      assert (awid == AxiIdW'(WrIdCompCtx));
      assert (save_open_q);
      assert (awaddr[4:0] == '0);
      assert ({1'b0, awaddr[6:5]} + awlen[2:0] <= 3'd3);
    end
  end
`endif
`endif

`ifdef FORMAL_SHAPE
  // Check the shape of every burst
  always_comb begin
    if (rst_ni && awvalid) begin
      assert (awaddr[4:0] == '0);
      assert (awlen <= 8'd3);
      assert ({1'b0, awaddr[6:5]} + awlen[2:0] <= 3'd3);
      assert ({1'b0, awaddr[11:5]} + awlen <= 8'd127);
      assert (awsize == 3'd5);
      assert (awburst == 2'b01);
      assert (awid == AxiIdW'(WrIdCompOut));
    end
  end

  // Check that data follows its address and ends with WLAST
  always_comb begin
    if (rst_ni && awvalid && m_axi_awready_i) begin
      assert (queue_count != QueueCntW'(QueueDepth));
    end
    if (rst_ni && wvalid) begin
      assert (queue_count != '0);
      assert (wlast == w_last);
    end
  end

  // Check that AW and W hold while stalled, leaving the data path out of the model
  always_ff @(posedge clk_i) begin
    if (init_q && rst_ni && $past(rst_ni)) begin
      if ($past(awvalid && !m_axi_awready_i)) begin
        assert (awvalid && (awaddr == $past(awaddr)) && (awlen == $past(awlen)) &&
                (awid == $past(awid)));
      end
      if ($past(wvalid && !m_axi_wready_i)) begin
        assert (wvalid && (wstrb == $past(wstrb)) && (wlast == $past(wlast)));
      end
    end
  end
`endif

`ifdef FORMAL_COVER
  // Reach a partly strobed beat and a full burst
  always_comb begin
    if (rst_ni) begin
      cover (wvalid && m_axi_wready_i && (wstrb != '0) && (wstrb != '1));
      cover (awvalid && m_axi_awready_i && (awlen == 8'd3));
    end
  end
`endif

`ifdef FORMAL_STROBE
  // Check that every strobed byte is inside the destination and written once
  always_comb begin
    if (rst_ni && wvalid && (queue_count != '0)) begin
      assert ((wstrb & ~w_allowed) == '0);
      assert ((wstrb == '0) || w_after_prev);
    end
  end
`endif
`endif

endmodule
