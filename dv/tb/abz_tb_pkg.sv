// Top-level testbench classes

package abz_tb_pkg;
  import abz_pkg::*;

  localparam int unsigned ClockPeriodPs = 3000;

  typedef class abz_scoreboard;
  typedef class abz_stream;

  // Widths in class code are not hardware, and int, longint and packed fields mix freely
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  `include "abz_regs.svh"
  `include "abz_tb_util.svh"
  `include "abz_mem_model.svh"
  `include "abz_axil_agent.svh"
  `include "abz_job.svh"
  `include "abz_scoreboard.svh"
  `include "abz_host.svh"
  `include "abz_stream.svh"
  `include "abz_env.svh"
  `include "abz_test_base.svh"
  `include "abz_tests.svh"
  `include "abz_tests_verify.svh"
  `include "abz_fib_data.svh"
  `include "abz_tests_corner.svh"
  `include "abz_tests_fuzz.svh"
  `include "abz_tests_review.svh"
  `include "abz_tests_dict.svh"
  `include "abz_tests_stream.svh"
  `include "abz_tests_deep.svh"
  `include "abz_tests_restart.svh"
  `include "abz_tests_inflate.svh"
  `include "abz_tests_perf.svh"
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */
endpackage
