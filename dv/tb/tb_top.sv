// Abadan-CDE top-level testbench

module tb_top;
  import abz_pkg::*;
  import abz_tb_pkg::*;


  logic clk;
  int unsigned high_edges;
  longint unsigned max_cycles;

  abz_tb_ctl_if ctl (.clk_i(clk));
  abz_axi_if axi (
    .clk_i (clk),
    .rst_ni(ctl.rst_ni)
  );
  abz_axil_if axil (
    .clk_i (clk),
    .rst_ni(ctl.rst_ni)
  );

  abz_top u_dut (
    .clk_i           (clk),
    .rst_ni          (ctl.rst_ni),
    .test_mode_i     (ctl.test_mode),
    .s_axil_awvalid_i(axil.awvalid),
    .s_axil_awready_o(axil.awready),
    .s_axil_awaddr_i (axil.awaddr),
    .s_axil_wvalid_i (axil.wvalid),
    .s_axil_wready_o (axil.wready),
    .s_axil_wdata_i  (axil.wdata),
    .s_axil_wstrb_i  (axil.wstrb),
    .s_axil_bvalid_o (axil.bvalid),
    .s_axil_bready_i (axil.bready),
    .s_axil_bresp_o  (axil.bresp),
    .s_axil_arvalid_i(axil.arvalid),
    .s_axil_arready_o(axil.arready),
    .s_axil_araddr_i (axil.araddr),
    .s_axil_rvalid_o (axil.rvalid),
    .s_axil_rready_i (axil.rready),
    .s_axil_rdata_o  (axil.rdata),
    .s_axil_rresp_o  (axil.rresp),
    .m_axi_awvalid_o (axi.awvalid),
    .m_axi_awready_i (axi.awready),
    .m_axi_awid_o    (axi.awid),
    .m_axi_awaddr_o  (axi.awaddr),
    .m_axi_awlen_o   (axi.awlen),
    .m_axi_awsize_o  (axi.awsize),
    .m_axi_awburst_o (axi.awburst),
    .m_axi_wvalid_o  (axi.wvalid),
    .m_axi_wready_i  (axi.wready),
    .m_axi_wdata_o   (axi.wdata),
    .m_axi_wstrb_o   (axi.wstrb),
    .m_axi_wlast_o   (axi.wlast),
    .m_axi_bvalid_i  (axi.bvalid),
    .m_axi_bready_o  (axi.bready),
    .m_axi_bid_i     (axi.bid),
    .m_axi_bresp_i   (axi.bresp),
    .m_axi_arvalid_o (axi.arvalid),
    .m_axi_arready_i (axi.arready),
    .m_axi_arid_o    (axi.arid),
    .m_axi_araddr_o  (axi.araddr),
    .m_axi_arlen_o   (axi.arlen),
    .m_axi_arsize_o  (axi.arsize),
    .m_axi_arburst_o (axi.arburst),
    .m_axi_rvalid_i  (axi.rvalid),
    .m_axi_rready_o  (axi.rready),
    .m_axi_rid_i     (axi.rid),
    .m_axi_rdata_i   (axi.rdata),
    .m_axi_rresp_i   (axi.rresp),
    .m_axi_rlast_i   (axi.rlast),
    .irq_o           (ctl.irq)
  );

  // Clock
  // Corrupt the decompressor's CRC-32 on request to reach the verify compare
  initial ctl.crc_corrupt = 1'b0;
  always @(ctl.crc_corrupt) begin
    if (ctl.crc_corrupt) force u_dut.u_inflate.crc32 = 32'h0bad_f00d;
    else release u_dut.u_inflate.crc32;
  end

  initial clk = 1'b0;
  always #(ClockPeriodPs / 2) clk = ~clk;

  // Cycle count and the edges since rst_ni was last released
  initial ctl.cycle = 0;
  always @(posedge clk) begin
    ctl.cycle <= ctl.cycle + 1;
    if (!ctl.rst_ni) high_edges <= 0;
    else if (high_edges < 3) high_edges <= high_edges + 1;
  end

  // Nothing is offered or accepted before the internal reset ends
  // The check skips time 0. With random initial values clk can start at 1, and its initial
  // block then gives a falling edge at time 0, before rst_ni has been asserted.
  always @(negedge clk) begin
    if ($time != 0) begin
      if (!ctl.rst_ni || high_edges < 2) begin
        if ({axi.awvalid, axi.wvalid, axi.arvalid, axi.rready, axi.bready} != 0) begin
          abz_error($sformatf("AXI manager valid or ready high in reset (cycle %0d)", ctl.cycle));
        end
        if ({axil.awready, axil.wready, axil.bvalid, axil.arready, axil.rvalid} != 0) begin
          abz_error($sformatf("AXI-Lite ready or valid high in reset (cycle %0d)", ctl.cycle));
        end
        if (ctl.irq != 0) abz_error($sformatf("irq_o 0x%02h in reset (cycle %0d)", ctl.irq, ctl.cycle));
      end else if (high_edges == 2 && {axil.awready, axil.wready, axil.arready} != 0) begin
        abz_error("AXI-Lite ready high in the first cycle after reset");
      end
    end
  end

  // Watchdog
  initial begin
    max_cycles = 3_000_000;
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    wait (ctl.cycle >= max_cycles);
    $display("TEST FAILED: watchdog, %0d cycles without the test ending", max_cycles);
    $fatal(1, "watchdog");
  end

  // Test
  initial begin
    string name;
    longint unsigned seed;
    abz_env env;
    abz_test test;
    // Give rst_ni a falling edge so that flops with random initial state see it
    ctl.rst_ni = 1'b1;
    ctl.test_mode = 1'b0;
    #(ClockPeriodPs / 10);
    ctl.rst_ni = 1'b0;
    seed = 1;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    void'($value$plusargs("SEED=%d", seed));
    test = abz_make_test(name);
    if (test == null) begin
      $display("TEST FAILED: no test named '%s'", name);
      $fatal(1, "unknown test");
    end
    $display("tb_top: test %s, seed %0d", name, seed);
    env = new(axi, axil, ctl, seed);
    test.attach(env);
    test.configure();
    env.start();

    // Power-on reset, released at a random phase
    repeat (3 + seed % 4) @(posedge clk);
    env.off_edge_delay();
    ctl.rst_ni = 1'b1;
    test.run();
    test.finish();
  end

endmodule
