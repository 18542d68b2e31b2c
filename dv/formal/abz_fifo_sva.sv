// FIFO checks

module abz_fifo_sva #(
    parameter  int unsigned Depth  = 4,
    parameter  int unsigned DataW  = 8,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              in_valid_i,
    input logic              in_ready_o,
    input logic [ DataW-1:0] in_data_i,
    input logic              out_valid_o,
    input logic              out_ready_i,
    input logic [ DataW-1:0] out_data_o,
    input logic [CountW-1:0] count_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  logic              pick_q;
  logic [CountW-1:0] model_count;
  logic              armed;
  logic [CountW-1:0] ahead;
  logic              tracked_pop;
  logic [ DataW-1:0] tracked_data;

  // Pick a random pushed word to follow
  always_ff @(posedge clk_i) begin
    pick_q <= ($urandom_range(0, 3) == 0);
  end

  abz_track_word #(
      .DataW (DataW),
      .CountW(CountW)
  ) u_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (in_valid_i && in_ready_o),
      .pop_i         (out_valid_o && out_ready_i),
      .in_data_i     (in_data_i),
      .pick_i        (pick_q),
      .count_o       (model_count),
      .armed_o       (armed),
      .ahead_o       (ahead),
      .tracked_pop_o (tracked_pop),
      .tracked_data_o(tracked_data)
  );

  `ABZ_ASSERT(FifoCountModel_A, count_o == model_count)
  `ABZ_ASSERT(FifoCountMax_A, count_o <= CountW'(Depth))
  `ABZ_ASSERT(FifoReadyFull_A, in_ready_o == (count_o != CountW'(Depth)))
  `ABZ_ASSERT(FifoValidEmpty_A, out_valid_o == (count_o != '0))
  `ABZ_ASSERT(FifoTrackedInside_A, armed |-> ahead < model_count)
  `ABZ_ASSERT(FifoTrackedOrder_A, tracked_pop |-> out_data_o == tracked_data)

endmodule
