// Testbench environment

class abz_env;
  virtual abz_axi_if    axi_vif;
  virtual abz_axil_if   axil_vif;
  virtual abz_tb_ctl_if ctl;
  longint unsigned      seed;
  abz_rng               rng;
  abz_mem_model         mem;
  abz_axil_agent        axil;
  abz_scoreboard        sb;
  abz_host              host;
  string                corpus_dir = "build/corpus";

  function new(virtual abz_axi_if axi_vif, virtual abz_axil_if axil_vif,
               virtual abz_tb_ctl_if ctl, longint unsigned seed);
    this.axi_vif = axi_vif;
    this.axil_vif = axil_vif;
    this.ctl = ctl;
    this.seed = seed;
    rng = new(seed);
    mem = new(axi_vif, ctl, seed);
    axil = new(axil_vif, ctl, seed);
    sb = new(mem);
    host = new(mem, axil, sb, ctl, seed);
    if (!$value$plusargs("CORPUS=%s", corpus_dir)) void'($value$plusargs("corpus=%s", corpus_dir));
  endfunction

  task start();
    axil.idle();
    fork
      mem.run();
    join_none
  endtask

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(negedge ctl.clk_i);
  endtask

  // Random point inside a clock period, away from both edges
  task off_edge_delay();
    int unsigned offset;
    offset = rng.range(100, ClockPeriodPs / 2 - 100);
    if (rng.chance(50)) offset += ClockPeriodPs / 2;
    #(offset * 1ps);
  endtask

  // Assert rst_ni at a random phase, hold it, release it at a random phase.
  // The memory model drops its traffic only when it is reset with the engine.
  task reset_dut(bit with_mem, int unsigned hold_cycles = 4);
    @(posedge ctl.clk_i);
    off_edge_delay();
    ctl.rst_ni = 0;
    axil.idle();
    if (with_mem) mem.reset();
    abz_info($sformatf("env: rst_ni asserted%s", abz_pick(with_mem, " with the memory model", ", engine alone")));
    repeat (hold_cycles) @(posedge ctl.clk_i);
    off_edge_delay();
    ctl.rst_ni = 1;
    abz_info("env: rst_ni released");
  endtask

  // Wait for the edge that ends the internal reset
  task wait_reset_release();
    while (!ctl.rst_ni) @(posedge ctl.clk_i);
    @(posedge ctl.clk_i);
    @(posedge ctl.clk_i);
  endtask

  // Register read and doorbell raised together in the first cycle after reset
  task first_cycle_access();
    bit [31:0] id_value;
    bit [31:0] value;
    wait_reset_release();
    fork
      axil.read(RegId, id_value);
      axil.write(qreg(0, QSqTail), 1);
    join
    if (id_value != IdValue) abz_error($sformatf("ID read in the first cycle after reset: 0x%08h", id_value));
    else abz_info("env: ID read and doorbell in the first cycle after reset");
    axil.read(qreg(0, QSqTail), value);
    if (value != 0) abz_error($sformatf("doorbell of a disabled queue changed Q_SQ_TAIL to %0d", value));
    axil.read(RegStatus, value);
    if (value[StatusQuiescent] != 1 || value[StatusAxiIdle] != 1) begin
      abz_error($sformatf("STATUS 0x%08h after reset, expected QUIESCENT and AXI_IDLE", value));
    end
    axil.read(RegCap, value);
    if (value != CapValue) abz_error($sformatf("CAP 0x%08h, expected 0x%08h", value, CapValue));
  endtask

  // Clear the engine enable and wait for QUIESCENT
  task quiesce(int unsigned limit = 200000);
    bit [31:0] value;
    int unsigned waited;
    axil.write(RegCtrl, 0);
    waited = 0;
    do begin
      axil.read(RegStatus, value);
      waited += 10;
      if (waited > limit) abz_fatal("STATUS.QUIESCENT never read 1");
    end while (!value[StatusQuiescent]);
    if (!value[StatusAxiIdle]) abz_error("QUIESCENT with AXI_IDLE clear");
    if (!mem.idle()) abz_error("QUIESCENT while the memory model holds traffic");
    abz_info("env: engine quiescent");
  endtask
endclass
