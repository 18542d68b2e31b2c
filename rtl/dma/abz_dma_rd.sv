// DMA read engine

module abz_dma_rd
  import abz_pkg::*;
  import abz_dma_pkg::*;
#(
    // Buffer beats of each client
    parameter int unsigned SqeDepth      = 8,
    parameter int unsigned SrcDepth      = 64,
    parameter int unsigned SrcInfoDepth  = 32,
    parameter int unsigned ListDepth     = 8,
    parameter int unsigned DictDepth     = 32,
    parameter int unsigned DictInfoDepth = 16,
    // Clients present, for a reduced build
    parameter bit          SqeRead       = 1'b1,
    parameter bit          DecompRead    = 1'b1,
    parameter bit          DstWalks      = 1'b1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // descriptor fetch
    input  logic                    sqe_req_valid_i,
    output logic                    sqe_req_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // A descriptor is always a plain buffer and needs no tag
    input  buf_req_t                sqe_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    sqe_valid_o,
    input  logic                    sqe_ready_i,
    output beat_t                   sqe_o,
    // compressor source
    input  logic                    csrc_req_valid_i,
    output logic                    csrc_req_ready_o,
    input  csrc_req_t               csrc_req_i,
    output logic                    csrc_valid_o,
    input  logic                    csrc_ready_i,
    output beat_t                   csrc_o,
    // decompressor source
    input  logic                    dsrc_req_valid_i,
    output logic                    dsrc_req_ready_o,
    input  buf_req_t                dsrc_req_i,
    output logic                    dsrc_valid_o,
    input  logic                    dsrc_ready_i,
    output beat_t                   dsrc_o,
    // decompressor dictionary
    input  logic                    ddict_req_valid_i,
    output logic                    ddict_req_ready_o,
    input  dict_ref_t               ddict_req_i,
    output logic                    ddict_valid_o,
    input  logic                    ddict_ready_i,
    output beat_t                   ddict_o,
    // destination walks for the write engine
    input  logic                    cdst_walk_valid_i,
    output logic                    cdst_walk_ready_o,
    input  buf_req_t                cdst_walk_i,
    output logic                    cdst_ext_valid_o,
    input  logic                    cdst_ext_ready_i,
    output extent_t                 cdst_ext_o,
    input  logic                    ddst_walk_valid_i,
    output logic                    ddst_walk_ready_o,
    input  buf_req_t                ddst_walk_i,
    output logic                    ddst_ext_valid_o,
    input  logic                    ddst_ext_ready_i,
    output extent_t                 ddst_ext_o,
    // AXI4 read channels
    output logic                    m_axi_arvalid_o,
    input  logic                    m_axi_arready_i,
    output logic     [  AxiIdW-1:0] m_axi_arid_o,
    output logic     [AxiAddrW-1:0] m_axi_araddr_o,
    output logic     [ AxiLenW-1:0] m_axi_arlen_o,
    output logic     [         2:0] m_axi_arsize_o,
    output logic     [         1:0] m_axi_arburst_o,
    input  logic                    m_axi_rvalid_i,
    output logic                    m_axi_rready_o,
    input  logic     [  AxiIdW-1:0] m_axi_rid_i,
    input  logic     [AxiDataW-1:0] m_axi_rdata_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bit 1 alone tells a failed response from OKAY or EXOKAY
    input  logic     [         1:0] m_axi_rresp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    m_axi_rlast_i,
    output logic                    rd_idle_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned ClientIdxW = $clog2(NumRdClients);
  localparam int unsigned OutstandingW = $clog2(MaxRdOutstanding + 1);
  localparam logic [2:0] SizeFullBeat = 3'($clog2(BeatBytes));
  localparam logic [1:0] BurstIncr = 2'b01;

  // Client index equals the AXI ID of the client
  localparam logic [ClientIdxW-1:0] CliSqe = ClientIdxW'(RdIdSqe);
  localparam logic [ClientIdxW-1:0] CliCompSrc = ClientIdxW'(RdIdCompSrc);
  localparam logic [ClientIdxW-1:0] CliDecompSrc = ClientIdxW'(RdIdDecompSrc);
  localparam logic [ClientIdxW-1:0] CliCompSrcSg = ClientIdxW'(RdIdCompSrcSg);
  localparam logic [ClientIdxW-1:0] CliCompDstSg = ClientIdxW'(RdIdCompDstSg);
  localparam logic [ClientIdxW-1:0] CliDecSrcSg = ClientIdxW'(RdIdDecSrcSg);
  localparam logic [ClientIdxW-1:0] CliDecDstSg = ClientIdxW'(RdIdDecDstSg);
  localparam logic [ClientIdxW-1:0] CliDecDict = ClientIdxW'(RdIdDecDict);
  localparam int unsigned DictFlightW = $clog2(MaxDictRdOutstanding + 1);

  logic       [NumRdClients-1:0] ar_req;
  logic       [NumRdClients-1:0] ar_gnt;
  burst_req_t [NumRdClients-1:0] ar_burst;
  logic       [NumRdClients-1:0] r_valid;
  logic       [NumRdClients-1:0] client_idle;
  logic                          r_err;
  logic       [  ClientIdxW-1:0] r_idx;
  logic       [ DictFlightW-1:0] dict_flight_q;

  assign r_idx = m_axi_rid_i[ClientIdxW-1:0];

  // SLVERR and DECERR fail a beat, OKAY and EXOKAY pass
  assign r_err = m_axi_rresp_i[1];

  // Clients

  if (SqeRead) begin : g_sqe
    extent_t sqe_ext;

    assign sqe_ext.addr = sqe_req_i.addr;
    assign sqe_ext.len  = sqe_req_i.len;
    assign sqe_ext.last = 1'b1;
    assign sqe_ext.err  = ErrNone;

    /* verilator lint_off PINCONNECTEMPTY */
    // A descriptor is one extent, so it never has extents left to abandon
    abz_dma_rd_chan #(
        .DataDepth(SqeDepth),
        .InfoDepth(SqeDepth),
        .ReadErr  (ErrSrcRead)
    ) u_sqe (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .ext_valid_i  (sqe_req_valid_i),
        .ext_ready_o  (sqe_req_ready_o),
        .ext_i        (sqe_ext),
        .ext_dict_i   (1'b0),
        .abort_i      (1'b0),
        .ext_abandon_o(),
        .ar_req_o     (ar_req[CliSqe]),
        .ar_gnt_i     (ar_gnt[CliSqe]),
        .ar_o         (ar_burst[CliSqe]),
        .r_valid_i    (r_valid[CliSqe]),
        .r_err_i      (r_err),
        .r_data_i     (m_axi_rdata_i),
        .out_valid_o  (sqe_valid_o),
        .out_ready_i  (sqe_ready_i),
        .out_o        (sqe_o),
        .idle_o       (client_idle[CliSqe])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end else begin : g_no_sqe
    // Tie off the absent client
    logic unused_sqe;

    assign unused_sqe          = ^{sqe_req_valid_i, sqe_ready_i, ar_gnt[CliSqe], r_valid[CliSqe]};
    assign sqe_req_ready_o     = 1'b0;
    assign sqe_valid_o         = 1'b0;
    assign sqe_o               = '0;
    assign ar_req[CliSqe]      = 1'b0;
    assign ar_burst[CliSqe]    = '0;
    assign client_idle[CliSqe] = 1'b1;
  end

  abz_dma_rd_src #(
      .DataDepth(SrcDepth),
      .InfoDepth(SrcInfoDepth),
      .ListDepth(ListDepth)
  ) u_csrc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (csrc_req_valid_i),
      .req_ready_o   (csrc_req_ready_o),
      .req_i         (csrc_req_i.src),
      .dict_i        (csrc_req_i.dict),
      .out_valid_o   (csrc_valid_o),
      .out_ready_i   (csrc_ready_i),
      .out_o         (csrc_o),
      .data_ar_req_o (ar_req[CliCompSrc]),
      .data_ar_gnt_i (ar_gnt[CliCompSrc]),
      .data_ar_o     (ar_burst[CliCompSrc]),
      .data_r_valid_i(r_valid[CliCompSrc]),
      .list_ar_req_o (ar_req[CliCompSrcSg]),
      .list_ar_gnt_i (ar_gnt[CliCompSrcSg]),
      .list_ar_o     (ar_burst[CliCompSrcSg]),
      .list_r_valid_i(r_valid[CliCompSrcSg]),
      .r_err_i       (r_err),
      .r_data_i      (m_axi_rdata_i),
      .data_idle_o   (client_idle[CliCompSrc]),
      .list_idle_o   (client_idle[CliCompSrcSg])
  );

  if (DecompRead) begin : g_dsrc
    abz_dma_rd_src #(
        .DataDepth(SrcDepth),
        .InfoDepth(SrcInfoDepth),
        .ListDepth(ListDepth)
    ) u_dsrc (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .req_valid_i   (dsrc_req_valid_i),
        .req_ready_o   (dsrc_req_ready_o),
        .req_i         (dsrc_req_i),
        .dict_i        ('0),
        .out_valid_o   (dsrc_valid_o),
        .out_ready_i   (dsrc_ready_i),
        .out_o         (dsrc_o),
        .data_ar_req_o (ar_req[CliDecompSrc]),
        .data_ar_gnt_i (ar_gnt[CliDecompSrc]),
        .data_ar_o     (ar_burst[CliDecompSrc]),
        .data_r_valid_i(r_valid[CliDecompSrc]),
        .list_ar_req_o (ar_req[CliDecSrcSg]),
        .list_ar_gnt_i (ar_gnt[CliDecSrcSg]),
        .list_ar_o     (ar_burst[CliDecSrcSg]),
        .list_r_valid_i(r_valid[CliDecSrcSg]),
        .r_err_i       (r_err),
        .r_data_i      (m_axi_rdata_i),
        .data_idle_o   (client_idle[CliDecompSrc]),
        .list_idle_o   (client_idle[CliDecSrcSg])
    );

    extent_t ddict_ext;
    logic    ddict_ar_req;

    assign ddict_ext.addr = ddict_req_i.addr;
    assign ddict_ext.len  = len_t'(ddict_req_i.len);
    assign ddict_ext.last = 1'b1;
    assign ddict_ext.err  = ErrNone;

    /* verilator lint_off PINCONNECTEMPTY */
    // A dictionary is one extent, so it never has extents left to abandon
    abz_dma_rd_chan #(
        .DataDepth(DictDepth),
        .InfoDepth(DictInfoDepth),
        .ReadErr  (ErrDictRead)
    ) u_ddict (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .ext_valid_i  (ddict_req_valid_i),
        .ext_ready_o  (ddict_req_ready_o),
        .ext_i        (ddict_ext),
        .ext_dict_i   (1'b1),
        .abort_i      (1'b0),
        .ext_abandon_o(),
        .ar_req_o     (ddict_ar_req),
        .ar_gnt_i     (ar_gnt[CliDecDict]),
        .ar_o         (ar_burst[CliDecDict]),
        .r_valid_i    (r_valid[CliDecDict]),
        .r_err_i      (r_err),
        .r_data_i     (m_axi_rdata_i),
        .out_valid_o  (ddict_valid_o),
        .out_ready_i  (ddict_ready_i),
        .out_o        (ddict_o),
        .idle_o       (client_idle[CliDecDict])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Hold the dictionary client to its own share of the reads in flight
    assign ar_req[CliDecDict] = ddict_ar_req
                             && (dict_flight_q < DictFlightW'(MaxDictRdOutstanding));
  end else begin : g_no_dsrc
    // Tie off the absent client
    logic unused_dsrc;

    assign unused_dsrc = ^{dsrc_req_valid_i, dsrc_req_i, dsrc_ready_i, ar_gnt[CliDecompSrc],
                           ar_gnt[CliDecSrcSg], r_valid[CliDecompSrc], r_valid[CliDecSrcSg],
                           ddict_req_valid_i, ddict_req_i, ddict_ready_i, ar_gnt[CliDecDict],
                           r_valid[CliDecDict], dict_flight_q};
    assign dsrc_req_ready_o = 1'b0;
    assign dsrc_valid_o = 1'b0;
    assign dsrc_o = '0;
    assign ddict_req_ready_o = 1'b0;
    assign ddict_valid_o = 1'b0;
    assign ddict_o = '0;
    assign ar_req[CliDecDict] = 1'b0;
    assign ar_burst[CliDecDict] = '0;
    assign client_idle[CliDecDict] = 1'b1;
    assign ar_req[CliDecompSrc] = 1'b0;
    assign ar_burst[CliDecompSrc] = '0;
    assign ar_req[CliDecSrcSg] = 1'b0;
    assign ar_burst[CliDecSrcSg] = '0;
    assign client_idle[CliDecompSrc] = 1'b1;
    assign client_idle[CliDecSrcSg] = 1'b1;
  end

  if (DstWalks) begin : g_dst_walks
    abz_dma_sg_walk #(
        .ListDepth(ListDepth)
    ) u_cdst_walk (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_valid_i(cdst_walk_valid_i),
        .req_ready_o(cdst_walk_ready_o),
        .req_i      (cdst_walk_i),
        .ext_valid_o(cdst_ext_valid_o),
        .ext_ready_i(cdst_ext_ready_i),
        .ext_o      (cdst_ext_o),
        .stop_i     (1'b0),
        .ar_req_o   (ar_req[CliCompDstSg]),
        .ar_gnt_i   (ar_gnt[CliCompDstSg]),
        .ar_o       (ar_burst[CliCompDstSg]),
        .r_valid_i  (r_valid[CliCompDstSg]),
        .r_err_i    (r_err),
        .r_data_i   (m_axi_rdata_i),
        .idle_o     (client_idle[CliCompDstSg])
    );

    abz_dma_sg_walk #(
        .ListDepth(ListDepth)
    ) u_ddst_walk (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_valid_i(ddst_walk_valid_i),
        .req_ready_o(ddst_walk_ready_o),
        .req_i      (ddst_walk_i),
        .ext_valid_o(ddst_ext_valid_o),
        .ext_ready_i(ddst_ext_ready_i),
        .ext_o      (ddst_ext_o),
        .stop_i     (1'b0),
        .ar_req_o   (ar_req[CliDecDstSg]),
        .ar_gnt_i   (ar_gnt[CliDecDstSg]),
        .ar_o       (ar_burst[CliDecDstSg]),
        .r_valid_i  (r_valid[CliDecDstSg]),
        .r_err_i    (r_err),
        .r_data_i   (m_axi_rdata_i),
        .idle_o     (client_idle[CliDecDstSg])
    );
  end else begin : g_no_dst_walks
    // Tie off the absent client
    logic unused_dst_walks;

    assign unused_dst_walks = ^{cdst_walk_valid_i, cdst_walk_i, cdst_ext_ready_i,
                                ddst_walk_valid_i, ddst_walk_i, ddst_ext_ready_i,
                                ar_gnt[CliCompDstSg], ar_gnt[CliDecDstSg],
                                r_valid[CliCompDstSg], r_valid[CliDecDstSg]};
    assign cdst_walk_ready_o = 1'b0;
    assign cdst_ext_valid_o = 1'b0;
    assign cdst_ext_o = '0;
    assign ddst_walk_ready_o = 1'b0;
    assign ddst_ext_valid_o = 1'b0;
    assign ddst_ext_o = '0;
    assign ar_req[CliCompDstSg] = 1'b0;
    assign ar_burst[CliCompDstSg] = '0;
    assign ar_req[CliDecDstSg] = 1'b0;
    assign ar_burst[CliDecDstSg] = '0;
    assign client_idle[CliCompDstSg] = 1'b1;
    assign client_idle[CliDecDstSg] = 1'b1;
  end

  // Address channel

  logic                          ar_valid_q;
  logic       [  ClientIdxW-1:0] ar_id_q;
  burst_req_t                    ar_q;
  logic       [OutstandingW-1:0] outstanding_q;
  logic                          ar_free;
  logic                          ar_load;
  logic       [  ClientIdxW-1:0] gnt_idx;
  logic       [NumRdClients-1:0] gnt_raw;
  logic       [NumRdClients-1:0] arb_req;
  logic                          r_done;

  // Drop the dictionary request while the compressor source asks, because a decompressor
  // preload must not take reads from the compressor's 8 bytes a cycle
  always_comb begin
    arb_req = ar_req;
    if (ar_req[CliCompSrc]) begin
      arb_req[CliDecDict] = 1'b0;
    end
  end

  assign ar_free = !ar_valid_q || m_axi_arready_i;
  assign ar_load = ar_free && (outstanding_q < OutstandingW'(MaxRdOutstanding)) && (arb_req != '0);
  assign ar_gnt  = ar_load ? gnt_raw : '0;
  assign r_done  = m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i;

  abz_rr_arb #(
      .N(NumRdClients)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_req),
      .advance_i(ar_load),
      .gnt_o    (gnt_raw),
      .gnt_idx_o(gnt_idx)
  );

  // Count a burst from its grant until its last R beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q    <= 1'b0;
      ar_id_q       <= '0;
      ar_q          <= '0;
      outstanding_q <= '0;
    end else begin
      if (ar_load) begin
        ar_valid_q <= 1'b1;
        ar_id_q    <= gnt_idx;
        ar_q       <= ar_burst[gnt_idx];
      end else if (m_axi_arready_i) begin
        ar_valid_q <= 1'b0;
      end
      outstanding_q <= outstanding_q + OutstandingW'(ar_load) - OutstandingW'(r_done);
    end
  end

  // Count the dictionary client's bursts the same way
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dict_flight_q <= '0;
    end else begin
      dict_flight_q <= dict_flight_q + DictFlightW'(ar_gnt[CliDecDict])
                     - DictFlightW'(r_valid[CliDecDict] && m_axi_rlast_i);
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o    = AxiIdW'(ar_id_q);
  assign m_axi_araddr_o  = ar_q.addr;
  assign m_axi_arlen_o   = AxiLenW'(ar_q.len);
  assign m_axi_arsize_o  = SizeFullBeat;
  assign m_axi_arburst_o = BurstIncr;

  // Data channel

  logic rready_q;

  // Hold RREADY low only in reset, because every read has room reserved
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign m_axi_rready_o = rready_q;

  always_comb begin
    r_valid = '0;
    if (m_axi_rvalid_i && m_axi_rready_o && (m_axi_rid_i < AxiIdW'(NumRdClients))) begin
      r_valid[r_idx] = 1'b1;
    end
  end

  assign rd_idle_o = !ar_valid_q && (outstanding_q == '0) && (client_idle == '1);

  // Checks

  `ABZ_ASSERT_HANDSHAKE(ArHold_A, m_axi_arvalid_o, m_axi_arready_i, {m_axi_arid_o, m_axi_araddr_o,
                                                                     m_axi_arlen_o})
  `ABZ_ASSERT_HANDSHAKE(SqeHold_A, sqe_valid_o, sqe_ready_i, sqe_o)
  `ABZ_ASSERT_HANDSHAKE(CsrcHold_A, csrc_valid_o, csrc_ready_i, csrc_o)
  `ABZ_ASSERT_HANDSHAKE(DsrcHold_A, dsrc_valid_o, dsrc_ready_i, dsrc_o)
  `ABZ_ASSERT_HANDSHAKE(DdictHold_A, ddict_valid_o, ddict_ready_i, ddict_o)
  `ABZ_ASSERT_HANDSHAKE(CdstExtHold_A, cdst_ext_valid_o, cdst_ext_ready_i, cdst_ext_o)
  `ABZ_ASSERT_HANDSHAKE(DdstExtHold_A, ddst_ext_valid_o, ddst_ext_ready_i, ddst_ext_o)
  `ABZ_ASSERT(ArAligned_A, m_axi_arvalid_o |-> m_axi_araddr_o[BeatOffW-1:0] == '0)
  `ABZ_ASSERT(ArLenMax_A, m_axi_arvalid_o |-> m_axi_arlen_o < AxiLenW'(BurstBeats))
  `ABZ_ASSERT(
      ArNo4kCross_A,
      m_axi_arvalid_o |-> (m_axi_araddr_o[11:0] >> BeatOffW) + 12'(m_axi_arlen_o) < 12'(4096 / BeatBytes))
  `ABZ_ASSERT(
      ArInBlock_A,
      m_axi_arvalid_o |-> 3'(m_axi_araddr_o[BeatOffW+:BurstLenW]) + 3'(m_axi_arlen_o) < 3'(BurstBeats))
  `ABZ_ASSERT(ArIdKnown_A, m_axi_arvalid_o |-> m_axi_arid_o < AxiIdW'(NumRdClients))
  `ABZ_ASSERT(OutstandingMax_A, outstanding_q <= OutstandingW'(MaxRdOutstanding))
  `ABZ_ASSERT(DictFlightMax_A, dict_flight_q <= DictFlightW'(MaxDictRdOutstanding))
  `ABZ_ASSERT(DictLosesToCompSrc_A, ar_gnt[CliDecDict] |-> !ar_req[CliCompSrc])
  `ABZ_ASSERT(RIdKnown_A, m_axi_rvalid_i |-> m_axi_rid_i < AxiIdW'(NumRdClients))
  `ABZ_ASSERT(RExpected_A, m_axi_rvalid_i |-> outstanding_q != '0)
  `ABZ_ASSERT_KNOWN(ArValidKnown_A, m_axi_arvalid_o)
  `ABZ_ASSERT_KNOWN(RReadyKnown_A, m_axi_rready_o)

  `ABZ_COVER(DictLostArbitration_C, ar_req[CliDecDict] && ar_gnt[CliCompSrc])
  `ABZ_COVER(DictFlightFull_C, dict_flight_q == DictFlightW'(MaxDictRdOutstanding))

`ifndef SYNTHESIS
  // Track accepted bursts per ID to check RLAST and the order of R beats
  logic [AxiLenW-1:0] rd_len_fifo     [NumRdClients] [$];
  logic [AxiLenW-1:0] rd_beat_cnt     [NumRdClients];
  logic               r_has_burst;
  logic               r_last_expected;

  always_comb begin
    r_has_burst     = 1'b0;
    r_last_expected = 1'b0;
    if (m_axi_rid_i < AxiIdW'(NumRdClients)) begin
      r_has_burst     = rd_len_fifo[r_idx].size() != 0;
      r_last_expected = r_has_burst && (rd_beat_cnt[r_idx] == rd_len_fifo[r_idx][0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumRdClients; c++) begin
        rd_len_fifo[c].delete();
        rd_beat_cnt[c] <= '0;
      end
    end else begin
      if (m_axi_arvalid_o && m_axi_arready_i) begin
        rd_len_fifo[m_axi_arid_o[ClientIdxW-1:0]].push_back(m_axi_arlen_o);
      end
      if (m_axi_rvalid_i && m_axi_rready_o && r_has_burst) begin
        if (m_axi_rlast_i) begin
          rd_beat_cnt[r_idx] <= '0;
          void'(rd_len_fifo[r_idx].pop_front());
        end else begin
          rd_beat_cnt[r_idx] <= rd_beat_cnt[r_idx] + 1'b1;
        end
      end
    end
  end

  `ABZ_ASSERT(RInOrderPerId_A, m_axi_rvalid_i |-> r_has_burst)
  `ABZ_ASSERT(RLastMatchesLen_A, m_axi_rvalid_i |-> m_axi_rlast_i == r_last_expected)
`endif

endmodule
