// Reset synchronizer

module abz_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic test_mode_i,
    output logic rst_no
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  logic [1:0] sync_q;

  // Assert at once, release two clock edges after rst_ni rises
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  // Bypass for scan so the tester controls reset directly
  assign rst_no = test_mode_i ? rst_ni : sync_q[1];

  `ABZ_ASSERT_ALWAYS(ResetFollowsInput_A, !rst_ni |-> !rst_no)

endmodule
