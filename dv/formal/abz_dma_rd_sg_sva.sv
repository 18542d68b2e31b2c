// Scatter-gather walk checks

module abz_dma_rd_sg_sva
  import abz_pkg::*;
#(
    parameter bit                Dest          = 1'b0,
    parameter logic [AxiIdW-1:0] DataId        = AxiIdW'(RdIdCompSrc),
    parameter logic [AxiIdW-1:0] ListId        = AxiIdW'(RdIdCompSrcSg),
    parameter int unsigned       PosW          = 23,
    parameter int unsigned       JobLenW       = 10,
    parameter int unsigned       EntLenW       = 9,
    parameter int unsigned       RegionBit     = 20,
    parameter int unsigned       ProgressBound = 100
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     req_valid_i,
    input logic                     req_ready_i,
    input buf_req_t                 req_i,
    input addr_t    [          2:0] req_ent_addr_i,
    input len_t     [          2:0] req_ent_len_i,
    input logic                     out_valid_i,
    input logic                     out_ready_i,
    input beat_t                    out_i,
    input extent_t                  ext_i,
    input logic                     m_axi_arvalid_i,
    input logic                     m_axi_arready_i,
    input logic     [   AxiIdW-1:0] m_axi_arid_i,
    input addr_t                    m_axi_araddr_i,
    input logic     [  AxiLenW-1:0] m_axi_arlen_i,
    input logic                     m_axi_rvalid_i,
    input logic                     m_axi_rready_i,
    input logic     [   AxiIdW-1:0] m_axi_rid_i,
    input logic     [          1:0] m_axi_rresp_i,
    input logic                     m_axi_rlast_i
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned FlightW = 6;
  localparam int unsigned IdleW = 8;

  logic             req_take;
  logic             out_take;
  logic             ar_take;
  logic             r_take;
  logic             own_ar;
  logic             own_r;
  logic [      1:0] open_jobs;
  logic             list_ar;
  logic             list_ar_ok;
  logic             list_ar_current;
  logic             ext_ok;
  logic             lanes_ok;
  logic             count_ok;
  logic [      2:0] next_job;
  logic             stall;
  logic [FlightW-1:0] in_flight_q;
  logic [  IdleW-1:0] idle_q;

  assign req_take = req_valid_i && req_ready_i;
  assign out_take = out_valid_i && out_ready_i;
  assign ar_take  = m_axi_arvalid_i && m_axi_arready_i;
  assign r_take   = m_axi_rvalid_i && m_axi_rready_i;

  abz_dma_sg_track #(
      .PosW     (PosW),
      .JobLenW  (JobLenW),
      .EntLenW  (EntLenW),
      .RegionBit(RegionBit),
      .DataId   (DataId),
      .ListId   (ListId),
      .MarkOnly (1'b0)
  ) u_track (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_take_i       (req_take),
      .req_i            (req_i),
      .req_ent_addr_i   (req_ent_addr_i),
      .req_ent_len_i    (req_ent_len_i),
      .ar_valid_i       (m_axi_arvalid_i),
      .ar_ready_i       (m_axi_arready_i),
      .ar_id_i          (m_axi_arid_i),
      .ar_addr_i        (m_axi_araddr_i),
      .ar_len_i         (m_axi_arlen_i),
      .r_take_i         (r_take),
      .r_id_i           (m_axi_rid_i),
      .r_err_i          (m_axi_rresp_i[1]),
      .r_last_i         (m_axi_rlast_i),
      .ext_take_i       (out_take && Dest),
      .ext_i            (ext_i),
      .out_take_i       (out_take && !Dest),
      .out_i            (out_i),
      .next_job_o       (next_job),
      .open_jobs_o      (open_jobs),
      .list_ar_o        (list_ar),
      .list_ar_ok_o     (list_ar_ok),
      .list_ar_current_o(list_ar_current),
      .ext_ok_o         (ext_ok),
      .lanes_ok_o       (lanes_ok),
      .count_ok_o       (count_ok),
      .out_multi_o      ()
  );

  // Count idle cycles of an open job that its environment did not cause, with a list or data
  // read or R beat of the client's own IDs as a move
  assign own_ar = ar_take && ((m_axi_arid_i == ListId) || (!Dest && (m_axi_arid_i == DataId)));
  assign own_r  = r_take && ((m_axi_rid_i == ListId) || (!Dest && (m_axi_rid_i == DataId)));
  assign stall = (out_valid_i && !out_ready_i) || (m_axi_arvalid_i && !m_axi_arready_i)
              || ((in_flight_q != '0) && !m_axi_rvalid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      idle_q      <= '0;
    end else begin
      in_flight_q <= in_flight_q + FlightW'(ar_take) - FlightW'(r_take && m_axi_rlast_i);
      if ((open_jobs == '0) || req_take || out_take || own_ar || own_r) begin
        idle_q <= '0;
      end else if (!stall && (idle_q != '1)) begin
        idle_q <= idle_q + 1'b1;
      end
    end
  end

  // Check that list reads stay inside the list of their own job
  `ABZ_ASSERT(SgListInList_A, list_ar |-> list_ar_ok)

  // Check the pieces and the end of each job
  if (Dest) begin : g_dest
    `ABZ_ASSERT(SgListCurrentJob_A, list_ar |-> list_ar_current)
    `ABZ_ASSERT(SgExtPiece_A, out_valid_i |-> ext_ok)
  end else begin : g_src
    `ABZ_ASSERT(SgOutBytes_A, out_valid_i |-> lanes_ok)
    `ABZ_ASSERT(SgOutEnd_A, out_valid_i |-> count_ok)
  end

  // Check that an open job moves within the bound
  `ABZ_ASSERT(SgProgress_A, idle_q < IdleW'(ProgressBound))

  // Check that the testbench names lists the tracker can follow
  `ABZ_ASSERT(SgReqLegal_A, req_valid_i |-> req_i.sg && (req_i.sg_count inside {[1 : 3]})
                            && (req_i.addr[RegionBit+:3] == next_job))

endmodule
