// Gate-level reset from X

`timescale 1ns / 1ps

module tb_reset_x;
  import abz_pkg::*;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 64;

  reg clk;
  reg rst_n;
  reg test_mode;

  // Register port
  reg s_axil_awvalid;
  wire s_axil_awready;
  reg [AxilAddrW-1:0] s_axil_awaddr;
  reg s_axil_wvalid;
  wire s_axil_wready;
  reg [AxilDataW-1:0] s_axil_wdata;
  reg [3:0] s_axil_wstrb;
  wire s_axil_bvalid;
  reg s_axil_bready;
  wire [1:0] s_axil_bresp;
  reg s_axil_arvalid;
  wire s_axil_arready;
  reg [AxilAddrW-1:0] s_axil_araddr;
  wire s_axil_rvalid;
  reg s_axil_rready;
  wire [AxilDataW-1:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;

  // Memory port
  wire m_axi_awvalid;
  reg m_axi_awready;
  wire [AxiIdW-1:0] m_axi_awid;
  wire [AxiAddrW-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_wvalid;
  reg m_axi_wready;
  wire [AxiDataW-1:0] m_axi_wdata;
  wire [AxiStrbW-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  reg m_axi_bvalid;
  wire m_axi_bready;
  reg [AxiIdW-1:0] m_axi_bid;
  reg [1:0] m_axi_bresp;
  wire m_axi_arvalid;
  reg m_axi_arready;
  wire [AxiIdW-1:0] m_axi_arid;
  wire [AxiAddrW-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  reg m_axi_rvalid;
  wire m_axi_rready;
  reg [AxiIdW-1:0] m_axi_rid;
  reg [AxiDataW-1:0] m_axi_rdata;
  reg [1:0] m_axi_rresp;
  reg m_axi_rlast;

  wire [NumQueues-1:0] irq;

  abz_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .test_mode_i     (test_mode),
      .s_axil_awvalid_i(s_axil_awvalid),
      .s_axil_awready_o(s_axil_awready),
      .s_axil_awaddr_i (s_axil_awaddr),
      .s_axil_wvalid_i (s_axil_wvalid),
      .s_axil_wready_o (s_axil_wready),
      .s_axil_wdata_i  (s_axil_wdata),
      .s_axil_wstrb_i  (s_axil_wstrb),
      .s_axil_bvalid_o (s_axil_bvalid),
      .s_axil_bready_i (s_axil_bready),
      .s_axil_bresp_o  (s_axil_bresp),
      .s_axil_arvalid_i(s_axil_arvalid),
      .s_axil_arready_o(s_axil_arready),
      .s_axil_araddr_i (s_axil_araddr),
      .s_axil_rvalid_o (s_axil_rvalid),
      .s_axil_rready_i (s_axil_rready),
      .s_axil_rdata_o  (s_axil_rdata),
      .s_axil_rresp_o  (s_axil_rresp),
      .m_axi_awvalid_o (m_axi_awvalid),
      .m_axi_awready_i (m_axi_awready),
      .m_axi_awid_o    (m_axi_awid),
      .m_axi_awaddr_o  (m_axi_awaddr),
      .m_axi_awlen_o   (m_axi_awlen),
      .m_axi_awsize_o  (m_axi_awsize),
      .m_axi_awburst_o (m_axi_awburst),
      .m_axi_wvalid_o  (m_axi_wvalid),
      .m_axi_wready_i  (m_axi_wready),
      .m_axi_wdata_o   (m_axi_wdata),
      .m_axi_wstrb_o   (m_axi_wstrb),
      .m_axi_wlast_o   (m_axi_wlast),
      .m_axi_bvalid_i  (m_axi_bvalid),
      .m_axi_bready_o  (m_axi_bready),
      .m_axi_bid_i     (m_axi_bid),
      .m_axi_bresp_i   (m_axi_bresp),
      .m_axi_arvalid_o (m_axi_arvalid),
      .m_axi_arready_i (m_axi_arready),
      .m_axi_arid_o    (m_axi_arid),
      .m_axi_araddr_o  (m_axi_araddr),
      .m_axi_arlen_o   (m_axi_arlen),
      .m_axi_arsize_o  (m_axi_arsize),
      .m_axi_arburst_o (m_axi_arburst),
      .m_axi_rvalid_i  (m_axi_rvalid),
      .m_axi_rready_o  (m_axi_rready),
      .m_axi_rid_i     (m_axi_rid),
      .m_axi_rdata_i   (m_axi_rdata),
      .m_axi_rresp_i   (m_axi_rresp),
      .m_axi_rlast_i   (m_axi_rlast),
      .irq_o           (irq)
  );

  // Control outputs, one bit each
  wire [9+NumQueues:0] control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq
  };

  integer errors;
  integer checks;
  integer cycle;

  task automatic check_known(input [255:0] phase);
    integer bit_index;
    begin
      checks = checks + 1;
      for (bit_index = 0; bit_index < $bits(control); bit_index = bit_index + 1) begin
        if (control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1) begin
          errors = errors + 1;
          if (errors <= 20) begin
            $display("reset_x: control bit %0d is %b %0s (cycle %0d)", bit_index,
                     control[bit_index], phase, cycle);
          end
        end
      end
    end
  endtask

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  initial begin
    errors = 0;
    checks = 0;

    // Hold every valid and ready input low, and data at zero
    rst_n = 1'b0;
    test_mode = 1'b0;
    {s_axil_awvalid, s_axil_wvalid, s_axil_bready, s_axil_arvalid, s_axil_rready} = 0;
    {s_axil_awaddr, s_axil_wdata, s_axil_wstrb, s_axil_araddr} = 0;
    {m_axi_awready, m_axi_wready, m_axi_bvalid, m_axi_arready, m_axi_rvalid} = 0;
    {m_axi_bid, m_axi_bresp, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast} = 0;

    // Reset with the clock running
    $display("reset_x: rst_ni low for %0d cycles", ResetCycles);
    for (cycle = 0; cycle < ResetCycles; cycle = cycle + 1) @(negedge clk);
    check_known("in reset");

    // Release and watch the outputs settle
    rst_n = 1'b1;
    $display("reset_x: rst_ni released, checking %0d cycles", CheckCycles);
    for (cycle = 0; cycle < CheckCycles; cycle = cycle + 1) begin
      @(negedge clk);
      check_known("after reset");
    end

    if (errors == 0 && checks == CheckCycles + 1) begin
      $display("reset_x: %0d control bits known in %0d checks", $bits(control), checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d unknown control bits over %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
