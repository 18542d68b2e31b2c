// Read engine checks

module abz_dma_rd_sva
  import abz_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   csrc_req_valid_i,
    input logic                   csrc_req_ready_o,
    input buf_req_t               csrc_req_i,
    input logic                   dsrc_req_valid_i,
    input logic                   dsrc_req_ready_o,
    input buf_req_t               dsrc_req_i,
    input logic                   m_axi_arvalid_o,
    input logic                   m_axi_arready_i,
    input logic     [ AxiIdW-1:0] m_axi_arid_o,
    input addr_t                  m_axi_araddr_o,
    input logic     [AxiLenW-1:0] m_axi_arlen_o,
    input logic     [        2:0] m_axi_arsize_o,
    input logic     [        1:0] m_axi_arburst_o,
    input logic                   m_axi_rvalid_i,
    input logic                   m_axi_rready_o,
    input logic                   m_axi_rlast_i
);

  `include "abz_assert.svh"

  localparam int unsigned FlightW = 6;

  logic [FlightW-1:0] in_flight;
  logic               csrc_in_order;
  logic               dsrc_in_order;
  logic [FlightW-1:0] unused_flight;

  // Follow the bursts of both source clients
  abz_dma_rd_track #(
      .FlightW(FlightW)
  ) u_csrc_track (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_start_i  (csrc_req_valid_i && csrc_req_ready_o),
      .job_addr_i   (csrc_req_i.addr),
      .job_len_i    (csrc_req_i.len),
      .order_id_i   (AxiIdW'(RdIdCompSrc)),
      .arvalid_i    (m_axi_arvalid_o),
      .arready_i    (m_axi_arready_i),
      .arid_i       (m_axi_arid_o),
      .araddr_i     (m_axi_araddr_o),
      .rvalid_i     (m_axi_rvalid_i),
      .rready_i     (m_axi_rready_o),
      .rlast_i      (m_axi_rlast_i),
      .in_flight_o  (in_flight),
      .ar_in_order_o(csrc_in_order)
  );

  abz_dma_rd_track #(
      .FlightW(FlightW)
  ) u_dsrc_track (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_start_i  (dsrc_req_valid_i && dsrc_req_ready_o),
      .job_addr_i   (dsrc_req_i.addr),
      .job_len_i    (dsrc_req_i.len),
      .order_id_i   (AxiIdW'(RdIdDecompSrc)),
      .arvalid_i    (m_axi_arvalid_o),
      .arready_i    (m_axi_arready_i),
      .arid_i       (m_axi_arid_o),
      .araddr_i     (m_axi_araddr_o),
      .rvalid_i     (m_axi_rvalid_i),
      .rready_i     (m_axi_rready_o),
      .rlast_i      (m_axi_rlast_i),
      .in_flight_o  (unused_flight),
      .ar_in_order_o(dsrc_in_order)
  );

  // Check the bound on bursts in flight
  `ABZ_ASSERT(RdInFlightMax_A, in_flight <= FlightW'(MaxRdOutstanding))

  // Check the shape of every burst
  `ABZ_ASSERT(RdArAligned_A, m_axi_arvalid_o |-> m_axi_araddr_o[4:0] == '0)
  `ABZ_ASSERT(RdArLenMax_A, m_axi_arvalid_o |-> m_axi_arlen_o <= 8'd3)
  `ABZ_ASSERT(RdArInBlock_A,
              m_axi_arvalid_o |-> {1'b0, m_axi_araddr_o[6:5]} + m_axi_arlen_o[2:0] <= 3'd3)
  `ABZ_ASSERT(RdArNo4k_A,
              m_axi_arvalid_o |-> {1'b0, m_axi_araddr_o[11:5]} + m_axi_arlen_o <= 8'd127)
  `ABZ_ASSERT(RdArSizeBurst_A,
              m_axi_arvalid_o |-> (m_axi_arsize_o == 3'd5) && (m_axi_arburst_o == 2'b01))
  `ABZ_ASSERT(RdArIdKnown_A, m_axi_arvalid_o |-> m_axi_arid_o < AxiIdW'(7))

  // Check that each source reads the buffer of its current job in stream order
  `ABZ_ASSERT(RdCsrcInOrder_A, m_axi_arvalid_o |-> csrc_in_order)
  `ABZ_ASSERT(RdDsrcInOrder_A, m_axi_arvalid_o |-> dsrc_in_order)

  // Check that AR holds while stalled
  `ABZ_ASSERT(RdArHold_A, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
                          ({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o}))

endmodule
