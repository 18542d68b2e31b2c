// Skid buffer checks

module abz_skid_sva #(
    parameter int unsigned DataW = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic             in_ready_o,
    input logic [DataW-1:0] in_data_i,
    input logic             out_valid_o,
    input logic             out_ready_i,
    input logic [DataW-1:0] out_data_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned CountW = 2;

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

  `ABZ_ASSERT(SkidCountMax_A, model_count <= 2'd2)
  `ABZ_ASSERT(SkidValidEmpty_A, out_valid_o == (model_count != '0))
  `ABZ_ASSERT(SkidReadyUnlessFull_A, (model_count != 2'd2) |-> in_ready_o)
  `ABZ_ASSERT(SkidTrackedInside_A, armed |-> ahead < model_count)
  `ABZ_ASSERT(SkidTrackedOrder_A, tracked_pop |-> out_data_o == tracked_data)
  `ABZ_ASSERT(SkidOutHold_A, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))

endmodule
