// Abadan-CDE top level

module abz_top
  import abz_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 test_mode_i,
    // Register port
    input  logic                 s_axil_awvalid_i,
    output logic                 s_axil_awready_o,
    input  logic [AxilAddrW-1:0] s_axil_awaddr_i,
    input  logic                 s_axil_wvalid_i,
    output logic                 s_axil_wready_o,
    input  logic [AxilDataW-1:0] s_axil_wdata_i,
    input  logic [          3:0] s_axil_wstrb_i,
    output logic                 s_axil_bvalid_o,
    input  logic                 s_axil_bready_i,
    output logic [          1:0] s_axil_bresp_o,
    input  logic                 s_axil_arvalid_i,
    output logic                 s_axil_arready_o,
    input  logic [AxilAddrW-1:0] s_axil_araddr_i,
    output logic                 s_axil_rvalid_o,
    input  logic                 s_axil_rready_i,
    output logic [AxilDataW-1:0] s_axil_rdata_o,
    output logic [          1:0] s_axil_rresp_o,
    // Memory port, write address
    output logic                 m_axi_awvalid_o,
    input  logic                 m_axi_awready_i,
    output logic [   AxiIdW-1:0] m_axi_awid_o,
    output logic [ AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [          7:0] m_axi_awlen_o,
    output logic [          2:0] m_axi_awsize_o,
    output logic [          1:0] m_axi_awburst_o,
    // Memory port, write data
    output logic                 m_axi_wvalid_o,
    input  logic                 m_axi_wready_i,
    output logic [ AxiDataW-1:0] m_axi_wdata_o,
    output logic [ AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                 m_axi_wlast_o,
    // Memory port, write response
    input  logic                 m_axi_bvalid_i,
    output logic                 m_axi_bready_o,
    input  logic [   AxiIdW-1:0] m_axi_bid_i,
    input  logic [          1:0] m_axi_bresp_i,
    // Memory port, read address
    output logic                 m_axi_arvalid_o,
    input  logic                 m_axi_arready_i,
    output logic [   AxiIdW-1:0] m_axi_arid_o,
    output logic [ AxiAddrW-1:0] m_axi_araddr_o,
    output logic [          7:0] m_axi_arlen_o,
    output logic [          2:0] m_axi_arsize_o,
    output logic [          1:0] m_axi_arburst_o,
    // Memory port, read data
    input  logic                 m_axi_rvalid_i,
    output logic                 m_axi_rready_o,
    input  logic [   AxiIdW-1:0] m_axi_rid_i,
    input  logic [ AxiDataW-1:0] m_axi_rdata_i,
    input  logic [          1:0] m_axi_rresp_i,
    input  logic                 m_axi_rlast_i,
    // Interrupts
    output logic [NumQueues-1:0] irq_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  logic rst_sync_n;

  // Synchronize the release of the reset
  abz_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_sync_n)
  );

  // Descriptor fetch
  logic                            sqe_req_valid;
  logic                            sqe_req_ready;
  buf_req_t                        sqe_req;
  logic                            sqe_valid;
  logic                            sqe_ready;
  beat_t                           sqe;

  // Compressor job, buffers and results
  logic                            cjob_valid;
  logic                            cjob_ready;
  cjob_t                           cjob;
  logic                            csrc_req_valid;
  logic                            csrc_req_ready;
  csrc_req_t                       csrc_req;
  logic                            cdst_req_valid;
  logic                            cdst_req_ready;
  buf_req_t                        cdst_req;
  logic                            csrc_valid;
  logic                            csrc_ready;
  beat_t                           csrc;
  logic                            cout_valid;
  logic                            cout_ready;
  beat_t                           cout;
  logic                            cdone_valid;
  logic                            cdone_ready;
  job_done_t                       cdone;
  logic                            cwr_done_valid;
  logic                            cwr_done_ready;
  wr_done_t                        cwr_done;

  // Decompressor job, buffers and results
  logic                            djob_valid;
  logic                            djob_ready;
  djob_t                           djob;
  logic                            dsrc_req_valid;
  logic                            dsrc_req_ready;
  buf_req_t                        dsrc_req;
  logic                            ddst_req_valid;
  logic                            ddst_req_ready;
  buf_req_t                        ddst_req;
  logic                            dsrc_valid;
  logic                            dsrc_ready;
  beat_t                           dsrc;
  logic                            dout_valid;
  logic                            dout_ready;
  beat_t                           dout;
  logic                            ddone_valid;
  logic                            ddone_ready;
  job_done_t                       ddone;
  logic                            dwr_done_valid;
  logic                            dwr_done_ready;
  wr_done_t                        dwr_done;

  // Context saves of stream jobs
  logic                            cctx_req_valid;
  logic                            cctx_req_ready;
  ctx_req_t                        cctx_req;
  logic                            cctx_valid;
  logic                            cctx_ready;
  beat_t                           cctx;
  logic                            cctx_done_valid;
  logic                            cctx_done_ready;
  wr_done_t                        cctx_done;
  logic                            dctx_req_valid;
  logic                            dctx_req_ready;
  ctx_req_t                        dctx_req;
  logic                            dctx_valid;
  logic                            dctx_ready;
  beat_t                           dctx;
  logic                            dctx_done_valid;
  logic                            dctx_done_ready;
  wr_done_t                        dctx_done;

  // Decompressor dictionaries
  logic                            ddict_req_valid;
  logic                            ddict_req_ready;
  dict_ref_t                       ddict_req;
  logic                            ddict_valid;
  logic                            ddict_ready;
  beat_t                           ddict;

  // Completion records
  logic                            rec_req_valid;
  logic                            rec_req_ready;
  buf_req_t                        rec_req;
  logic                            rec_valid;
  logic                            rec_ready;
  beat_t                           rec;
  logic                            rec_done_valid;
  logic                            rec_done_ready;
  wr_done_t                        rec_done;

  // Integrity
  logic      [NumInjIds-1:0]       ecc_inj_arm;
  logic                            ecc_inj_dual;
  ecc_inj_t  [NumInjIds-1:0]       ecc_inj;
  ecc_evt_t  [NumMemIds-1:0]       ecc_evt;
  logic      [NumMemIds-1:0][15:0] ecc_corr_cnt;
  logic      [NumMemIds-1:0][15:0] ecc_uncorr_cnt;
  logic                            tab_par_evt;

  // Status
  logic                            rd_idle;
  logic                            wr_idle;

  abz_cmd u_cmd (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .s_axil_awvalid_i (s_axil_awvalid_i),
      .s_axil_awready_o (s_axil_awready_o),
      .s_axil_awaddr_i  (s_axil_awaddr_i),
      .s_axil_wvalid_i  (s_axil_wvalid_i),
      .s_axil_wready_o  (s_axil_wready_o),
      .s_axil_wdata_i   (s_axil_wdata_i),
      .s_axil_wstrb_i   (s_axil_wstrb_i),
      .s_axil_bvalid_o  (s_axil_bvalid_o),
      .s_axil_bready_i  (s_axil_bready_i),
      .s_axil_bresp_o   (s_axil_bresp_o),
      .s_axil_arvalid_i (s_axil_arvalid_i),
      .s_axil_arready_o (s_axil_arready_o),
      .s_axil_araddr_i  (s_axil_araddr_i),
      .s_axil_rvalid_o  (s_axil_rvalid_o),
      .s_axil_rready_i  (s_axil_rready_i),
      .s_axil_rdata_o   (s_axil_rdata_o),
      .s_axil_rresp_o   (s_axil_rresp_o),
      .sqe_req_valid_o  (sqe_req_valid),
      .sqe_req_ready_i  (sqe_req_ready),
      .sqe_req_o        (sqe_req),
      .sqe_valid_i      (sqe_valid),
      .sqe_ready_o      (sqe_ready),
      .sqe_i            (sqe),
      .cjob_valid_o     (cjob_valid),
      .cjob_ready_i     (cjob_ready),
      .cjob_o           (cjob),
      .csrc_req_valid_o (csrc_req_valid),
      .csrc_req_ready_i (csrc_req_ready),
      .csrc_req_o       (csrc_req),
      .cdst_req_valid_o (cdst_req_valid),
      .cdst_req_ready_i (cdst_req_ready),
      .cdst_req_o       (cdst_req),
      .cdone_valid_i    (cdone_valid),
      .cdone_ready_o    (cdone_ready),
      .cdone_i          (cdone),
      .cwr_done_valid_i (cwr_done_valid),
      .cwr_done_ready_o (cwr_done_ready),
      .cwr_done_i       (cwr_done),
      .djob_valid_o     (djob_valid),
      .djob_ready_i     (djob_ready),
      .djob_o           (djob),
      .dsrc_req_valid_o (dsrc_req_valid),
      .dsrc_req_ready_i (dsrc_req_ready),
      .dsrc_req_o       (dsrc_req),
      .ddst_req_valid_o (ddst_req_valid),
      .ddst_req_ready_i (ddst_req_ready),
      .ddst_req_o       (ddst_req),
      .ddone_valid_i    (ddone_valid),
      .ddone_ready_o    (ddone_ready),
      .ddone_i          (ddone),
      .dwr_done_valid_i (dwr_done_valid),
      .dwr_done_ready_o (dwr_done_ready),
      .dwr_done_i       (dwr_done),
      .cctx_done_valid_i(cctx_done_valid),
      .cctx_done_ready_o(cctx_done_ready),
      .cctx_done_i      (cctx_done),
      .dctx_done_valid_i(dctx_done_valid),
      .dctx_done_ready_o(dctx_done_ready),
      .dctx_done_i      (dctx_done),
      .rec_req_valid_o  (rec_req_valid),
      .rec_req_ready_i  (rec_req_ready),
      .rec_req_o        (rec_req),
      .rec_valid_o      (rec_valid),
      .rec_ready_i      (rec_ready),
      .rec_o            (rec),
      .rec_done_valid_i (rec_done_valid),
      .rec_done_ready_o (rec_done_ready),
      .rec_done_i       (rec_done),
      .ecc_inj_arm_o    (ecc_inj_arm),
      .ecc_inj_dual_o   (ecc_inj_dual),
      .ecc_corr_cnt_i   (ecc_corr_cnt),
      .ecc_uncorr_cnt_i (ecc_uncorr_cnt),
      .axi_idle_i       (rd_idle && wr_idle),
      .irq_o            (irq_o)
  );

  // Destination list walks
  logic     cdst_walk_valid;
  logic     cdst_walk_ready;
  buf_req_t cdst_walk;
  logic     cdst_ext_valid;
  logic     cdst_ext_ready;
  extent_t  cdst_ext;
  logic     ddst_walk_valid;
  logic     ddst_walk_ready;
  buf_req_t ddst_walk;
  logic     ddst_ext_valid;
  logic     ddst_ext_ready;
  extent_t  ddst_ext;

  abz_dma_rd u_dma_rd (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .m_axi_arvalid_o  (m_axi_arvalid_o),
      .m_axi_arready_i  (m_axi_arready_i),
      .m_axi_arid_o     (m_axi_arid_o),
      .m_axi_araddr_o   (m_axi_araddr_o),
      .m_axi_arlen_o    (m_axi_arlen_o),
      .m_axi_arsize_o   (m_axi_arsize_o),
      .m_axi_arburst_o  (m_axi_arburst_o),
      .m_axi_rvalid_i   (m_axi_rvalid_i),
      .m_axi_rready_o   (m_axi_rready_o),
      .m_axi_rid_i      (m_axi_rid_i),
      .m_axi_rdata_i    (m_axi_rdata_i),
      .m_axi_rresp_i    (m_axi_rresp_i),
      .m_axi_rlast_i    (m_axi_rlast_i),
      .sqe_req_valid_i  (sqe_req_valid),
      .sqe_req_ready_o  (sqe_req_ready),
      .sqe_req_i        (sqe_req),
      .sqe_valid_o      (sqe_valid),
      .sqe_ready_i      (sqe_ready),
      .sqe_o            (sqe),
      .csrc_req_valid_i (csrc_req_valid),
      .csrc_req_ready_o (csrc_req_ready),
      .csrc_req_i       (csrc_req),
      .csrc_valid_o     (csrc_valid),
      .csrc_ready_i     (csrc_ready),
      .csrc_o           (csrc),
      .dsrc_req_valid_i (dsrc_req_valid),
      .dsrc_req_ready_o (dsrc_req_ready),
      .dsrc_req_i       (dsrc_req),
      .dsrc_valid_o     (dsrc_valid),
      .dsrc_ready_i     (dsrc_ready),
      .dsrc_o           (dsrc),
      .ddict_req_valid_i(ddict_req_valid),
      .ddict_req_ready_o(ddict_req_ready),
      .ddict_req_i      (ddict_req),
      .ddict_valid_o    (ddict_valid),
      .ddict_ready_i    (ddict_ready),
      .ddict_o          (ddict),
      .cdst_walk_valid_i(cdst_walk_valid),
      .cdst_walk_ready_o(cdst_walk_ready),
      .cdst_walk_i      (cdst_walk),
      .cdst_ext_valid_o (cdst_ext_valid),
      .cdst_ext_ready_i (cdst_ext_ready),
      .cdst_ext_o       (cdst_ext),
      .ddst_walk_valid_i(ddst_walk_valid),
      .ddst_walk_ready_o(ddst_walk_ready),
      .ddst_walk_i      (ddst_walk),
      .ddst_ext_valid_o (ddst_ext_valid),
      .ddst_ext_ready_i (ddst_ext_ready),
      .ddst_ext_o       (ddst_ext),
      .rd_idle_o        (rd_idle)
  );

  abz_dma_wr u_dma_wr (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .m_axi_awvalid_o  (m_axi_awvalid_o),
      .m_axi_awready_i  (m_axi_awready_i),
      .m_axi_awid_o     (m_axi_awid_o),
      .m_axi_awaddr_o   (m_axi_awaddr_o),
      .m_axi_awlen_o    (m_axi_awlen_o),
      .m_axi_awsize_o   (m_axi_awsize_o),
      .m_axi_awburst_o  (m_axi_awburst_o),
      .m_axi_wvalid_o   (m_axi_wvalid_o),
      .m_axi_wready_i   (m_axi_wready_i),
      .m_axi_wdata_o    (m_axi_wdata_o),
      .m_axi_wstrb_o    (m_axi_wstrb_o),
      .m_axi_wlast_o    (m_axi_wlast_o),
      .m_axi_bvalid_i   (m_axi_bvalid_i),
      .m_axi_bready_o   (m_axi_bready_o),
      .m_axi_bid_i      (m_axi_bid_i),
      .m_axi_bresp_i    (m_axi_bresp_i),
      .cdst_req_valid_i (cdst_req_valid),
      .cdst_req_ready_o (cdst_req_ready),
      .cdst_req_i       (cdst_req),
      .cout_valid_i     (cout_valid),
      .cout_ready_o     (cout_ready),
      .cout_i           (cout),
      .cwr_done_valid_o (cwr_done_valid),
      .cwr_done_ready_i (cwr_done_ready),
      .cwr_done_o       (cwr_done),
      .ddst_req_valid_i (ddst_req_valid),
      .ddst_req_ready_o (ddst_req_ready),
      .ddst_req_i       (ddst_req),
      .dout_valid_i     (dout_valid),
      .dout_ready_o     (dout_ready),
      .dout_i           (dout),
      .dwr_done_valid_o (dwr_done_valid),
      .dwr_done_ready_i (dwr_done_ready),
      .dwr_done_o       (dwr_done),
      .cctx_req_valid_i (cctx_req_valid),
      .cctx_req_ready_o (cctx_req_ready),
      .cctx_req_i       (cctx_req),
      .cctx_valid_i     (cctx_valid),
      .cctx_ready_o     (cctx_ready),
      .cctx_i           (cctx),
      .cctx_done_valid_o(cctx_done_valid),
      .cctx_done_ready_i(cctx_done_ready),
      .cctx_done_o      (cctx_done),
      .dctx_req_valid_i (dctx_req_valid),
      .dctx_req_ready_o (dctx_req_ready),
      .dctx_req_i       (dctx_req),
      .dctx_valid_i     (dctx_valid),
      .dctx_ready_o     (dctx_ready),
      .dctx_i           (dctx),
      .dctx_done_valid_o(dctx_done_valid),
      .dctx_done_ready_i(dctx_done_ready),
      .dctx_done_o      (dctx_done),
      .rec_req_valid_i  (rec_req_valid),
      .rec_req_ready_o  (rec_req_ready),
      .rec_req_i        (rec_req),
      .rec_valid_i      (rec_valid),
      .rec_ready_o      (rec_ready),
      .rec_i            (rec),
      .rec_done_valid_o (rec_done_valid),
      .rec_done_ready_i (rec_done_ready),
      .rec_done_o       (rec_done),
      .cdst_walk_valid_o(cdst_walk_valid),
      .cdst_walk_ready_i(cdst_walk_ready),
      .cdst_walk_o      (cdst_walk),
      .cdst_ext_valid_i (cdst_ext_valid),
      .cdst_ext_ready_o (cdst_ext_ready),
      .cdst_ext_i       (cdst_ext),
      .ddst_walk_valid_o(ddst_walk_valid),
      .ddst_walk_ready_i(ddst_walk_ready),
      .ddst_walk_o      (ddst_walk),
      .ddst_ext_valid_i (ddst_ext_valid),
      .ddst_ext_ready_o (ddst_ext_ready),
      .ddst_ext_i       (ddst_ext),
      .wr_idle_o        (wr_idle)
  );

  // Compressor and decompressor sides of the verify path
  logic      def_job_valid;
  logic      def_job_ready;
  cjob_t     def_job;
  logic      def_out_valid;
  logic      def_out_ready;
  beat_t     def_out;
  logic      def_done_valid;
  logic      def_done_ready;
  job_done_t def_done;
  logic      inf_job_valid;
  logic      inf_job_ready;
  djob_t     inf_job;
  logic      inf_src_valid;
  logic      inf_src_ready;
  beat_t     inf_src;
  logic      inf_out_valid;
  logic      inf_out_ready;
  beat_t     inf_out;
  logic      inf_done_valid;
  logic      inf_done_ready;
  job_done_t inf_done;

  abz_verify u_verify (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .cjob_valid_i    (cjob_valid),
      .cjob_ready_o    (cjob_ready),
      .cjob_i          (cjob),
      .def_job_valid_o (def_job_valid),
      .def_job_ready_i (def_job_ready),
      .def_job_o       (def_job),
      .def_out_valid_i (def_out_valid),
      .def_out_ready_o (def_out_ready),
      .def_out_i       (def_out),
      .def_done_valid_i(def_done_valid),
      .def_done_ready_o(def_done_ready),
      .def_done_i      (def_done),
      .cout_valid_o    (cout_valid),
      .cout_ready_i    (cout_ready),
      .cout_o          (cout),
      .cdone_valid_o   (cdone_valid),
      .cdone_ready_i   (cdone_ready),
      .cdone_o         (cdone),
      .djob_valid_i    (djob_valid),
      .djob_ready_o    (djob_ready),
      .djob_i          (djob),
      .dsrc_valid_i    (dsrc_valid),
      .dsrc_ready_o    (dsrc_ready),
      .dsrc_i          (dsrc),
      .inf_job_valid_o (inf_job_valid),
      .inf_job_ready_i (inf_job_ready),
      .inf_job_o       (inf_job),
      .inf_src_valid_o (inf_src_valid),
      .inf_src_ready_i (inf_src_ready),
      .inf_src_o       (inf_src),
      .inf_out_valid_i (inf_out_valid),
      .inf_out_ready_o (inf_out_ready),
      .inf_out_i       (inf_out),
      .inf_done_valid_i(inf_done_valid),
      .inf_done_ready_o(inf_done_ready),
      .inf_done_i      (inf_done),
      .dout_valid_o    (dout_valid),
      .dout_ready_i    (dout_ready),
      .dout_o          (dout),
      .ddone_valid_o   (ddone_valid),
      .ddone_ready_i   (ddone_ready),
      .ddone_o         (ddone)
  );

  abz_deflate u_deflate (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .job_valid_i    (def_job_valid),
      .job_ready_o    (def_job_ready),
      .job_i          (def_job),
      .src_valid_i    (csrc_valid),
      .src_ready_o    (csrc_ready),
      .src_i          (csrc),
      .out_valid_o    (def_out_valid),
      .out_ready_i    (def_out_ready),
      .out_o          (def_out),
      .done_valid_o   (def_done_valid),
      .done_ready_i   (def_done_ready),
      .done_o         (def_done),
      .ctx_req_valid_o(cctx_req_valid),
      .ctx_req_ready_i(cctx_req_ready),
      .ctx_req_o      (cctx_req),
      .ctx_valid_o    (cctx_valid),
      .ctx_ready_i    (cctx_ready),
      .ctx_o          (cctx),
      .win_ecc_inj_i  (ecc_inj[MemWindow]),
      .hash_ecc_inj_i (ecc_inj[MemHash]),
      .link_ecc_inj_i (ecc_inj[MemLink]),
      .raw_ecc_inj_i  (ecc_inj[MemRaw]),
      .match_ecc_inj_i(ecc_inj[MemMatch]),
      .win_ecc_evt_o  (ecc_evt[MemWindow]),
      .hash_ecc_evt_o (ecc_evt[MemHash]),
      .raw_ecc_evt_o  (ecc_evt[MemRaw]),
      .match_ecc_evt_o(ecc_evt[MemMatch])
  );

  abz_inflate u_inflate (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .job_valid_i     (inf_job_valid),
      .job_ready_o     (inf_job_ready),
      .job_i           (inf_job),
      .src_valid_i     (inf_src_valid),
      .src_ready_o     (inf_src_ready),
      .src_i           (inf_src),
      .dict_req_valid_o(ddict_req_valid),
      .dict_req_ready_i(ddict_req_ready),
      .dict_req_o      (ddict_req),
      .dict_valid_i    (ddict_valid),
      .dict_ready_o    (ddict_ready),
      .dict_i          (ddict),
      .out_valid_o     (inf_out_valid),
      .out_ready_i     (inf_out_ready),
      .out_o           (inf_out),
      .done_valid_o    (inf_done_valid),
      .done_ready_i    (inf_done_ready),
      .done_o          (inf_done),
      .ctx_req_valid_o (dctx_req_valid),
      .ctx_req_ready_i (dctx_req_ready),
      .ctx_req_o       (dctx_req),
      .ctx_valid_o     (dctx_valid),
      .ctx_ready_i     (dctx_ready),
      .ctx_o           (dctx),
      .hist_ecc_inj_i  (ecc_inj[MemHistory]),
      .hist_ecc_evt_o  (ecc_evt[MemHistory]),
      .tab_par_inj_i   (ecc_inj[MemDecTab].single || ecc_inj[MemDecTab].dual),
      .tab_par_evt_o   (tab_par_evt)
  );

  // Count decode-table parity errors as uncorrectable
  assign ecc_evt[MemDecTab] = '{corrected: 1'b0, uncorrectable: tab_par_evt};

  abz_integrity u_integrity (
      .clk_i       (clk_i),
      .rst_ni      (rst_sync_n),
      .inj_arm_i   (ecc_inj_arm),
      .inj_dual_i  (ecc_inj_dual),
      .inj_o       (ecc_inj),
      .evt_i       (ecc_evt),
      .corr_cnt_o  (ecc_corr_cnt),
      .uncorr_cnt_o(ecc_uncorr_cnt)
  );

`ifndef SYNTHESIS
  logic manager_active;
  logic register_active;

  assign manager_active = m_axi_awvalid_o || m_axi_wvalid_o || m_axi_arvalid_o ||
                          m_axi_rready_o || m_axi_bready_o;
  assign register_active = s_axil_awready_o || s_axil_wready_o || s_axil_arready_o ||
                           s_axil_bvalid_o || s_axil_rvalid_o;
`endif

  // Hold every valid, ready and interrupt low while the engine is in reset. The first edge is
  // skipped because flops with a random start only see the reset at that edge in simulation.
  `ABZ_ASSERT_ALWAYS(NoManagerInReset_A, !rst_sync_n ##1 !rst_sync_n |-> !manager_active)
  `ABZ_ASSERT_ALWAYS(NoRegisterInReset_A, !rst_sync_n ##1 !rst_sync_n |-> !register_active)
  `ABZ_ASSERT_ALWAYS(NoIrqInReset_A, !rst_sync_n ##1 !rst_sync_n |-> (irq_o == '0))

endmodule
