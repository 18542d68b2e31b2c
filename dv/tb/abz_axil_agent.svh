// AXI4-Lite register agent

class abz_axil_agent;
  virtual abz_axil_if vif;
  virtual abz_tb_ctl_if ctl;
  abz_rng rng;
  semaphore write_lock;
  semaphore read_lock;
  int unsigned max_delay = 0;
  int unsigned timeout = 20000;
  longint unsigned last_write_cycle;

  function new(virtual abz_axil_if vif, virtual abz_tb_ctl_if ctl, longint unsigned seed);
    this.vif = vif;
    this.ctl = ctl;
    rng = new(seed ^ 64'h61786c);
    write_lock = new(1);
    read_lock = new(1);
  endfunction

  function void idle();
    vif.awvalid = 0;
    vif.wvalid = 0;
    vif.bready = 0;
    vif.arvalid = 0;
    vif.rready = 0;
    vif.awaddr = 0;
    vif.wdata = 0;
    vif.wstrb = 0;
    vif.araddr = 0;
  endfunction

  // Wait out the random gap before a request
  task gap();
    int unsigned cycles;
    cycles = rng.range(0, max_delay);
    repeat (cycles) @(negedge vif.clk_i);
  endtask

  task write(bit [AxilAddrW-1:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf,
             bit [1:0] expect_resp = RespOkay);
    bit aw_done;
    bit w_done;
    bit b_done;
    int unsigned waited;
    write_lock.get(1);
    @(negedge vif.clk_i);
    gap();
    vif.awvalid = 1;
    vif.awaddr = addr;
    vif.wvalid = 1;
    vif.wdata = data;
    vif.wstrb = strb;
    vif.bready = 1;
    aw_done = 0;
    w_done = 0;
    b_done = 0;
    waited = 0;
    while (!b_done) begin
      @(posedge vif.clk_i);
      if (vif.rst_ni) begin
        if (vif.awvalid && vif.awready) begin
          aw_done = 1;
          last_write_cycle = ctl.cycle;
        end
        if (vif.wvalid && vif.wready) w_done = 1;
        if (vif.bvalid && vif.bready) begin
          b_done = 1;
          if (!(aw_done && w_done)) abz_error($sformatf("AXI-Lite B before AW and W at 0x%03h", addr));
          if (vif.bresp != expect_resp) begin
            abz_error($sformatf("AXI-Lite write 0x%03h: response %0d, expected %0d", addr,
                                vif.bresp, expect_resp));
          end
        end
      end
      @(negedge vif.clk_i);
      if (aw_done) vif.awvalid = 0;
      if (w_done) vif.wvalid = 0;
      if (++waited > timeout) abz_fatal($sformatf("AXI-Lite write to 0x%03h never completed", addr));
    end
    vif.bready = 0;
    write_lock.put(1);
  endtask

  task read(bit [AxilAddrW-1:0] addr, output bit [31:0] data, input bit [1:0] expect_resp = RespOkay);
    bit ar_done;
    bit r_done;
    int unsigned waited;
    read_lock.get(1);
    @(negedge vif.clk_i);
    gap();
    vif.arvalid = 1;
    vif.araddr = addr;
    vif.rready = 1;
    ar_done = 0;
    r_done = 0;
    waited = 0;
    data = 0;
    while (!r_done) begin
      @(posedge vif.clk_i);
      if (vif.rst_ni) begin
        if (vif.arvalid && vif.arready) ar_done = 1;
        if (vif.rvalid && vif.rready) begin
          r_done = 1;
          data = vif.rdata;
          if (!ar_done) abz_error($sformatf("AXI-Lite R before AR at 0x%03h", addr));
          if (vif.rresp != expect_resp) begin
            abz_error($sformatf("AXI-Lite read 0x%03h: response %0d, expected %0d", addr,
                                vif.rresp, expect_resp));
          end
        end
      end
      @(negedge vif.clk_i);
      if (ar_done) vif.arvalid = 0;
      if (++waited > timeout) abz_fatal($sformatf("AXI-Lite read of 0x%03h never completed", addr));
    end
    vif.rready = 0;
    read_lock.put(1);
  endtask
endclass
