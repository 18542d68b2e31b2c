// Merge replay and length limit of one alphabet

module abz_huff_replay
  import abz_pkg::*;
  import abz_huff_tree_pkg::*;
#(
    parameter int unsigned Limit = MaxCodeBits
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  start_i,
    input  build_state_e                          state_i,
    input  build_state_e                          next_state_i,
    input  logic                                  merge_single_i,
    input  logic         [ RankW-1:0]             step_i,
    input  logic         [       1:0][       1:0] kind_pair_i,
    input  logic         [   RankW:0]             used_i,
    output logic         [MaxDepth:0][CountW-1:0] bl_count_o,
    output logic                                  limit_done_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned KraftW = CountW + Limit + 1;

  // Replay
  logic [DepthW-1:0]             depth_q;
  logic [DepthW-1:0]             depth_d;
  logic [   RankW:0]             at_depth_q;
  logic [   RankW:0]             at_depth_d;
  logic [   RankW:0]             below_q;
  logic [   RankW:0]             below_d;
  // Keep the depth counts in flops, because the replay, limit and Kraft steps read them all at once
  logic [MaxDepth:0][CountW-1:0] bl_count_q;
  logic [MaxDepth:0][CountW-1:0] bl_count_d;

  logic [DepthW-1:0]             depth;
  logic [   RankW:0]             at_depth;
  logic [   RankW:0]             below;

  // Limit
  logic                          limit_apply_q;
  logic [   Limit:1][CountW-1:0] limit_delta;
  logic [   Limit:1][CountW-1:0] limit_delta_q;
  logic [CountW-1:0]             limit_sub;
  logic [CountW-1:0]             limit_sub_q;
  logic [CountW-1:0]             limit_moved;
  logic [DepthW-1:0]             limit_split;
  logic [DepthW-1:0]             limit_steps;
  logic [       1:0]             limit_tail;
  logic [KraftW-1:0]             kraft_lo_q;
  logic [KraftW-1:0]             kraft_lo_d;
  logic [KraftW-1:0]             kraft_hi_d;
  logic [KraftW-1:0]             kraft_hi_q;
  logic [KraftW-1:0]             excess_q;
  logic [KraftW-1:0]             excess_d;

  // Plan the limit move for this cycle
  // Each split of the deepest short leaf leaves two leaves one level down, which are the next
  // to split, so a chain of splits down to Limit - 1 is taken in one cycle.
  always_comb begin
    limit_moved = (excess_q < KraftW'(bl_count_q[Limit-1])) ? CountW'(excess_q)
                                                            : bl_count_q[Limit-1];
    limit_split = DepthW'(1);
    for (int d = 1; d < Limit - 1; d++) begin
      if (bl_count_q[d] != '0) begin
        limit_split = DepthW'(d);
      end
    end
    limit_steps = DepthW'(Limit - 1) - limit_split;
    if (excess_q < KraftW'(limit_steps)) begin
      limit_steps = DepthW'(excess_q);
    end
    limit_tail = (excess_q - KraftW'(limit_steps) > KraftW'(2)) ? 2'd2
                                                                : 2'(excess_q - KraftW'(limit_steps));
  end

  // Turn the move into one signed step per depth
  always_comb begin
    limit_delta = '0;
    if (bl_count_q[Limit-1] != '0) begin
      limit_delta[Limit-1] = -limit_moved;
      limit_delta[Limit]   = limit_moved;
      limit_sub            = limit_moved;
    end else begin
      // Split the deepest short leaf and the leaves this makes, down to Limit - 1
      for (int d = 1; d < Limit; d++) begin
        if (DepthW'(d) == limit_split) begin
          limit_delta[d] = '1;
        end else if (DepthW'(d) == limit_split + limit_steps) begin
          limit_delta[d] = CountW'(2);
        end else if (DepthW'(d) > limit_split && DepthW'(d) < limit_split + limit_steps) begin
          limit_delta[d] = CountW'(1);
        end
      end
      limit_delta[Limit] = -CountW'(limit_steps);
      limit_sub          = CountW'(limit_steps);

      // Move the two new leaves at Limit - 1 on in the same step
      if (limit_split + limit_steps == DepthW'(Limit - 1)) begin
        limit_delta[Limit-1] = limit_delta[Limit-1] - CountW'(limit_tail);
        limit_delta[Limit]   = limit_delta[Limit] + CountW'(limit_tail);
        limit_sub            = limit_sub + CountW'(limit_tail);
      end
    end
  end

  // Plan a move in one cycle and apply it in the next
  // The search for the deepest short leaf and the count updates do not fit one cycle together.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_apply_q <= 1'b0;
    end else if (start_i) begin
      limit_apply_q <= 1'b0;
    end else begin
      limit_apply_q <= (state_i == BuildLimit) && !limit_apply_q && (excess_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_i == BuildLimit && !limit_apply_q) begin
      limit_delta_q <= limit_delta;
      limit_sub_q   <= limit_sub;
    end
  end

  // Replay two steps a cycle from the root
  always_comb begin
    depth      = depth_q;
    at_depth   = at_depth_q;
    below      = below_q;
    bl_count_d = bl_count_q;
    excess_d   = excess_q;
    if (state_i == BuildReplay) begin
      for (int i = 0; i < 2; i++) begin
        if (i == 0 || step_i != '0) begin
          bl_count_d[depth+1] = bl_count_d[depth+1] + CountW'(kind_pair_i[i]);
          below               = below + (RankW + 1)'(2'd2 - kind_pair_i[i]);
          at_depth            = at_depth - 1'b1;
          if (at_depth == '0) begin
            depth    = depth + 1'b1;
            at_depth = below;
            below    = '0;
          end
        end
      end
    end else if (state_i == BuildMerge) begin
      if (merge_single_i) begin
        bl_count_d[1] = CountW'(1);
      end
    end else if (state_i == BuildClamp) begin
      for (int d = Limit + 1; d <= MaxDepth; d++) begin
        bl_count_d[Limit] = bl_count_d[Limit] + bl_count_q[d];
        bl_count_d[d]     = '0;
      end
    end else if (state_i == BuildLimit && limit_apply_q) begin
      for (int d = 1; d <= Limit; d++) begin
        bl_count_d[d] = bl_count_q[d] + limit_delta_q[d];
      end
      excess_d = excess_q - KraftW'(limit_sub_q);
    end else if (state_i == BuildExcess) begin
      excess_d = kraft_lo_q + kraft_hi_q - (KraftW'(1) << Limit);
    end
    depth_d    = depth;
    at_depth_d = at_depth;
    below_d    = below;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_q    <= '0;
      at_depth_q <= '0;
      below_q    <= '0;
      bl_count_q <= '0;
      kraft_lo_q <= '0;
      kraft_hi_q <= '0;
      excess_q   <= '0;
    end else if (start_i) begin
      bl_count_q <= '0;
    end else begin
      bl_count_q <= bl_count_d;
      excess_q   <= excess_d;
      depth_q    <= depth_d;
      at_depth_q <= at_depth_d;
      below_q    <= below_d;

      // Leave the merge with the root at depth 0
      if (state_i == BuildMerge && next_state_i == BuildReplay) begin
        depth_q    <= '0;
        at_depth_q <= (RankW + 1)'(1);
        below_q    <= '0;
      end

      if (state_i == BuildKraft) begin
        kraft_lo_q <= kraft_lo_d;
        kraft_hi_q <= kraft_hi_d;
      end
    end
  end

  // Sum the Kraft terms in two halves
  always_comb begin
    kraft_lo_d = '0;
    kraft_hi_d = '0;
    for (int d = 1; d <= Limit; d++) begin
      if (d <= Limit / 2) begin
        kraft_lo_d = kraft_lo_d + (KraftW'(bl_count_q[d]) << (Limit - d));
      end else begin
        kraft_hi_d = kraft_hi_d + (KraftW'(bl_count_q[d]) << (Limit - d));
      end
    end
  end

  assign bl_count_o   = bl_count_q;
  assign limit_done_o = !limit_apply_q && excess_q == '0;

  // Invariants
  `ABZ_ASSERT(ReplayDepth_A, state_i == BuildReplay |-> depth_q < DepthW'(MaxDepth - 1))

  // Check the limited counts keep the Kraft sum at exactly one
  logic [KraftW-1:0] kraft_done;
  logic              deep_done;
  always_comb begin
    kraft_done = '0;
    deep_done  = 1'b0;
    for (int d = 1; d <= MaxDepth; d++) begin
      if (d <= Limit) begin
        kraft_done = kraft_done + (KraftW'(bl_count_q[d]) << (Limit - d));
      end else if (bl_count_q[d] != '0) begin
        deep_done = 1'b1;
      end
    end
  end

  `ABZ_ASSERT(KraftExact_A,
              state_i == BuildDone && used_i > 1 |-> kraft_done == (KraftW'(1) << Limit))
  `ABZ_ASSERT(LengthLimit_A, state_i == BuildDone |-> !deep_done)
  `ABZ_COVER(LimitSplit_C, state_i == BuildLimit && excess_q != '0 && bl_count_q[Limit-1] == '0)
  `ABZ_COVER(LimitMove_C, state_i == BuildLimit && excess_q != '0 && bl_count_q[Limit-1] != '0)

endmodule
