// Round-robin arbiter checks

module abz_rr_arb_sva #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [   N-1:0] req_i,
    input logic            advance_i,
    input logic [   N-1:0] gnt_o,
    input logic [IdxW-1:0] gnt_idx_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  // Check the grant vector
  `ABZ_ASSERT(ArbOneHot_A, $onehot0(gnt_o))
  `ABZ_ASSERT(ArbGrantRequested_A, (gnt_o & ~req_i) == '0)
  `ABZ_ASSERT(ArbGrantAny_A, (req_i != '0) |-> (gnt_o != '0))
  `ABZ_ASSERT(ArbIndexMatches_A, (gnt_o != '0) |-> gnt_o[gnt_idx_o])

  localparam int unsigned WaitW = $clog2(N + 1);

  logic [N-1:0][WaitW-1:0] wait_q;

  // Count grants taken by others while a request waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!req_i[i] || (gnt_o[i] && advance_i)) begin
          wait_q[i] <= '0;
        end else if (advance_i) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
    end
  end

  // Check that a held request is served within N advances
  for (genvar i = 0; i < N; i++) begin : g_req
    `ABZ_ASSERT(ArbWaitBound_A, wait_q[i] < WaitW'(N))
    `ABZ_ASSERT(
        ArbNoStarve_A,
        (req_i[i] && advance_i && !gnt_o[i]) [* N - 1] ##1 (req_i[i] && advance_i) |-> gnt_o[i])
  end

endmodule
