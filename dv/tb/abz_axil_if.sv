// AXI4-Lite register port bundle

interface abz_axil_if (
  input logic clk_i,
  input logic rst_ni
);
  import abz_pkg::*;

  logic                 awvalid;
  logic                 awready;
  logic [AxilAddrW-1:0] awaddr;
  logic                 wvalid;
  logic                 wready;
  logic [AxilDataW-1:0] wdata;
  logic [3:0]           wstrb;
  logic                 bvalid;
  logic                 bready;
  logic [1:0]           bresp;
  logic                 arvalid;
  logic                 arready;
  logic [AxilAddrW-1:0] araddr;
  logic                 rvalid;
  logic                 rready;
  logic [AxilDataW-1:0] rdata;
  logic [1:0]           rresp;

  // Hold rules, subordinate side
  a_b_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    bvalid && !bready |=> bvalid && $stable(bresp))
  else $error("AXI-Lite: B response changed before BREADY");
  a_r_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rvalid && !rready |=> rvalid && $stable({rdata, rresp}))
  else $error("AXI-Lite: R data changed before RREADY");

  // Known values
  a_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({awready, wready, bvalid, arready, rvalid}) &&
    (!bvalid || !$isunknown(bresp)) && (!rvalid || !$isunknown({rdata, rresp})))
  else $error("AXI-Lite: subordinate output is X");

endinterface
