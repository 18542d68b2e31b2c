// Round-robin arbiter

module abz_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    input  logic            advance_i,
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] gnt_idx_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  logic [IdxW-1:0] prio_q;

  // Pick the first request at or after the priority pointer
  always_comb begin
    gnt_o     = '0;
    gnt_idx_o = '0;
    for (int unsigned offset = N; offset > 0; offset--) begin
      int unsigned candidate;
      candidate = int'(prio_q) + offset - 1;
      if (candidate >= N) begin
        candidate -= N;
      end
      if (req_i[candidate]) begin
        gnt_o            = '0;
        gnt_o[candidate] = 1'b1;
        gnt_idx_o        = IdxW'(candidate);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_q <= '0;
    end else if (advance_i && (req_i != '0)) begin
      prio_q <= (gnt_idx_o == IdxW'(N - 1)) ? '0 : gnt_idx_o + 1'b1;
    end
  end

  `ABZ_ASSERT(GrantOneHot_A, $onehot0(gnt_o))
  `ABZ_ASSERT(GrantOnlyRequested_A, (gnt_o & ~req_i) == '0)
  `ABZ_ASSERT(GrantWhenRequested_A, (req_i != '0) |-> (gnt_o != '0))

endmodule
