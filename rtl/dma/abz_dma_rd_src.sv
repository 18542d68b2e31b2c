// DMA source read client

module abz_dma_rd_src
  import abz_pkg::*;
  import abz_dma_pkg::*;
#(
    parameter int unsigned DataDepth = 64,
    parameter int unsigned InfoDepth = 32,
    parameter int unsigned ListDepth = 8
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      req_valid_i,
    output logic                      req_ready_o,
    input  buf_req_t                  req_i,
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output beat_t                     out_o,
    // source data reads
    output logic                      data_ar_req_o,
    input  logic                      data_ar_gnt_i,
    output burst_req_t                data_ar_o,
    input  logic                      data_r_valid_i,
    // list reads
    output logic                      list_ar_req_o,
    input  logic                      list_ar_gnt_i,
    output burst_req_t                list_ar_o,
    input  logic                      list_r_valid_i,
    input  logic                      r_err_i,
    input  logic       [AxiDataW-1:0] r_data_i,
    output logic                      data_idle_o,
    output logic                      list_idle_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  logic    ext_valid;
  logic    ext_ready;
  extent_t ext;
  logic    ext_abandon;

  abz_dma_sg_walk #(
      .ListDepth(ListDepth)
  ) u_walk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready_o),
      .req_i      (req_i),
      .ext_valid_o(ext_valid),
      .ext_ready_i(ext_ready),
      .ext_o      (ext),
      .stop_i     (ext_abandon),
      .ar_req_o   (list_ar_req_o),
      .ar_gnt_i   (list_ar_gnt_i),
      .ar_o       (list_ar_o),
      .r_valid_i  (list_r_valid_i),
      .r_err_i    (r_err_i),
      .r_data_i   (r_data_i),
      .idle_o     (list_idle_o)
  );

  abz_dma_rd_chan #(
      .DataDepth(DataDepth),
      .InfoDepth(InfoDepth),
      .ReadErr  (ErrSrcRead)
  ) u_data (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ext_valid_i  (ext_valid),
      .ext_ready_o  (ext_ready),
      .ext_i        (ext),
      .abort_i      (1'b0),
      .ext_abandon_o(ext_abandon),
      .ar_req_o     (data_ar_req_o),
      .ar_gnt_i     (data_ar_gnt_i),
      .ar_o         (data_ar_o),
      .r_valid_i    (data_r_valid_i),
      .r_err_i      (r_err_i),
      .r_data_i     (r_data_i),
      .out_valid_o  (out_valid_o),
      .out_ready_i  (out_ready_i),
      .out_o        (out_o),
      .idle_o       (data_idle_o)
  );

  `ABZ_ASSERT_HANDSHAKE(OutHold_A, out_valid_o, out_ready_i, out_o)
  `ABZ_ASSERT_HANDSHAKE(ExtHold_A, ext_valid, ext_ready, ext)

endmodule
