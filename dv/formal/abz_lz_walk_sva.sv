// Deep walk checks

module abz_lz_walk_sva
  import abz_pkg::*;
  import abz_lz_match_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  adv_i,
    input logic                  write_i,
    input logic                  walking_q,
    input logic                  deep_q,
    input logic                  step_q,
    input logic [WalkDepthW-1:0] step_num_q,
    input logic [WalkDepthW-1:0] depth_q,
    input logic [     LinkW-1:0] room_q,
    input logic                  read_valid_q,
    input logic [MatchDistW-1:0] distance_q,
    input lane_len_t             result_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  logic                  compare;
  logic [WalkDepthW-1:0] walk_cycles_q;
  logic [WalkDepthW-1:0] compares_q;

  assign compare = deep_q && step_q && read_valid_q;

  // Count the walk cycles and compares of the group in the compare stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_cycles_q <= '0;
      compares_q    <= '0;
    end else if (adv_i) begin
      walk_cycles_q <= '0;
      compares_q    <= '0;
    end else begin
      walk_cycles_q <= walk_cycles_q + WalkDepthW'(walking_q);
      compares_q    <= compares_q + WalkDepthW'(compare);
    end
  end

  `ABZ_ASSERT(WalkOnDeep_A, walking_q |-> deep_q)
  `ABZ_ASSERT(WalkStepInDepth_A,
              walking_q |-> step_num_q >= WalkDepthW'(1) && step_num_q <= depth_q)
  `ABZ_ASSERT(WalkCyclesInDepth_A, deep_q |-> walk_cycles_q + WalkDepthW'(walking_q) <= depth_q)
  `ABZ_ASSERT(WalkComparesInDepth_A, deep_q |-> compares_q + WalkDepthW'(compare) <= depth_q)
  `ABZ_ASSERT(WalkRoomBound_A, deep_q |-> room_q <= LinkW'(DeepMaxDist))
  `ABZ_ASSERT(WalkStepInRoom_A,
              walking_q |-> distance_q != '0 && distance_q <= MatchDistW'(room_q))
  `ABZ_ASSERT(WalkCompareDistance_A,
              compare |-> distance_q != '0 && distance_q <= MatchDistW'(DeepMaxDist))
  `ABZ_ASSERT(WalkResultDistance_A,
              deep_q && result_o.len != '0 |-> result_o.distance != '0
                  && result_o.distance <= MatchDistW'(DeepMaxDist))
  `ABZ_ASSERT(WalkHold_A, walking_q |-> !adv_i && !write_i)
  `ABZ_ASSERT(WalkKeepsGroup_A,
              walking_q |=> $stable(deep_q) && $stable(depth_q) && $stable(room_q))

endmodule
