// Read engine formal harness

module abz_dma_rd_formal
  import abz_pkg::*;
  import abz_formal_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           csrc_req_valid_i,
    input buf_req_t       csrc_req_i,
    input dict_ref_t      csrc_dict_i,
    input logic           csrc_ready_i,
    input logic           dsrc_req_valid_i,
    input buf_req_t       dsrc_req_i,
    input logic           dsrc_ready_i,
    input logic           m_axi_arready_i,
    input logic           m_axi_rvalid_i,
    input logic           m_axi_rid_sel_i,
    input logic     [1:0] m_axi_rresp_i
);

  localparam int unsigned NumClients = 2;
  localparam int unsigned AddrUsedW = 13;
`ifdef FORMAL_LONG
  localparam int unsigned LenUsedW = 12;
`else
  localparam int unsigned LenUsedW = 8;
`endif
  localparam int unsigned MaxOpenJobs = 2;
  localparam int unsigned RespDepth = 16;
  localparam int unsigned RespPtrW = $clog2(RespDepth);
  localparam int unsigned FlightW = 6;
  localparam int unsigned PosW = AddrUsedW + 1;
  localparam int unsigned ProgressBound = 16;
`ifdef FORMAL_DICT
  // The decompressor's dictionary client takes the place of its source client
  localparam logic [AxiIdW-1:0] SecondId = AxiIdW'(RdIdDecDict);
`else
  localparam logic [AxiIdW-1:0] SecondId = AxiIdW'(RdIdDecompSrc);
`endif

  logic                      sqe_req_ready;
  logic                      sqe_valid;
  beat_t                     sqe_beat;
  logic                      cdst_walk_ready;
  logic                      cdst_ext_valid;
  extent_t                   cdst_ext;
  logic                      ddst_walk_ready;
  logic                      ddst_ext_valid;
  extent_t                   ddst_ext;
  logic                      arvalid;
  logic     [    AxiIdW-1:0] arid;
  addr_t                     araddr;
  logic     [   AxiLenW-1:0] arlen;
  logic     [           2:0] arsize;
  logic     [           1:0] arburst;
  logic                      rready;
  logic     [    AxiIdW-1:0] rid;
  logic     [  AxiDataW-1:0] rdata;
  logic                      rlast;
  logic                      rd_idle;

  logic     [NumClients-1:0] req_valid;
  logic     [NumClients-1:0] req_ready;
  buf_req_t [NumClients-1:0] req;
  logic     [NumClients-1:0] out_valid;
  logic     [NumClients-1:0] out_ready;
  beat_t    [NumClients-1:0] out;
  logic     [    AxiIdW-1:0] client_id       [NumClients];
  csrc_req_t                 csrc_req;
  dict_ref_t                 ddict_req;
  logic                      dsrc_req_ready;
  logic                      dsrc_valid;
  beat_t                     dsrc_beat;
  logic                      ddict_req_ready;
  logic                      ddict_valid;
  beat_t                     ddict_beat;

  assign req_valid    = {dsrc_req_valid_i, csrc_req_valid_i};
  assign req          = {dsrc_req_i, csrc_req_i};
  assign out_ready    = {dsrc_ready_i, csrc_ready_i};
  assign client_id[0] = AxiIdW'(RdIdCompSrc);
  assign client_id[1] = SecondId;

  // Give the compressor source a dictionary only while the dictionary client is in use
  assign csrc_req.src = req[0];
`ifdef FORMAL_DICT
  assign csrc_req.dict = csrc_dict_i;
`else
  assign csrc_req.dict = '0;
`endif
  assign ddict_req.addr = req[1].addr;
  assign ddict_req.len = DictLenW'(req[1].len);

`ifdef FORMAL_DICT
  assign req_ready[1] = ddict_req_ready;
  assign out_valid[1] = ddict_valid;
  assign out[1]       = ddict_beat;
`else
  assign req_ready[1] = dsrc_req_ready;
  assign out_valid[1] = dsrc_valid;
  assign out[1]       = dsrc_beat;
`endif

  abz_dma_rd u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sqe_req_valid_i  (1'b0),
      .sqe_req_ready_o  (sqe_req_ready),
      .sqe_req_i        ('0),
      .sqe_valid_o      (sqe_valid),
      .sqe_ready_i      (1'b1),
      .sqe_o            (sqe_beat),
      .csrc_req_valid_i (req_valid[0]),
      .csrc_req_ready_o (req_ready[0]),
      .csrc_req_i       (csrc_req),
      .csrc_valid_o     (out_valid[0]),
      .csrc_ready_i     (out_ready[0]),
      .csrc_o           (out[0]),
      .dsrc_req_valid_i (req_valid[1] && (SecondId == AxiIdW'(RdIdDecompSrc))),
      .dsrc_req_ready_o (dsrc_req_ready),
      .dsrc_req_i       (req[1]),
      .dsrc_valid_o     (dsrc_valid),
      .dsrc_ready_i     (out_ready[1]),
      .dsrc_o           (dsrc_beat),
      .ddict_req_valid_i(req_valid[1] && (SecondId == AxiIdW'(RdIdDecDict))),
      .ddict_req_ready_o(ddict_req_ready),
      .ddict_req_i      (ddict_req),
      .ddict_valid_o    (ddict_valid),
      .ddict_ready_i    (out_ready[1]),
      .ddict_o          (ddict_beat),
      .cdst_walk_valid_i(1'b0),
      .cdst_walk_ready_o(cdst_walk_ready),
      .cdst_walk_i      ('0),
      .cdst_ext_valid_o (cdst_ext_valid),
      .cdst_ext_ready_i (1'b1),
      .cdst_ext_o       (cdst_ext),
      .ddst_walk_valid_i(1'b0),
      .ddst_walk_ready_o(ddst_walk_ready),
      .ddst_walk_i      ('0),
      .ddst_ext_valid_o (ddst_ext_valid),
      .ddst_ext_ready_i (1'b1),
      .ddst_ext_o       (ddst_ext),
      .m_axi_arvalid_o  (arvalid),
      .m_axi_arready_i  (m_axi_arready_i),
      .m_axi_arid_o     (arid),
      .m_axi_araddr_o   (araddr),
      .m_axi_arlen_o    (arlen),
      .m_axi_arsize_o   (arsize),
      .m_axi_arburst_o  (arburst),
      .m_axi_rvalid_i   (m_axi_rvalid_i),
      .m_axi_rready_o   (rready),
      .m_axi_rid_i      (rid),
      .m_axi_rdata_i    (rdata),
      .m_axi_rresp_i    (m_axi_rresp_i),
      .m_axi_rlast_i    (rlast),
      .rd_idle_o        (rd_idle)
  );

  logic ar_take;
  logic r_take;

  assign ar_take = arvalid && m_axi_arready_i;
  assign r_take  = m_axi_rvalid_i && rready;

  // Memory model: bursts of each client ID answered in AR order
  logic  [      PosW-6:0] resp_beat_addr_q[NumClients] [RespDepth];
  logic  [           1:0] resp_len_q      [NumClients] [RespDepth];
  logic  [  RespPtrW-1:0] resp_wr_q       [NumClients];
  logic  [  RespPtrW-1:0] resp_rd_q       [NumClients];
  logic  [    RespPtrW:0] resp_count_q    [NumClients];
  logic  [           1:0] resp_beat_q     [NumClients];
  logic  [NumClients-1:0] r_hit;
  logic  [NumClients-1:0] ar_hit;
  logic                   r_sel;
  addr_t                  r_addr;

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      r_hit[c]  = m_axi_rvalid_i && (rid == client_id[c]);
      ar_hit[c] = ar_take && (arid == client_id[c]);
    end
  end

  assign r_sel = r_hit[1];
  assign r_addr = addr_t'({resp_beat_addr_q[r_sel][resp_rd_q[r_sel]], 5'd0})
                + addr_t'({resp_beat_q[r_sel], 5'd0});
  assign rlast = (resp_beat_q[r_sel] == resp_len_q[r_sel][resp_rd_q[r_sel]]);
  assign rid = m_axi_rid_sel_i ? client_id[1] : client_id[0];

  // Leave the data out of every proof but the data proof
`ifdef FORMAL_DATA
  assign rdata = rd_beat(r_addr, rid, 1'b1);
`else
  assign rdata = '0;
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumClients; c++) begin
        resp_wr_q[c]    <= '0;
        resp_rd_q[c]    <= '0;
        resp_count_q[c] <= '0;
        resp_beat_q[c]  <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < NumClients; c++) begin
        if (ar_hit[c]) begin
          resp_wr_q[c] <= resp_wr_q[c] + 1'b1;
        end
        if (r_hit[c] && r_take) begin
          resp_beat_q[c] <= rlast ? 2'd0 : resp_beat_q[c] + 2'd1;
          if (rlast) begin
            resp_rd_q[c] <= resp_rd_q[c] + 1'b1;
          end
        end
        resp_count_q[c] <= resp_count_q[c] + (RespPtrW + 1)'(ar_hit[c])
                         - (RespPtrW + 1)'(r_hit[c] && r_take && rlast);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (ar_hit[c]) begin
        resp_beat_addr_q[c][resp_wr_q[c]] <= araddr[PosW-1:5];
        resp_len_q[c][resp_wr_q[c]]       <= arlen[1:0];
      end
    end
  end

  // Bursts in flight from AR handshake to RLAST, of all clients and of the second one
  logic [FlightW-1:0] in_flight_q;
  logic [FlightW-1:0] second_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q     <= '0;
      second_flight_q <= '0;
    end else begin
      in_flight_q     <= in_flight_q + FlightW'(ar_take) - FlightW'(r_take && rlast);
      second_flight_q <= second_flight_q + FlightW'(ar_hit[1])
                       - FlightW'(r_hit[1] && r_take && rlast);
    end
  end

  // Jobs of each client, seen from the AR side and from the output side
  logic [NumClients-1:0] req_take;
  logic [NumClients-1:0] out_take;
  logic [           1:0] open_jobs   [NumClients];
  logic [NumClients-1:0] ar_expected;
  logic [NumClients-1:0] ar_addr_ok;
  logic [NumClients-1:0] ar_len_ok;
  logic [NumClients-1:0] lanes_ok;
  logic [NumClients-1:0] count_ok;

  for (genvar c = 0; c < NumClients; c++) begin : g_track
    assign req_take[c] = req_valid[c] && req_ready[c];
    assign out_take[c] = out_valid[c] && out_ready[c];

    abz_dma_rd_job_track #(
        .PosW    (PosW),
        .JobLenW (LenUsedW),
        .Id      ((c == 0) ? AxiIdW'(RdIdCompSrc) : SecondId),
        .MarkOnly(1'b1)
    ) u_track (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_take_i   (req_take[c]),
        .req_addr_i   (req[c].addr),
        .req_len_i    (req[c].len),
        .req_dict_i   ((c == 0) && (csrc_req.dict.len != '0)),
        .req_dict_addr_i(csrc_req.dict.addr),
        .req_dict_len_i(len_t'(csrc_req.dict.len)),
        .ar_take_i    (ar_hit[c]),
        .ar_addr_i    (araddr),
        .ar_len_i     (arlen),
        .out_take_i   (out_take[c]),
        .out_i        (out[c]),
        .open_jobs_o  (open_jobs[c]),
        .ar_expected_o(ar_expected[c]),
        .ar_addr_ok_o (ar_addr_ok[c]),
        .ar_len_ok_o  (ar_len_ok[c]),
        .lanes_ok_o   (lanes_ok[c]),
        .count_ok_o   (count_ok[c])
    );
  end

  // Count the cycles in which a client with an open job neither moved nor waited on its
  // environment (its consumer, the AR channel or R data while reads are in flight)
  logic [NumClients-1:0] env_stall;
  logic [           4:0] idle_cycles_q[NumClients];

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      env_stall[c] = (out_valid[c] && !out_ready[c]) || (arvalid && !m_axi_arready_i)
                  || ((in_flight_q != '0) && !m_axi_rvalid_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumClients; c++) begin
        idle_cycles_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < NumClients; c++) begin
        if ((open_jobs[c] == '0) || out_take[c] || req_take[c]) begin
          idle_cycles_q[c] <= '0;
        end else if (!env_stall[c] && (idle_cycles_q[c] != '1)) begin
          idle_cycles_q[c] <= idle_cycles_q[c] + 5'd1;
        end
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

  // Hold each request until taken, and keep at most two jobs open per client
  always_ff @(posedge clk_i) begin
    if (init_q && $past(rst_ni)) begin
      if ($past(csrc_req_valid_i && !req_ready[0])) begin
        assume (csrc_req_valid_i && (csrc_req_i == $past(csrc_req_i))
                && (csrc_dict_i == $past(csrc_dict_i)));
      end
      if ($past(dsrc_req_valid_i && !req_ready[1])) begin
        assume (dsrc_req_valid_i && (dsrc_req_i == $past(dsrc_req_i)));
      end
    end
  end

`ifdef FORMAL_PROGRESS
  always_comb begin
    assume (!dsrc_req_valid_i);
  end
`endif

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      assume (!req_valid[c] || (open_jobs[c] < 2'(MaxOpenJobs)));
      assume (!req[c].sg && (req[c].sg_count == '0));
      assume (req[c].addr[AxiAddrW-1:AddrUsedW] == '0);
      assume (req[c].len[LenW-1:LenUsedW] == '0);
    end
    assume (csrc_dict_i.addr[AxiAddrW-1:AddrUsedW] == '0);
    assume (csrc_dict_i.len[DictLenW-1:LenUsedW] == '0);
    // A request with a dictionary opens two jobs, which is all the tracker holds
    if (csrc_dict_i.len != '0) begin
      assume (!req_valid[0] || (open_jobs[0] == '0));
    end
  end

  // Answer only bursts in flight, on the ID that asked
  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      assume (!r_hit[c] || (resp_count_q[c] != '0));
    end
  end

`ifndef FORMAL_SHAPE
  always_comb begin
    assume (!m_axi_rresp_i[1]);
  end
`endif


`ifdef FORMAL_SHAPE
  // Check the shape of every burst and the bound on reads in flight
  always_comb begin
    if (rst_ni) begin
      assert (in_flight_q <= FlightW'(MaxRdOutstanding));
    end
    if (rst_ni && arvalid) begin
      assert (araddr[4:0] == '0);
      assert (arlen <= 8'(BurstBeats - 1));
      assert ({1'b0, araddr[6:5]} + arlen[2:0] <= 3'(BurstBeats - 1));
      assert ({1'b0, araddr[11:5]} + arlen <= 8'd127);
      assert (arsize == 3'd5);
      assert (arburst == 2'b01);
      assert ((arid == client_id[0]) || (arid == client_id[1]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_q && rst_ni && $past(rst_ni) && $past(arvalid && !m_axi_arready_i)) begin
      assert (arvalid && (arid == $past(arid)) && (araddr == $past(araddr)) &&
              (arlen == $past(arlen)));
    end
  end
`endif

`ifdef FORMAL_BURSTS
  // Check that each client reads its own buffer in order, in whole blocks
  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (rst_ni && ar_hit[c]) begin
        assert (ar_expected[c]);
        assert (ar_addr_ok[c]);
        assert (ar_len_ok[c]);
      end
    end
  end
`endif

`ifdef FORMAL_ENDS
  // Check that each job ends after exactly its own bytes
  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (rst_ni && out_valid[c]) begin
        assert (open_jobs[c] != '0);
        assert (out[c].err == ErrNone);
        assert (count_ok[c]);
      end
    end
  end
`endif

`ifdef FORMAL_FLIGHT
  // Withhold every R beat so that reads pile up against the limit
  always_comb begin
    assume (!m_axi_rvalid_i);
    if (rst_ni) begin
      assert (in_flight_q <= FlightW'(MaxRdOutstanding));
    end
  end
`endif

`ifdef FORMAL_DICT
  // Check the dictionary client's own limit, and that a failed beat reports DICT_READ
  always_comb begin
    if (rst_ni) begin
      assert (second_flight_q <= FlightW'(abz_dma_pkg::MaxDictRdOutstanding));
    end
    if (rst_ni && out_valid[1]) begin
      assert ((out[1].err == ErrNone) || (out[1].err == ErrDictRead));
    end
  end

`ifdef FORMAL_COVER
  logic csrc_dict_open_q;

  // Note a compressor source job with a dictionary until its source stream ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csrc_dict_open_q <= 1'b0;
    end else if (req_take[0] && (csrc_dict_i.len != '0)) begin
      csrc_dict_open_q <= 1'b1;
    end else if (out_take[0] && out[0].last && (open_jobs[0] == 2'd1)) begin
      csrc_dict_open_q <= 1'b0;
    end
  end

  // Reach the limit, a failed dictionary, a whole one, and a source stream behind its dictionary
  always_comb begin
    if (rst_ni) begin
      cover (csrc_dict_open_q && out_valid[0] && out[0].last && (out[0].nbytes != '0)
             && (open_jobs[0] == 2'd1));
      cover (second_flight_q == FlightW'(abz_dma_pkg::MaxDictRdOutstanding));
      cover (out_valid[1] && out[1].last && (out[1].err == ErrDictRead));
      cover (out_valid[1] && out[1].last && (out[1].nbytes != '0) && (out[1].err == ErrNone)
             && (open_jobs[1] == 2'd2));
    end
  end
`endif
`endif

`ifdef FORMAL_DATA
  // Check that every byte reaches its own client once and in order
  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (rst_ni && out_valid[c]) begin
        assert (lanes_ok[c]);
      end
    end
  end
`endif

`ifdef FORMAL_PROGRESS
  // Check that a client with an open job moves within the bound
  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (rst_ni) begin
        assert (idle_cycles_q[c] < 5'(ProgressBound));
      end
    end
  end
`endif
`endif

endmodule
