// AXI4 manager port bundle

interface abz_axi_if (
  input logic clk_i,
  input logic rst_ni
);
  import abz_pkg::*;

  // Write address
  logic                awvalid;
  logic                awready;
  logic [AxiIdW-1:0]   awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [AxiLenW-1:0]  awlen;
  logic [2:0]          awsize;
  logic [1:0]          awburst;

  // Write data
  logic                wvalid;
  logic                wready;
  logic [AxiDataW-1:0] wdata;
  logic [AxiStrbW-1:0] wstrb;
  logic                wlast;

  // Write response
  logic                bvalid;
  logic                bready;
  logic [AxiIdW-1:0]   bid;
  logic [1:0]          bresp;

  // Read address
  logic                arvalid;
  logic                arready;
  logic [AxiIdW-1:0]   arid;
  logic [AxiAddrW-1:0] araddr;
  logic [AxiLenW-1:0]  arlen;
  logic [2:0]          arsize;
  logic [1:0]          arburst;

  // Read data
  logic                rvalid;
  logic                rready;
  logic [AxiIdW-1:0]   rid;
  logic [AxiDataW-1:0] rdata;
  logic [1:0]          rresp;
  logic                rlast;

  // Hold rules, manager side
  property p_hold(logic valid, logic ready, logic [511:0] payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(payload);
  endproperty

  a_aw_hold : assert property (p_hold(awvalid, awready, 512'({awid, awaddr, awlen, awsize, awburst})))
  else $error("AXI: AW payload or valid changed before AWREADY");
  a_w_hold : assert property (p_hold(wvalid, wready, 512'({wdata, wstrb, wlast})))
  else $error("AXI: W payload or valid changed before WREADY");
  a_ar_hold : assert property (p_hold(arvalid, arready, 512'({arid, araddr, arlen, arsize, arburst})))
  else $error("AXI: AR payload or valid changed before ARREADY");

  // Hold rules, memory side
  a_r_hold : assert property (p_hold(rvalid, rready, 512'({rid, rdata, rresp, rlast})))
  else $error("AXI: memory model dropped an R beat before RREADY");
  a_b_hold : assert property (p_hold(bvalid, bready, 512'({bid, bresp})))
  else $error("AXI: memory model dropped a B response before BREADY");

  // Known values
  a_aw_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(awvalid) && (!awvalid || !$isunknown({awid, awaddr, awlen, awsize, awburst})))
  else $error("AXI: AW channel carries X");
  a_w_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(wvalid) && (!wvalid || !$isunknown({wstrb, wlast})))
  else $error("AXI: W channel carries X");
  a_ar_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(arvalid) && (!arvalid || !$isunknown({arid, araddr, arlen, arsize, arburst})))
  else $error("AXI: AR channel carries X");
  a_ready_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({rready, bready}))
  else $error("AXI: RREADY or BREADY is X");

endinterface
