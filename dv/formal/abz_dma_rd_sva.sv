// Read engine checks

module abz_dma_rd_sva
  import abz_pkg::*;
#(
    parameter bit CheckData = 1'b1,
    parameter int unsigned ProgressBound = 24
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   sqe_req_valid_i,
    input logic                   sqe_req_ready_o,
    input buf_req_t               sqe_req_i,
    input logic                   sqe_valid_o,
    input logic                   sqe_ready_i,
    input beat_t                  sqe_o,
    input logic                   csrc_req_valid_i,
    input logic                   csrc_req_ready_o,
    input csrc_req_t              csrc_req_i,
    input logic                   csrc_valid_o,
    input logic                   csrc_ready_i,
    input beat_t                  csrc_o,
    input logic                   dsrc_req_valid_i,
    input logic                   dsrc_req_ready_o,
    input buf_req_t               dsrc_req_i,
    input logic                   dsrc_valid_o,
    input logic                   dsrc_ready_i,
    input beat_t                  dsrc_o,
    input logic                   ddict_req_valid_i,
    input logic                   ddict_req_ready_o,
    input dict_ref_t              ddict_req_i,
    input logic                   ddict_valid_o,
    input logic                   ddict_ready_i,
    input beat_t                  ddict_o,
    input logic                   m_axi_arvalid_o,
    input logic                   m_axi_arready_i,
    input logic     [ AxiIdW-1:0] m_axi_arid_o,
    input addr_t                  m_axi_araddr_o,
    input logic     [AxiLenW-1:0] m_axi_arlen_o,
    input logic     [        2:0] m_axi_arsize_o,
    input logic     [        1:0] m_axi_arburst_o,
    input logic                   m_axi_rvalid_i,
    input logic                   m_axi_rready_o,
    input logic     [ AxiIdW-1:0] m_axi_rid_i,
    input logic     [        1:0] m_axi_rresp_i,
    input logic                   m_axi_rlast_i
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned FlightW = 6;
  localparam int unsigned NumClients = 4;
  localparam int unsigned PosW = 22;
  localparam int unsigned JobLenW = 18;
  localparam int unsigned IdleW = 8;

  logic     [   FlightW-1:0] in_flight_q;
  logic                      ar_take;
  logic                      r_take;
  logic     [NumClients-1:0] req_take;
  logic     [NumClients-1:0] out_valid;
  logic     [NumClients-1:0] out_ready;
  logic     [NumClients-1:0] out_take;
  beat_t    [NumClients-1:0] out;
  buf_req_t [NumClients-1:0] req;
  logic     [NumClients-1:0] ar_hit;
  logic     [NumClients-1:0] r_failed;
  logic     [NumClients-1:0] armed_q;
  logic     [           1:0] open_jobs   [NumClients];
  logic     [NumClients-1:0] ar_expected;
  logic     [NumClients-1:0] ar_addr_ok;
  logic     [NumClients-1:0] ar_len_ok;
  logic     [NumClients-1:0] lanes_ok;
  logic     [NumClients-1:0] count_ok;
  logic     [NumClients-1:0] env_stall;
  logic     [     IdleW-1:0] idle_q      [NumClients];
  logic     [NumClients-1:0] req_dict;
  addr_t    [NumClients-1:0] req_dict_addr;
  len_t     [NumClients-1:0] req_dict_len;
  logic     [   FlightW-1:0] dict_flight_q;

  localparam logic [AxiIdW-1:0] ClientId[NumClients] = '{
      AxiIdW'(RdIdSqe),
      AxiIdW'(RdIdCompSrc),
      AxiIdW'(RdIdDecompSrc),
      AxiIdW'(RdIdDecDict)
  };

  assign ar_take = m_axi_arvalid_o && m_axi_arready_i;
  assign r_take = m_axi_rvalid_i && m_axi_rready_o;
  assign req_take = {
    ddict_req_valid_i && ddict_req_ready_o,
    dsrc_req_valid_i && dsrc_req_ready_o,
    csrc_req_valid_i && csrc_req_ready_o,
    sqe_req_valid_i && sqe_req_ready_o
  };
  assign out_valid = {ddict_valid_o, dsrc_valid_o, csrc_valid_o, sqe_valid_o};
  assign out_ready = {ddict_ready_i, dsrc_ready_i, csrc_ready_i, sqe_ready_i};
  assign out = {ddict_o, dsrc_o, csrc_o, sqe_o};
  assign out_take = out_valid & out_ready;

  // Give the dictionary client a request of the buffer shape, and the compressor source its
  // dictionary
  always_comb begin
    req = {buf_req_t'('0), dsrc_req_i, csrc_req_i.src, sqe_req_i};
    req[3].addr = ddict_req_i.addr;
    req[3].len = len_t'(ddict_req_i.len);
    req_dict = '0;
    req_dict_addr = '0;
    req_dict_len = '0;
    req_dict[1] = csrc_req_i.dict.len != '0;
    req_dict_addr[1] = csrc_req_i.dict.addr;
    req_dict_len[1] = len_t'(csrc_req_i.dict.len);
  end

  // Count bursts from AR handshake to RLAST
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + FlightW'(ar_take) - FlightW'(r_take && m_axi_rlast_i);
    end
  end

  // Follow the jobs of each client until its first failed beat or its first SG job, which the
  // SG checker follows instead
  for (genvar c = 0; c < NumClients; c++) begin : g_client
    assign ar_hit[c] = ar_take && (m_axi_arid_o == ClientId[c]);
    assign r_failed[c] = r_take && (m_axi_rid_i == ClientId[c]) && m_axi_rresp_i[1];
    // The dictionary client may wait as long as the compressor source has work, because it
    // loses every tie to it
    assign env_stall[c] = (out_valid[c] && !out_ready[c]) || (m_axi_arvalid_o && !m_axi_arready_i)
                       || ((in_flight_q != '0) && !m_axi_rvalid_i)
                       || ((c == 3) && ((open_jobs[1] != '0) || csrc_valid_o));

    abz_dma_rd_job_track #(
        .PosW    (PosW),
        .JobLenW (JobLenW),
        .Id      (ClientId[c]),
        .MarkOnly(1'b0)
    ) u_track (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_take_i   (req_take[c]),
        .req_addr_i   (req[c].addr),
        .req_len_i    (req[c].len),
        .req_dict_i   (req_dict[c]),
        .req_dict_addr_i(req_dict_addr[c]),
        .req_dict_len_i(req_dict_len[c]),
        .ar_take_i    (ar_hit[c]),
        .ar_addr_i    (m_axi_araddr_o),
        .ar_len_i     (m_axi_arlen_o),
        .out_take_i   (out_take[c]),
        .out_i        (out[c]),
        .open_jobs_o  (open_jobs[c]),
        .ar_expected_o(ar_expected[c]),
        .ar_addr_ok_o (ar_addr_ok[c]),
        .ar_len_ok_o  (ar_len_ok[c]),
        .lanes_ok_o   (lanes_ok[c]),
        .count_ok_o   (count_ok[c])
    );

    // Stop following a client that opens more jobs than the tracker holds
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        armed_q[c] <= 1'b1;
        idle_q[c]  <= '0;
      end else begin
        if (r_failed[c] || (req_take[c] && req[c].sg)
            || (req_take[c] && (3'(open_jobs[c]) + (req_dict[c] ? 3'd2 : 3'd1) > 3'd2))) begin
          armed_q[c] <= 1'b0;
        end
        if ((open_jobs[c] == '0) || out_take[c] || req_take[c]) begin
          idle_q[c] <= '0;
        end else if (!env_stall[c] && (idle_q[c] != '1)) begin
          idle_q[c] <= idle_q[c] + 1'b1;
        end
      end
    end

    // Check that the client reads its own buffer in order, in whole blocks
    `ABZ_ASSERT(RdArExpected_A, ar_hit[c] && armed_q[c] |-> ar_expected[c])
    `ABZ_ASSERT(RdArAddrInOrder_A, ar_hit[c] && armed_q[c] |-> ar_addr_ok[c])
    `ABZ_ASSERT(RdArLenWhole_A, ar_hit[c] && armed_q[c] |-> ar_len_ok[c])

    // Check that every byte reaches its own client once and in order
    `ABZ_ASSERT(RdOutOpen_A, out_valid[c] && armed_q[c] |-> open_jobs[c] != '0)
    `ABZ_ASSERT(RdOutNoErr_A, out_valid[c] && armed_q[c] |-> out[c].err == ErrNone)
    `ABZ_ASSERT(RdOutBytes_A, out_valid[c] && armed_q[c] && CheckData |-> lanes_ok[c])
    `ABZ_ASSERT(RdOutCount_A, out_valid[c] && armed_q[c] |-> count_ok[c])

    // Check that a client with an open job moves within the bound
    `ABZ_ASSERT(RdProgress_A, armed_q[c] |-> idle_q[c] < IdleW'(ProgressBound))
  end

  // Count the dictionary client's bursts from AR handshake to RLAST
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dict_flight_q <= '0;
    end else begin
      dict_flight_q <= dict_flight_q + FlightW'(ar_hit[3])
                     - FlightW'(r_take && m_axi_rlast_i && (m_axi_rid_i == ClientId[3]));
    end
  end

  // Check the bounds on bursts in flight, of the port and of the dictionary client
  `ABZ_ASSERT(RdInFlightMax_A, in_flight_q <= FlightW'(MaxRdOutstanding))
  `ABZ_ASSERT(RdDictInFlightMax_A, dict_flight_q <= FlightW'(abz_dma_pkg::MaxDictRdOutstanding))

  // Check that a failed dictionary beat reports DICT_READ
  `ABZ_ASSERT(RdDictErrCode_A, ddict_valid_o |-> ddict_o.err inside {ErrNone, ErrDictRead})

  // Check the shape of every burst
  `ABZ_ASSERT(RdArAligned_A, m_axi_arvalid_o |-> m_axi_araddr_o[4:0] == '0)
  `ABZ_ASSERT(RdArLenMax_A, m_axi_arvalid_o |-> m_axi_arlen_o <= 8'(BurstBeats - 1))
  `ABZ_ASSERT(RdArInBlock_A,
              m_axi_arvalid_o |-> {1'b0, m_axi_araddr_o[6:5]} + m_axi_arlen_o[2:0] <= 3'd3)
  `ABZ_ASSERT(RdArNo4k_A,
              m_axi_arvalid_o |-> {1'b0, m_axi_araddr_o[11:5]} + m_axi_arlen_o <= 8'd127)
  `ABZ_ASSERT(RdArSizeBurst_A,
              m_axi_arvalid_o |-> (m_axi_arsize_o == 3'd5) && (m_axi_arburst_o == 2'b01))
  `ABZ_ASSERT(RdArIdKnown_A, m_axi_arvalid_o |-> m_axi_arid_o <= AxiIdW'(RdIdDecDict))

  // Check that AR holds while stalled
  `ABZ_ASSERT(RdArHold_A, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
                          ({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o}))

endmodule
