// Testbench control bundle

interface abz_tb_ctl_if (
  input logic clk_i
);
  import abz_pkg::*;

  logic                 rst_ni;
  logic                 test_mode;
  logic [NumQueues-1:0] irq;
  longint unsigned      cycle;
  logic                 crc_corrupt;

endinterface
