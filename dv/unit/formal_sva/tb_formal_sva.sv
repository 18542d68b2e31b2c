// Formal property testbench

module tb_formal_sva;

  localparam int unsigned DataW = 8;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned ArbSmallN = 4;
  localparam int unsigned ArbLargeN = 7;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // FIFOs, skid buffer and arbiters under random traffic
  logic [                  1:0]            fifo_in_valid;
  logic [                  1:0]            fifo_in_ready;
  logic [                  1:0][DataW-1:0] fifo_in_data;
  logic [                  1:0]            fifo_out_valid;
  logic [                  1:0]            fifo_out_ready;
  logic [                  1:0][DataW-1:0] fifo_out_data;
  logic [                  2:0]            fifo3_count;
  logic [                  2:0]            fifo4_count;
  logic                                    skid_in_valid;
  logic                                    skid_in_ready;
  logic [            DataW-1:0]            skid_in_data;
  logic                                    skid_out_valid;
  logic                                    skid_out_ready;
  logic [            DataW-1:0]            skid_out_data;
  logic [        ArbSmallN-1:0]            arb4_req;
  logic                                    arb4_advance;
  logic [        ArbSmallN-1:0]            arb4_gnt;
  logic [$clog2(ArbSmallN)-1:0]            arb4_gnt_idx;
  logic [        ArbLargeN-1:0]            arb7_req;
  logic                                    arb7_advance;
  logic [        ArbLargeN-1:0]            arb7_gnt;
  logic [$clog2(ArbLargeN)-1:0]            arb7_gnt_idx;

  abz_fifo #(
      .T    (logic [DataW-1:0]),
      .Depth(3)
  ) u_fifo3 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (fifo_in_valid[0]),
      .in_ready_o (fifo_in_ready[0]),
      .in_data_i  (fifo_in_data[0]),
      .out_valid_o(fifo_out_valid[0]),
      .out_ready_i(fifo_out_ready[0]),
      .out_data_o (fifo_out_data[0]),
      .count_o    (fifo3_count[1:0])
  );

  assign fifo3_count[2] = 1'b0;

  abz_fifo #(
      .T    (logic [DataW-1:0]),
      .Depth(4)
  ) u_fifo4 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (fifo_in_valid[1]),
      .in_ready_o (fifo_in_ready[1]),
      .in_data_i  (fifo_in_data[1]),
      .out_valid_o(fifo_out_valid[1]),
      .out_ready_i(fifo_out_ready[1]),
      .out_data_o (fifo_out_data[1]),
      .count_o    (fifo4_count)
  );

  abz_skid #(
      .T(logic [DataW-1:0])
  ) u_skid (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (skid_in_valid),
      .in_ready_o (skid_in_ready),
      .in_data_i  (skid_in_data),
      .out_valid_o(skid_out_valid),
      .out_ready_i(skid_out_ready),
      .out_data_o (skid_out_data)
  );

  abz_rr_arb #(
      .N(ArbSmallN)
  ) u_arb4 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (arb4_req),
      .advance_i(arb4_advance),
      .gnt_o    (arb4_gnt),
      .gnt_idx_o(arb4_gnt_idx)
  );

  abz_rr_arb #(
      .N(ArbLargeN)
  ) u_arb7 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (arb7_req),
      .advance_i(arb7_advance),
      .gnt_o    (arb7_gnt),
      .gnt_idx_o(arb7_gnt_idx)
  );

  // Count transfers to show that the checks saw traffic
  int unsigned fifo_pops;
  int unsigned skid_pops;
  int unsigned arb_grants;

  // Drive random traffic, with valid held until taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_in_valid  <= '0;
      fifo_in_data   <= '0;
      fifo_out_ready <= '0;
      skid_in_valid  <= 1'b0;
      skid_in_data   <= '0;
      skid_out_ready <= 1'b0;
      arb4_req       <= '0;
      arb4_advance   <= 1'b0;
      arb7_req       <= '0;
      arb7_advance   <= 1'b0;
      fifo_pops      <= 0;
      skid_pops      <= 0;
      arb_grants     <= 0;
    end else begin
      for (int f = 0; f < 2; f++) begin
        if (!fifo_in_valid[f] || fifo_in_ready[f]) begin
          fifo_in_valid[f] <= ($urandom_range(0, 2) != 0);
          fifo_in_data[f]  <= DataW'($urandom);
        end
        fifo_out_ready[f] <= ($urandom_range(0, 2) != 0);
        if (fifo_out_valid[f] && fifo_out_ready[f]) begin
          fifo_pops <= fifo_pops + 1;
        end
      end
      if (!skid_in_valid || skid_in_ready) begin
        skid_in_valid <= ($urandom_range(0, 3) != 0);
        skid_in_data  <= DataW'($urandom);
      end
      skid_out_ready <= ($urandom_range(0, 2) != 0);
      if (skid_out_valid && skid_out_ready) begin
        skid_pops <= skid_pops + 1;
      end
      for (int r = 0; r < ArbSmallN; r++) begin
        if (!arb4_req[r] || (arb4_gnt[r] && arb4_advance)) begin
          arb4_req[r] <= ($urandom_range(0, 1) != 0);
        end
      end
      for (int r = 0; r < ArbLargeN; r++) begin
        if (!arb7_req[r] || (arb7_gnt[r] && arb7_advance)) begin
          arb7_req[r] <= ($urandom_range(0, 2) != 0);
        end
      end
      arb4_advance <= ($urandom_range(0, 3) != 0);
      arb7_advance <= ($urandom_range(0, 5) != 0);
      if (arb4_advance && (arb4_gnt != '0)) begin
        arb_grants <= arb_grants + 1;
      end
    end
  end

  // Write engine with all five clients, one job at a time each
  import abz_pkg::*;

  localparam int unsigned NumWrClients = 5;
  localparam int unsigned MaxDstLen = 700;
  localparam int unsigned MaxCtxLen = 2000;

  logic     [NumWrClients-1:0] wr_req_valid;
  logic     [NumWrClients-1:0] wr_req_ready;
  buf_req_t [NumWrClients-1:0] wr_req;
  logic     [NumWrClients-1:0] wr_in_valid;
  logic     [NumWrClients-1:0] wr_in_ready;
  beat_t    [NumWrClients-1:0] wr_in;
  logic     [NumWrClients-1:0] wr_done_valid;
  logic     [NumWrClients-1:0] wr_done_ready;
  wr_done_t [NumWrClients-1:0] wr_done;
  logic     [             1:0] walk_valid;
  logic     [             1:0] walk_ready;
  buf_req_t [             1:0] walk;
  logic     [             1:0] ext_valid;
  logic     [             1:0] ext_ready;
  extent_t  [             1:0] ext;
  logic                        awvalid;
  logic                        awready;
  logic     [      AxiIdW-1:0] awid;
  addr_t                       awaddr;
  logic     [     AxiLenW-1:0] awlen;
  logic     [             2:0] awsize;
  logic     [             1:0] awburst;
  logic                        wvalid;
  logic                        wready;
  logic     [    AxiDataW-1:0] wdata;
  logic     [    AxiStrbW-1:0] wstrb;
  logic                        wlast;
  logic                        bvalid;
  logic                        bready;
  logic     [      AxiIdW-1:0] bid;
  logic     [             1:0] bresp;
  logic                        wr_idle;
  ctx_req_t [             1:0] ctx_req;

  assign ctx_req[0] = '{tag: wr_req[3].tag, addr: wr_req[3].addr, len: DictLenW'(wr_req[3].len)};
  assign ctx_req[1] = '{tag: wr_req[4].tag, addr: wr_req[4].addr, len: DictLenW'(wr_req[4].len)};

  abz_dma_wr u_dma_wr (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cdst_req_valid_i (wr_req_valid[0]),
      .cdst_req_ready_o (wr_req_ready[0]),
      .cdst_req_i       (wr_req[0]),
      .cout_valid_i     (wr_in_valid[0]),
      .cout_ready_o     (wr_in_ready[0]),
      .cout_i           (wr_in[0]),
      .cwr_done_valid_o (wr_done_valid[0]),
      .cwr_done_ready_i (wr_done_ready[0]),
      .cwr_done_o       (wr_done[0]),
      .ddst_req_valid_i (wr_req_valid[1]),
      .ddst_req_ready_o (wr_req_ready[1]),
      .ddst_req_i       (wr_req[1]),
      .dout_valid_i     (wr_in_valid[1]),
      .dout_ready_o     (wr_in_ready[1]),
      .dout_i           (wr_in[1]),
      .dwr_done_valid_o (wr_done_valid[1]),
      .dwr_done_ready_i (wr_done_ready[1]),
      .dwr_done_o       (wr_done[1]),
      .rec_req_valid_i  (wr_req_valid[2]),
      .rec_req_ready_o  (wr_req_ready[2]),
      .rec_req_i        (wr_req[2]),
      .rec_valid_i      (wr_in_valid[2]),
      .rec_ready_o      (wr_in_ready[2]),
      .rec_i            (wr_in[2]),
      .rec_done_valid_o (wr_done_valid[2]),
      .rec_done_ready_i (wr_done_ready[2]),
      .rec_done_o       (wr_done[2]),
      .cctx_req_valid_i (wr_req_valid[3]),
      .cctx_req_ready_o (wr_req_ready[3]),
      .cctx_req_i       (ctx_req[0]),
      .cctx_valid_i     (wr_in_valid[3]),
      .cctx_ready_o     (wr_in_ready[3]),
      .cctx_i           (wr_in[3]),
      .cctx_done_valid_o(wr_done_valid[3]),
      .cctx_done_ready_i(wr_done_ready[3]),
      .cctx_done_o      (wr_done[3]),
      .dctx_req_valid_i (wr_req_valid[4]),
      .dctx_req_ready_o (wr_req_ready[4]),
      .dctx_req_i       (ctx_req[1]),
      .dctx_valid_i     (wr_in_valid[4]),
      .dctx_ready_o     (wr_in_ready[4]),
      .dctx_i           (wr_in[4]),
      .dctx_done_valid_o(wr_done_valid[4]),
      .dctx_done_ready_i(wr_done_ready[4]),
      .dctx_done_o      (wr_done[4]),
      .cdst_walk_valid_o(walk_valid[0]),
      .cdst_walk_ready_i(walk_ready[0]),
      .cdst_walk_o      (walk[0]),
      .cdst_ext_valid_i (ext_valid[0]),
      .cdst_ext_ready_o (ext_ready[0]),
      .cdst_ext_i       (ext[0]),
      .ddst_walk_valid_o(walk_valid[1]),
      .ddst_walk_ready_i(walk_ready[1]),
      .ddst_walk_o      (walk[1]),
      .ddst_ext_valid_i (ext_valid[1]),
      .ddst_ext_ready_o (ext_ready[1]),
      .ddst_ext_i       (ext[1]),
      .m_axi_awvalid_o  (awvalid),
      .m_axi_awready_i  (awready),
      .m_axi_awid_o     (awid),
      .m_axi_awaddr_o   (awaddr),
      .m_axi_awlen_o    (awlen),
      .m_axi_awsize_o   (awsize),
      .m_axi_awburst_o  (awburst),
      .m_axi_wvalid_o   (wvalid),
      .m_axi_wready_i   (wready),
      .m_axi_wdata_o    (wdata),
      .m_axi_wstrb_o    (wstrb),
      .m_axi_wlast_o    (wlast),
      .m_axi_bvalid_i   (bvalid),
      .m_axi_bready_o   (bready),
      .m_axi_bid_i      (bid),
      .m_axi_bresp_i    (bresp),
      .wr_idle_o        (wr_idle)
  );

  int unsigned              wr_jobs;
  int unsigned              wr_beats;
  int unsigned              ctx_saves;
  int                       bytes_left[NumWrClients];
  logic                     job_open  [NumWrClients];
  logic        [AxiIdW-1:0] aw_ids    [           $];
  logic        [AxiIdW-1:0] b_ids     [           $];

  // Start jobs, hand out one extent per job and stream the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req_valid  <= '0;
      wr_jobs       <= 0;
      wr_beats      <= 0;
      ctx_saves     <= 0;
      wr_req        <= '0;
      wr_in_valid   <= '0;
      wr_in         <= '0;
      wr_done_ready <= '0;
      walk_ready    <= '0;
      ext_valid     <= '0;
      ext           <= '0;
      for (int c = 0; c < NumWrClients; c++) begin
        job_open[c]   = 1'b0;
        bytes_left[c] = 0;
      end
    end else begin
      for (int c = 0; c < NumWrClients; c++) begin
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          wr_req_valid[c] <= 1'b0;
        end
        if (!job_open[c] && !wr_req_valid[c] && ($urandom_range(0, 7) == 0)) begin
          int unsigned len;
          addr_t       addr;
          addr = addr_t'($urandom_range(0, 65535));
          if (c >= 3) begin
            // Save a history of exactly its length, now and then a whole one
            addr = addr & ~(addr_t'(CtxStateBytes) - addr_t'(1));
            len  = ($urandom_range(0, 15) == 0) ? CtxHistBytes : $urandom_range(0, MaxCtxLen);
            bytes_left[c] = len;
          end else if (c == 2) begin
            // Write a record or a state block
            len  = ($urandom_range(0, 1) == 0) ? CqeBytes : CtxStateBytes;
            addr = addr & ~(addr_t'(len) - addr_t'(1));
            bytes_left[c] = len;
          end else begin
            len = $urandom_range(0, MaxDstLen);
            bytes_left[c] = $urandom_range(0, MaxDstLen + 64);
          end
          job_open[c] = 1'b1;
          wr_req_valid[c]    <= 1'b1;
          wr_req[c].tag      <= tag_t'($urandom);
          wr_req[c].addr     <= addr;
          wr_req[c].len      <= len_t'(len);
          wr_req[c].sg       <= 1'b0;
          wr_req[c].sg_count <= '0;
          wr_in_valid[c] <= 1'b0;
        end
        if (wr_in_valid[c] && wr_in_ready[c]) begin
          wr_in_valid[c] <= 1'b0;
          wr_beats       <= wr_beats + 1;
        end
        if (job_open[c] && (!wr_in_valid[c] || wr_in_ready[c]) && (bytes_left[c] >= 0)
            && ($urandom_range(
                0, 3
            ) != 0)) begin
          wr_in_valid[c]  <= 1'b1;
          wr_in[c].data   <= {8{$urandom}};
          wr_in[c].err    <= ErrNone;
          wr_in[c].last   <= (bytes_left[c] <= BeatBytes);
          wr_in[c].nbytes <= BeatCntW'((bytes_left[c] <= BeatBytes) ? bytes_left[c] : BeatBytes);
          bytes_left[c] = (bytes_left[c] <= BeatBytes) ? -1 : bytes_left[c] - BeatBytes;
        end
        wr_done_ready[c] <= ($urandom_range(0, 3) != 0);
        if (wr_done_valid[c] && wr_done_ready[c]) begin
          job_open[c] = 1'b0;
          if (c >= 3) begin
            ctx_saves <= ctx_saves + 1;
          end else begin
            wr_jobs <= wr_jobs + 1;
          end
        end
      end
      for (int c = 0; c < 2; c++) begin
        walk_ready[c] <= ($urandom_range(0, 1) != 0);
        if (walk_valid[c] && walk_ready[c]) begin
          ext_valid[c] <= 1'b1;
          ext[c].addr  <= walk[c].addr;
          ext[c].len   <= walk[c].len;
          ext[c].last  <= 1'b1;
          ext[c].err   <= ErrNone;
        end else if (ext_valid[c] && ext_ready[c]) begin
          ext_valid[c] <= 1'b0;
        end
      end
    end
  end

  // Answer each burst after its last data beat, failing a few
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
      aw_ids.delete();
      b_ids.delete();
    end else begin
      awready <= ($urandom_range(0, 2) != 0);
      wready  <= ($urandom_range(0, 2) != 0);
      if (awvalid && awready) begin
        aw_ids.push_back(awid);
      end
      if (wvalid && wready && wlast && (aw_ids.size() != 0)) begin
        b_ids.push_back(aw_ids.pop_front());
      end
      if (bvalid && bready) begin
        bvalid <= 1'b0;
      end
      if ((!bvalid || bready) && (b_ids.size() != 0) && ($urandom_range(0, 1) != 0)) begin
        bvalid <= 1'b1;
        bid    <= b_ids.pop_front();
        bresp  <= ($urandom_range(0, 15) == 0) ? 2'b10 : 2'b00;
      end
    end
  end

  // Read engine with descriptor, source and dictionary clients on plain buffers, the compressor
  // source with a dictionary now and then
  localparam int unsigned MaxSrcLen = 3000;

  logic     [         3:0] rd_req_valid;
  logic     [         3:0] rd_req_ready;
  buf_req_t [         3:0] rd_req;
  dict_ref_t               rd_dict;
  csrc_req_t               rd_csrc_req;
  dict_ref_t               rd_ddict_req;
  logic     [         3:0] rd_out_valid;
  logic     [         3:0] rd_out_ready;
  beat_t    [         3:0] rd_out;
  logic     [         1:0] rd_walk_ready;
  logic     [         1:0] rd_ext_valid;
  extent_t  [         1:0] rd_ext;
  logic                    arvalid;
  logic                    arready;
  logic     [  AxiIdW-1:0] arid;
  addr_t                   araddr;
  logic     [ AxiLenW-1:0] arlen;
  logic     [         2:0] arsize;
  logic     [         1:0] arburst;
  logic                    rvalid;
  logic                    rready;
  logic     [  AxiIdW-1:0] rid;
  logic     [AxiDataW-1:0] rdata;
  logic     [         1:0] rresp;
  logic                    rlast;
  logic                    rd_idle;

  abz_dma_rd u_dma_rd (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .sqe_req_valid_i  (rd_req_valid[0]),
      .sqe_req_ready_o  (rd_req_ready[0]),
      .sqe_req_i        (rd_req[0]),
      .sqe_valid_o      (rd_out_valid[0]),
      .sqe_ready_i      (rd_out_ready[0]),
      .sqe_o            (rd_out[0]),
      .csrc_req_valid_i (rd_req_valid[1]),
      .csrc_req_ready_o (rd_req_ready[1]),
      .csrc_req_i       (rd_csrc_req),
      .csrc_valid_o     (rd_out_valid[1]),
      .csrc_ready_i     (rd_out_ready[1]),
      .csrc_o           (rd_out[1]),
      .dsrc_req_valid_i (rd_req_valid[2]),
      .dsrc_req_ready_o (rd_req_ready[2]),
      .dsrc_req_i       (rd_req[2]),
      .dsrc_valid_o     (rd_out_valid[2]),
      .dsrc_ready_i     (rd_out_ready[2]),
      .dsrc_o           (rd_out[2]),
      .ddict_req_valid_i(rd_req_valid[3]),
      .ddict_req_ready_o(rd_req_ready[3]),
      .ddict_req_i      (rd_ddict_req),
      .ddict_valid_o    (rd_out_valid[3]),
      .ddict_ready_i    (rd_out_ready[3]),
      .ddict_o          (rd_out[3]),
      .cdst_walk_valid_i(1'b0),
      .cdst_walk_ready_o(rd_walk_ready[0]),
      .cdst_walk_i      ('0),
      .cdst_ext_valid_o (rd_ext_valid[0]),
      .cdst_ext_ready_i (1'b1),
      .cdst_ext_o       (rd_ext[0]),
      .ddst_walk_valid_i(1'b0),
      .ddst_walk_ready_o(rd_walk_ready[1]),
      .ddst_walk_i      ('0),
      .ddst_ext_valid_o (rd_ext_valid[1]),
      .ddst_ext_ready_i (1'b1),
      .ddst_ext_o       (rd_ext[1]),
      .m_axi_arvalid_o  (arvalid),
      .m_axi_arready_i  (arready),
      .m_axi_arid_o     (arid),
      .m_axi_araddr_o   (araddr),
      .m_axi_arlen_o    (arlen),
      .m_axi_arsize_o   (arsize),
      .m_axi_arburst_o  (arburst),
      .m_axi_rvalid_i   (rvalid),
      .m_axi_rready_o   (rready),
      .m_axi_rid_i      (rid),
      .m_axi_rdata_i    (rdata),
      .m_axi_rresp_i    (rresp),
      .m_axi_rlast_i    (rlast),
      .rd_idle_o        (rd_idle)
  );

  logic        [        3:0] rd_open;
  logic        [        3:0] rd_region;
  logic        [        1:0] rd_left    [4];
  int unsigned               rd_dicts;
  int unsigned               rd_streams;
  int unsigned               rd_bursts;
  logic        [ AxiIdW-1:0] ar_id_q    [$];
  logic        [AxiLenW-1:0] ar_len_q   [$];
  addr_t                     ar_addr_q  [$];
  logic        [AxiLenW-1:0] r_beat;
  logic                      rd_fail_on;

  assign rd_csrc_req.src    = rd_req[1];
  assign rd_csrc_req.dict   = rd_dict;
  assign rd_ddict_req.addr  = rd_req[3].addr;
  assign rd_ddict_req.len   = DictLenW'(rd_req[3].len);

  // Request one buffer at a time per client and drain the streams. Alternate the address
  // region between jobs, so that a read left over from a failed job never falls in the next one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_valid <= '0;
      rd_streams   <= 0;
      rd_dicts     <= 0;
      rd_req       <= '0;
      rd_dict      <= '0;
      rd_out_ready <= '0;
      rd_open      <= '0;
      rd_region    <= '0;
      rd_left      <= '{default: '0};
    end else begin
      for (int c = 0; c < 4; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          rd_req_valid[c] <= 1'b0;
        end else if (!rd_req_valid[c] && !rd_open[c] && ($urandom_range(0, 15) == 0)) begin
          rd_open[c]         <= 1'b1;
          rd_left[c]         <= 2'd1;
          rd_req_valid[c]    <= 1'b1;
          rd_req[c].tag      <= tag_t'($urandom);
          rd_req[c].addr     <= {rd_region[c], 20'($urandom_range(0, 65535))};
          rd_region[c]       <= !rd_region[c];
          rd_req[c].len      <= (c == 0) ? len_t'(SqeBytes)
                              : (c == 3) ? len_t'($urandom_range(1, MaxSrcLen))
                              : len_t'($urandom_range(0, MaxSrcLen));
          rd_req[c].sg       <= 1'b0;
          rd_req[c].sg_count <= '0;
          if (c == 1) begin
            rd_dict <= '0;
            if ($urandom_range(0, 1) == 0) begin
              rd_left[c]   <= 2'd2;
              rd_dict.addr <= {rd_region[c], 20'($urandom_range(65536, 131071))};
              rd_dict.len  <= DictLenW'($urandom_range(1, MaxSrcLen));
              rd_dicts     <= rd_dicts + 1;
            end
          end
        end
        rd_out_ready[c] <= ($urandom_range(0, 3) != 0);
        if (rd_out_valid[c] && rd_out_ready[c] && rd_out[c].last) begin
          rd_left[c] <= rd_left[c] - 2'd1;
          if (rd_left[c] == 2'd1) begin
            rd_open[c] <= 1'b0;
          end
          rd_streams <= rd_streams + 1;
        end
      end
    end
  end

  // Answer bursts in AR order at most every other cycle with data made from the address, and
  // fail a few beats once failures are switched on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready   <= 1'b0;
      rd_bursts <= 0;
      rvalid    <= 1'b0;
      rid       <= '0;
      rdata     <= '0;
      rresp     <= '0;
      rlast     <= 1'b0;
      r_beat    <= '0;
      ar_id_q.delete();
      ar_len_q.delete();
      ar_addr_q.delete();
    end else begin
      arready <= ($urandom_range(0, 3) != 0);
      if (arvalid && arready) begin
        ar_id_q.push_back(arid);
        ar_len_q.push_back(arlen);
        ar_addr_q.push_back(araddr);
        rd_bursts <= rd_bursts + 1;
      end
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        if (rlast) begin
          void'(ar_id_q.pop_front());
          void'(ar_len_q.pop_front());
          void'(ar_addr_q.pop_front());
          r_beat <= '0;
        end else begin
          r_beat <= r_beat + 1'b1;
        end
      end
      if (!rvalid && (ar_id_q.size() != 0) && ($urandom_range(0, 2) != 0)) begin
        rvalid <= 1'b1;
        rid    <= ar_id_q[0];
        rlast  <= (r_beat == ar_len_q[0]);
        rdata  <= abz_formal_pkg::rd_beat(ar_addr_q[0] + addr_t'({r_beat, 5'd0}), ar_id_q[0], 1'b0);
        rresp  <= (rd_fail_on && ($urandom_range(0, 63) == 0)) ? 2'b10 : 2'b00;
      end
    end
  end

  // Read engine with scatter-gather jobs on the compressor source and destination walk
  localparam int unsigned SgRegionBit = 20;

  logic     [         1:0] sg_req_valid;
  logic     [         1:0] sg_req_ready;
  buf_req_t [         1:0] sg_req;
  addr_t    [1:0][2:0]     sg_ent_addr;
  len_t     [1:0][2:0]     sg_ent_len;
  logic                    sg_out_valid;
  logic                    sg_out_ready;
  beat_t                   sg_out;
  logic                    sg_ext_valid;
  logic                    sg_ext_ready;
  extent_t                 sg_ext;
  logic                    sg_sqe_req_ready;
  logic                    sg_sqe_valid;
  beat_t                   sg_sqe;
  logic                    sg_dsrc_req_ready;
  logic                    sg_dsrc_valid;
  beat_t                   sg_dsrc;
  logic                    sg_ddst_walk_ready;
  logic                    sg_ddst_ext_valid;
  extent_t                 sg_ddst_ext;
  logic                    sg_arvalid;
  logic                    sg_arready;
  logic     [  AxiIdW-1:0] sg_arid;
  addr_t                   sg_araddr;
  logic     [ AxiLenW-1:0] sg_arlen;
  logic     [         2:0] sg_arsize;
  logic     [         1:0] sg_arburst;
  logic                    sg_rvalid;
  logic                    sg_rready;
  logic     [  AxiIdW-1:0] sg_rid;
  logic     [AxiDataW-1:0] sg_rdata;
  logic     [         1:0] sg_rresp;
  logic                    sg_rlast;
  logic                    sg_idle;
  csrc_req_t               sg_csrc_req;
  logic                    sg_ddict_req_ready;
  logic                    sg_ddict_valid;
  beat_t                   sg_ddict;

  assign sg_csrc_req.src  = sg_req[0];
  assign sg_csrc_req.dict = '0;

  abz_dma_rd #(
      .SqeRead   (1'b0),
      .DecompRead(1'b0)
  ) u_dma_rd_sg (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .sqe_req_valid_i  (1'b0),
      .sqe_req_ready_o  (sg_sqe_req_ready),
      .sqe_req_i        ('0),
      .sqe_valid_o      (sg_sqe_valid),
      .sqe_ready_i      (1'b1),
      .sqe_o            (sg_sqe),
      .csrc_req_valid_i (sg_req_valid[0]),
      .csrc_req_ready_o (sg_req_ready[0]),
      .csrc_req_i       (sg_csrc_req),
      .csrc_valid_o     (sg_out_valid),
      .csrc_ready_i     (sg_out_ready),
      .csrc_o           (sg_out),
      .dsrc_req_valid_i (1'b0),
      .dsrc_req_ready_o (sg_dsrc_req_ready),
      .dsrc_req_i       ('0),
      .dsrc_valid_o     (sg_dsrc_valid),
      .dsrc_ready_i     (1'b1),
      .dsrc_o           (sg_dsrc),
      .ddict_req_valid_i(1'b0),
      .ddict_req_ready_o(sg_ddict_req_ready),
      .ddict_req_i      ('0),
      .ddict_valid_o    (sg_ddict_valid),
      .ddict_ready_i    (1'b1),
      .ddict_o          (sg_ddict),
      .cdst_walk_valid_i(sg_req_valid[1]),
      .cdst_walk_ready_o(sg_req_ready[1]),
      .cdst_walk_i      (sg_req[1]),
      .cdst_ext_valid_o (sg_ext_valid),
      .cdst_ext_ready_i (sg_ext_ready),
      .cdst_ext_o       (sg_ext),
      .ddst_walk_valid_i(1'b0),
      .ddst_walk_ready_o(sg_ddst_walk_ready),
      .ddst_walk_i      ('0),
      .ddst_ext_valid_o (sg_ddst_ext_valid),
      .ddst_ext_ready_i (1'b1),
      .ddst_ext_o       (sg_ddst_ext),
      .m_axi_arvalid_o  (sg_arvalid),
      .m_axi_arready_i  (sg_arready),
      .m_axi_arid_o     (sg_arid),
      .m_axi_araddr_o   (sg_araddr),
      .m_axi_arlen_o    (sg_arlen),
      .m_axi_arsize_o   (sg_arsize),
      .m_axi_arburst_o  (sg_arburst),
      .m_axi_rvalid_i   (sg_rvalid),
      .m_axi_rready_o   (sg_rready),
      .m_axi_rid_i      (sg_rid),
      .m_axi_rdata_i    (sg_rdata),
      .m_axi_rresp_i    (sg_rresp),
      .m_axi_rlast_i    (sg_rlast),
      .rd_idle_o        (sg_idle)
  );

  abz_dma_rd_sg_sva #(
      .Dest     (1'b0),
      .DataId   (AxiIdW'(RdIdCompSrc)),
      .ListId   (AxiIdW'(RdIdCompSrcSg)),
      .RegionBit(SgRegionBit)
  ) u_sg_src_sva (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_valid_i    (sg_req_valid[0]),
      .req_ready_i    (sg_req_ready[0]),
      .req_i          (sg_req[0]),
      .req_ent_addr_i (sg_ent_addr[0]),
      .req_ent_len_i  (sg_ent_len[0]),
      .out_valid_i    (sg_out_valid),
      .out_ready_i    (sg_out_ready),
      .out_i          (sg_out),
      .ext_i          ('0),
      .m_axi_arvalid_i(sg_arvalid),
      .m_axi_arready_i(sg_arready),
      .m_axi_arid_i   (sg_arid),
      .m_axi_araddr_i (sg_araddr),
      .m_axi_arlen_i  (sg_arlen),
      .m_axi_rvalid_i (sg_rvalid),
      .m_axi_rready_i (sg_rready),
      .m_axi_rid_i    (sg_rid),
      .m_axi_rresp_i  (sg_rresp),
      .m_axi_rlast_i  (sg_rlast)
  );

  abz_dma_rd_sg_sva #(
      .Dest     (1'b1),
      .DataId   (AxiIdW'(RdIdCompSrc)),
      .ListId   (AxiIdW'(RdIdCompDstSg)),
      .RegionBit(SgRegionBit)
  ) u_sg_dst_sva (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_valid_i    (sg_req_valid[1]),
      .req_ready_i    (sg_req_ready[1]),
      .req_i          (sg_req[1]),
      .req_ent_addr_i (sg_ent_addr[1]),
      .req_ent_len_i  (sg_ent_len[1]),
      .out_valid_i    (sg_ext_valid),
      .out_ready_i    (sg_ext_ready),
      .out_i          ('0),
      .ext_i          (sg_ext),
      .m_axi_arvalid_i(sg_arvalid),
      .m_axi_arready_i(sg_arready),
      .m_axi_arid_i   (sg_arid),
      .m_axi_araddr_i (sg_araddr),
      .m_axi_arlen_i  (sg_arlen),
      .m_axi_rvalid_i (sg_rvalid),
      .m_axi_rready_i (sg_rready),
      .m_axi_rid_i    (sg_rid),
      .m_axi_rresp_i  (sg_rresp),
      .m_axi_rlast_i  (sg_rlast)
  );

  // Lists of each client and job parity, rewritten when a job is requested. Each job's list lies
  // in the region of its job number modulo 8, which the checker needs to tell the jobs apart.
  addr_t       sg_base   [2][2];
  logic [127:0] sg_list  [2][2][3];
  logic [  1:0] sg_open  [2];
  logic [  2:0] sg_jobs  [2];
  int unsigned  sg_streams;
  int unsigned  sg_walks;
  int unsigned  sg_short;
  int unsigned  sg_failed;

  // Build a list of one to three entries, some of them empty, and a length that the entries
  // sometimes fall short of
  task automatic sg_new_job(input int c, output buf_req_t req, output addr_t [2:0] ent_addr,
                            output len_t [2:0] ent_len);
    int unsigned count;
    int unsigned start;
    int unsigned total;
    logic        slot;
    slot     = sg_jobs[c][0];
    count    = $urandom_range(1, 3);
    start    = $urandom_range(0, 3 - count);
    total    = 0;
    ent_addr = '0;
    ent_len  = '0;
    sg_base[c][slot] = addr_t'({sg_jobs[c], 20'($urandom_range(0, 'hfff00))});
    for (int i = 0; i < 3; i++) begin
      sg_entry_t entry;
      entry.addr     = addr_t'($urandom_range(0, 'hffc00));
      entry.len      = ($urandom_range(0, 3) == 0) ? '0 : len_t'($urandom_range(1, 200));
      entry.reserved = $urandom;
      sg_list[c][slot][i] = entry;
      if ((i >= start) && (i < start + count)) begin
        ent_addr[i-start] = entry.addr;
        ent_len[i-start]  = entry.len;
        total += entry.len;
      end
    end
    req.tag      = tag_t'($urandom);
    req.addr     = sg_base[c][slot] + addr_t'(16 * start);
    req.len      = ($urandom_range(0, 3) == 0) ? len_t'($urandom_range(0, total + 40))
                                                : len_t'($urandom_range(0, total));
    req.sg       = 1'b1;
    req.sg_count = 16'(count);
  endtask

  // Give each byte of a list beat from the list of its client and region, or filler outside
  function automatic logic [7:0] sg_byte(input int c, input addr_t addr);
    logic  slot;
    addr_t offset;
    logic [127:0] entry;
    slot   = addr[SgRegionBit];
    offset = addr - sg_base[c][slot];
    if ((addr < sg_base[c][slot]) || (offset >= 48)) begin
      return addr[7:0] ^ 8'h5a;
    end
    entry = sg_list[c][slot][offset[5:4]];
    return entry[8*offset[3:0]+:8];
  endfunction

  // Request jobs, up to two open per client, and drain the streams and extents
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sg_req_valid <= '0;
      sg_req       <= '0;
      sg_ent_addr  <= '0;
      sg_ent_len   <= '0;
      sg_out_ready <= 1'b0;
      sg_ext_ready <= 1'b0;
      sg_streams   <= 0;
      sg_walks     <= 0;
      sg_short     <= 0;
      sg_failed    <= 0;
      for (int c = 0; c < 2; c++) begin
        sg_open[c] <= '0;
        sg_jobs[c] <= '0;
      end
    end else begin
      logic [1:0] done;
      done = '0;
      sg_out_ready <= ($urandom_range(0, 3) != 0);
      sg_ext_ready <= ($urandom_range(0, 2) != 0);
      if (sg_out_valid && sg_out_ready && sg_out.last) begin
        done[0]    = 1'b1;
        sg_streams <= sg_streams + 1;
        sg_short   <= sg_short + (sg_out.err == ErrSgShort);
        sg_failed  <= sg_failed + (sg_out.err == ErrSgRead);
      end
      if (sg_ext_valid && sg_ext_ready && sg_ext.last) begin
        done[1]  = 1'b1;
        sg_walks <= sg_walks + 1;
        sg_short <= sg_short + (sg_ext.err == ErrSgShort);
        sg_failed <= sg_failed + (sg_ext.err == ErrSgRead);
      end
      for (int c = 0; c < 2; c++) begin
        logic opened;
        opened = 1'b0;
        if (sg_req_valid[c] && sg_req_ready[c]) begin
          sg_req_valid[c] <= 1'b0;
        end else if (!sg_req_valid[c] && (sg_open[c] < 2'd2) && ($urandom_range(0, 7) == 0)) begin
          buf_req_t    req;
          addr_t [2:0] ent_addr;
          len_t  [2:0] ent_len;
          sg_new_job(c, req, ent_addr, ent_len);
          sg_req[c]       <= req;
          sg_ent_addr[c]  <= ent_addr;
          sg_ent_len[c]   <= ent_len;
          sg_req_valid[c] <= 1'b1;
          sg_jobs[c]      <= sg_jobs[c] + 3'd1;
          opened = 1'b1;
        end
        sg_open[c] <= sg_open[c] + 2'(opened) - 2'(done[c]);
      end
    end
  end

  logic [  AxiIdW-1:0] sg_ar_id_q  [$];
  logic [ AxiLenW-1:0] sg_ar_len_q [$];
  addr_t               sg_ar_addr_q[$];
  logic [ AxiLenW-1:0] sg_beat;
  int unsigned         sg_bursts;

  // Answer bursts in AR order with data made from the address, or with the lists, and fail a
  // few list beats once failures are switched on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sg_arready <= 1'b0;
      sg_rvalid  <= 1'b0;
      sg_rid     <= '0;
      sg_rdata   <= '0;
      sg_rresp   <= '0;
      sg_rlast   <= 1'b0;
      sg_beat    <= '0;
      sg_bursts  <= 0;
      sg_ar_id_q.delete();
      sg_ar_len_q.delete();
      sg_ar_addr_q.delete();
    end else begin
      sg_arready <= ($urandom_range(0, 3) != 0);
      if (sg_arvalid && sg_arready) begin
        sg_ar_id_q.push_back(sg_arid);
        sg_ar_len_q.push_back(sg_arlen);
        sg_ar_addr_q.push_back(sg_araddr);
        sg_bursts <= sg_bursts + 1;
      end
      if (sg_rvalid && sg_rready) begin
        sg_rvalid <= 1'b0;
        if (sg_rlast) begin
          void'(sg_ar_id_q.pop_front());
          void'(sg_ar_len_q.pop_front());
          void'(sg_ar_addr_q.pop_front());
          sg_beat <= '0;
        end else begin
          sg_beat <= sg_beat + 1'b1;
        end
      end
      if (!sg_rvalid && (sg_ar_id_q.size() != 0) && ($urandom_range(0, 2) != 0)) begin
        addr_t beat_addr;
        beat_addr = sg_ar_addr_q[0] + addr_t'({sg_beat, 5'd0});
        sg_rvalid <= 1'b1;
        sg_rid    <= sg_ar_id_q[0];
        sg_rlast  <= (sg_beat == sg_ar_len_q[0]);
        sg_rresp  <= 2'b00;
        if (sg_ar_id_q[0] == AxiIdW'(RdIdCompSrc)) begin
          sg_rdata <= abz_formal_pkg::rd_beat(beat_addr, sg_ar_id_q[0], 1'b0);
        end else begin
          for (int b = 0; b < BeatBytes; b++) begin
            sg_rdata[8*b+:8] <= sg_byte((sg_ar_id_q[0] == AxiIdW'(RdIdCompSrcSg)) ? 0 : 1,
                                        beat_addr + addr_t'(b));
          end
          sg_rresp <= (rd_fail_on && ($urandom_range(0, 15) == 0)) ? 2'b10 : 2'b00;
        end
      end
    end
  end

  // Window lane with random deep walks
  import abz_lz_match_pkg::*;

  localparam int unsigned LaneWindow = 256;
  localparam int unsigned LaneAddrW = $clog2(LaneWindow);
  localparam int unsigned LaneRowW = $clog2(LaneWindow / (WinBanks * WinWordBytes));

  logic                       lane_adv_req;
  logic                       lane_adv;
  logic                       lane_read_valid;
  logic [      LaneAddrW-1:0] lane_read_addr;
  logic [       LaneRowW-1:0] lane_read_row;
  logic [     MatchDistW-1:0] lane_read_distance;
  logic                       lane_deep;
  logic                       lane_walk;
  logic [     WalkDepthW-1:0] lane_depth;
  logic [          LinkW-1:0] lane_room;
  logic                       lane_write_req;
  logic [LaneAddrW-LaneW-1:0] lane_write_slot;
  logic [        Lanes*8-1:0] lane_write_group;
  logic [    Lanes*LinkW-1:0] lane_write_links;
  logic [        Lanes*8-1:0] lane_compare_group;
  logic [    Lanes*LinkW-1:0] lane_compare_links;
  logic [        CmpLenW-1:0] lane_limit;
  lane_len_t                  lane_result;
  logic                       lane_walking;
  int unsigned                lane_walks;

  // Hold the advance while the lane walks, as the window and top do
  assign lane_adv = lane_adv_req && !lane_walking;

  abz_lz_window_lane #(
      .WindowSize(LaneWindow),
      .Lane      (2)
  ) u_lane (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .adv_i               (lane_adv),
      .read_valid_i        (lane_read_valid),
      .read_addr_i         (lane_read_addr),
      .read_row_next_i     (lane_read_row),
      .read_distance_i     (lane_read_distance),
      .deep_i              (lane_deep),
      .walk_i              (lane_walk),
      .depth_i             (lane_depth),
      .room_i              (lane_room),
      .write_i             (lane_write_req && lane_adv),
      .write_slot_i        (lane_write_slot),
      .write_group_i       (lane_write_group),
      .write_links_i       (lane_write_links),
      .inject_i            ('0),
      .link_inject_i       ('0),
      .compare_group_i     (lane_compare_group),
      .compare_links_i     (lane_compare_links),
      .limit_i             (lane_limit),
      .result_o            (lane_result),
      .corrected_o         (),
      .uncorrectable_o     (),
      .walking_o           (lane_walking),
      .link_corrected_o    (),
      .link_uncorrectable_o(),
      .save_sel_i          (1'b0),
      .save_row_i          ('0),
      .save_data_o         (),
      .save_corrected_o    (),
      .save_uncorrectable_o()
  );

  // Draw a group each cycle, with short links and distances so that walks go deep
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_adv_req       <= 1'b0;
      lane_read_valid    <= 1'b0;
      lane_read_addr     <= '0;
      lane_read_row      <= '0;
      lane_read_distance <= '0;
      lane_deep          <= 1'b0;
      lane_walk          <= 1'b0;
      lane_depth         <= '0;
      lane_room          <= '0;
      lane_write_req     <= 1'b0;
      lane_write_slot    <= '0;
      lane_write_group   <= '0;
      lane_write_links   <= '0;
      lane_compare_group <= '0;
      lane_compare_links <= '0;
      lane_limit         <= '0;
    end else begin
      logic [MatchDistW-1:0] room;
      logic [MatchDistW-1:0] distance;
      logic                  deep;
      logic                  walk;
      deep     = ($urandom_range(0, 3) != 0);
      room     = MatchDistW'($urandom_range(1, LaneWindow - 2 * Lanes));
      distance = MatchDistW'($urandom_range(1, room));
      walk     = deep && ($urandom_range(0, 3) != 0);
      lane_adv_req       <= ($urandom_range(0, 3) != 0);
      lane_deep          <= deep;
      lane_walk          <= walk;
      lane_depth         <= WalkDepthW'(4) << $urandom_range(0, EffortMax - 1);
      lane_room          <= LinkW'(room);
      lane_read_valid    <= walk ? ($urandom_range(0, 3) != 0) : ($urandom_range(0, 1) != 0);
      lane_read_distance <= distance;
      lane_read_addr     <= LaneAddrW'($urandom);
      lane_read_row      <= LaneRowW'($urandom);
      lane_write_req     <= ($urandom_range(0, 1) != 0);
      lane_write_slot    <= (LaneAddrW - LaneW)'($urandom);
      lane_write_group   <= {$urandom, $urandom} & 64'h0303_0303_0303_0303;
      for (int slot = 0; slot < Lanes; slot++) begin
        lane_write_links[slot*LinkW+:LinkW]   <= LinkW'($urandom_range(0, 40));
        lane_compare_links[slot*LinkW+:LinkW] <= LinkW'($urandom_range(0, 40));
      end
      lane_compare_group <= {$urandom, $urandom} & 64'h0303_0303_0303_0303;
      lane_limit         <= CmpLenW'($urandom_range(0, CmpBytes - 2));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_walks <= 0;
    end else if (lane_walking && (u_lane.step_num_q > WalkDepthW'(1))) begin
      lane_walks <= lane_walks + 1;
    end
  end

  // Run, then reset in mid-traffic and run again
  initial begin
    rst_n      = 1'b0;
    rd_fail_on = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("formal_sva: running %0d cycles of random traffic", Cycles);
    repeat (Cycles / 2) @(posedge clk);
    $display("formal_sva: reset in mid-traffic after %0d fifo pops, read failures on", fifo_pops);
    #1 rst_n = 1'b0;
    rd_fail_on = 1'b1;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (Cycles / 2) @(posedge clk);
    $display("formal_sva: fifo pops %0d, skid pops %0d, arbiter grants %0d", fifo_pops, skid_pops,
             arb_grants);
    $display("formal_sva: write jobs %0d, output beats %0d, context saves %0d", wr_jobs, wr_beats,
             ctx_saves);
    $display("formal_sva: read streams %0d, read bursts %0d, source dictionaries %0d", rd_streams,
             rd_bursts, rd_dicts);
    $display("formal_sva: SG streams %0d, SG walks %0d, short lists %0d, failed lists %0d",
             sg_streams, sg_walks, sg_short, sg_failed);
    $display("formal_sva: lane walk steps past the first %0d", lane_walks);
    if ((fifo_pops < Cycles / 8) || (skid_pops < Cycles / 8) || (arb_grants < Cycles / 8)
        || (wr_jobs < Cycles / 200) || (ctx_saves < Cycles / 1000) || (rd_bursts < Cycles / 100)
        || (rd_dicts < Cycles / 4000)
        || (sg_streams < Cycles / 400)
        || (sg_walks < Cycles / 400) || (sg_short == 0) || (sg_failed == 0)
        || (lane_walks < Cycles / 100)) begin
      $display("TEST FAILED: too little traffic");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
