// Register offsets

localparam bit [AxilAddrW-1:0] RegId = 12'h000;
localparam bit [AxilAddrW-1:0] RegCap = 12'h004;
localparam bit [AxilAddrW-1:0] RegCtrl = 12'h008;
localparam bit [AxilAddrW-1:0] RegStatus = 12'h00c;
localparam bit [AxilAddrW-1:0] RegIrq = 12'h010;
localparam bit [AxilAddrW-1:0] RegEccInject = 12'h020;
localparam bit [AxilAddrW-1:0] RegEccCount = 12'h040;

localparam bit [AxilAddrW-1:0] QueueBase = 12'h100;
localparam bit [AxilAddrW-1:0] QueueStride = 12'h080;

localparam bit [AxilAddrW-1:0] QCtrl = 12'h00;
localparam bit [AxilAddrW-1:0] QStatus = 12'h04;
localparam bit [AxilAddrW-1:0] QSqBaseLo = 12'h08;
localparam bit [AxilAddrW-1:0] QSqBaseHi = 12'h0c;
localparam bit [AxilAddrW-1:0] QCqBaseLo = 12'h10;
localparam bit [AxilAddrW-1:0] QCqBaseHi = 12'h14;
localparam bit [AxilAddrW-1:0] QSqSize = 12'h18;
localparam bit [AxilAddrW-1:0] QCqSize = 12'h1c;
localparam bit [AxilAddrW-1:0] QWeight = 12'h20;
localparam bit [AxilAddrW-1:0] QCoalCount = 12'h24;
localparam bit [AxilAddrW-1:0] QCoalTime = 12'h28;
localparam bit [AxilAddrW-1:0] QSqTail = 12'h30;
localparam bit [AxilAddrW-1:0] QCqHead = 12'h34;
localparam bit [AxilAddrW-1:0] QSqHead = 12'h38;
localparam bit [AxilAddrW-1:0] QCqTail = 12'h3c;
localparam bit [AxilAddrW-1:0] QIntStatus = 12'h40;
localparam bit [AxilAddrW-1:0] QIntMask = 12'h44;
localparam bit [AxilAddrW-1:0] QErrCause = 12'h48;
localparam bit [AxilAddrW-1:0] QErrInfo = 12'h4c;
localparam bit [AxilAddrW-1:0] QErrClear = 12'h50;
localparam bit [AxilAddrW-1:0] QDiscard = 12'h54;

localparam bit [31:0] IdValue = 32'h4142_5a01;
localparam bit [31:0] CapValue = 32'h0610_1008;

// Status bits
localparam int unsigned StatusQuiescent = 0;
localparam int unsigned StatusAxiIdle = 1;
localparam int unsigned QStatusEnabled = 0;
localparam int unsigned QStatusBusy = 1;
localparam int unsigned QStatusError = 2;
localparam int unsigned IntCq = 0;
localparam int unsigned IntErr = 1;

function automatic bit [AxilAddrW-1:0] qreg(int unsigned q, bit [AxilAddrW-1:0] offset);
  return QueueBase + QueueStride * q + offset;
endfunction
