// Formal property binds

bind abz_fifo abz_fifo_sva #(
    .Depth(Depth),
    .DataW($bits(T))
) u_fifo_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o),
    .count_o    (count_o)
);

bind abz_skid abz_skid_sva #(
    .DataW($bits(T))
) u_skid_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o)
);

bind abz_rr_arb abz_rr_arb_sva #(
    .N(N)
) u_rr_arb_sva (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (req_i),
    .advance_i(advance_i),
    .gnt_o    (gnt_o),
    .gnt_idx_o(gnt_idx_o)
);

bind abz_dma_wr abz_dma_wr_sva u_dma_wr_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cdst_ext_valid_i (cdst_ext_valid_i),
    .cdst_ext_ready_o (cdst_ext_ready_o),
    .cdst_ext_i       (cdst_ext_i),
    .ddst_ext_valid_i (ddst_ext_valid_i),
    .ddst_ext_ready_o (ddst_ext_ready_o),
    .ddst_ext_i       (ddst_ext_i),
    .rec_req_valid_i  (rec_req_valid_i),
    .rec_req_ready_o  (rec_req_ready_o),
    .rec_req_i        (rec_req_i),
    .cctx_req_valid_i (cctx_req_valid_i),
    .cctx_req_ready_o (cctx_req_ready_o),
    .cctx_req_i       (cctx_req_i),
    .cctx_done_valid_o(cctx_done_valid_o),
    .cctx_done_ready_i(cctx_done_ready_i),
    .dctx_req_valid_i (dctx_req_valid_i),
    .dctx_req_ready_o (dctx_req_ready_o),
    .dctx_req_i       (dctx_req_i),
    .dctx_done_valid_o(dctx_done_valid_o),
    .dctx_done_ready_i(dctx_done_ready_i),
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
    .m_axi_bid_i      (m_axi_bid_i)
);

bind abz_dma_rd abz_dma_rd_sva #(
    .ProgressBound(100)
) u_dma_rd_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .sqe_req_valid_i (sqe_req_valid_i),
    .sqe_req_ready_o (sqe_req_ready_o),
    .sqe_req_i       (sqe_req_i),
    .sqe_valid_o     (sqe_valid_o),
    .sqe_ready_i     (sqe_ready_i),
    .sqe_o           (sqe_o),
    .csrc_req_valid_i(csrc_req_valid_i),
    .csrc_req_ready_o(csrc_req_ready_o),
    .csrc_req_i      (csrc_req_i),
    .csrc_valid_o    (csrc_valid_o),
    .csrc_ready_i    (csrc_ready_i),
    .csrc_o          (csrc_o),
    .dsrc_req_valid_i(dsrc_req_valid_i),
    .dsrc_req_ready_o(dsrc_req_ready_o),
    .dsrc_req_i      (dsrc_req_i),
    .dsrc_valid_o    (dsrc_valid_o),
    .dsrc_ready_i    (dsrc_ready_i),
    .dsrc_o          (dsrc_o),
    .ddict_req_valid_i(ddict_req_valid_i),
    .ddict_req_ready_o(ddict_req_ready_o),
    .ddict_req_i     (ddict_req_i),
    .ddict_valid_o   (ddict_valid_o),
    .ddict_ready_i   (ddict_ready_i),
    .ddict_o         (ddict_o),
    .m_axi_arvalid_o (m_axi_arvalid_o),
    .m_axi_arready_i (m_axi_arready_i),
    .m_axi_arid_o    (m_axi_arid_o),
    .m_axi_araddr_o  (m_axi_araddr_o),
    .m_axi_arlen_o   (m_axi_arlen_o),
    .m_axi_arsize_o  (m_axi_arsize_o),
    .m_axi_arburst_o (m_axi_arburst_o),
    .m_axi_rvalid_i  (m_axi_rvalid_i),
    .m_axi_rready_o  (m_axi_rready_o),
    .m_axi_rid_i     (m_axi_rid_i),
    .m_axi_rresp_i   (m_axi_rresp_i),
    .m_axi_rlast_i   (m_axi_rlast_i)
);

bind abz_lz_window_lane abz_lz_walk_sva u_walk_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .adv_i       (adv_i),
    .write_i     (write_i),
    .walking_q   (walking_q),
    .deep_q      (deep_q),
    .step_q      (step_q),
    .step_num_q  (step_num_q),
    .depth_q     (depth_q),
    .room_q      (room_q),
    .read_valid_q(cmp_rd_q.valid),
    .distance_q  (cmp_rd_q.distance),
    .result_o    (result_o)
);
