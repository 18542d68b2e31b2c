// Read burst tracker

module abz_dma_rd_track
  import abz_pkg::*;
#(
    parameter int unsigned CmpW = AxiAddrW,
    parameter int unsigned FlightW = 6
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // client whose reads of a job must follow its byte stream
    input  logic                job_start_i,
    input  addr_t               job_addr_i,
    input  len_t                job_len_i,
    input  logic  [ AxiIdW-1:0] order_id_i,
    // AXI read address and data
    input  logic                arvalid_i,
    input  logic                arready_i,
    input  logic  [ AxiIdW-1:0] arid_i,
    input  addr_t               araddr_i,
    input  logic                rvalid_i,
    input  logic                rready_i,
    input  logic                rlast_i,
    // bursts in flight and the order of the tracked client
    output logic  [FlightW-1:0] in_flight_o,
    output logic                ar_in_order_o
);

  typedef logic [CmpW-1:0] cmp_addr_t;

  logic      [FlightW-1:0] in_flight_q;
  logic                    seen_q;
  cmp_addr_t               prev_q;
  logic                    ar_take;
  cmp_addr_t               lo_q;
  cmp_addr_t               hi_q;
  logic                    in_job;

  assign ar_take = arvalid_i && arready_i;
  assign in_flight_o = in_flight_q;
  assign in_job = (arid_i == order_id_i) && (cmp_addr_t'(araddr_i) >= lo_q)
               && (cmp_addr_t'(araddr_i) < hi_q);
  assign ar_in_order_o = !in_job || !seen_q || (cmp_addr_t'(araddr_i) > prev_q);

  // Count bursts from AR handshake to RLAST
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      seen_q      <= 1'b0;
      prev_q      <= '0;
      lo_q        <= '0;
      hi_q        <= '0;
    end else begin
      in_flight_q <= in_flight_q + FlightW'(ar_take) - FlightW'(rvalid_i && rready_i && rlast_i);
      if (ar_take && in_job) begin
        seen_q <= 1'b1;
        prev_q <= cmp_addr_t'(araddr_i);
      end
      if (job_start_i) begin
        seen_q <= 1'b0;
        lo_q   <= cmp_addr_t'({job_addr_i[AxiAddrW-1:5], 5'd0});
        hi_q   <= cmp_addr_t'(job_addr_i + addr_t'(job_len_i));
      end
    end
  end

endmodule
