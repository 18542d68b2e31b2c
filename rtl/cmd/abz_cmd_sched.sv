// Weighted round-robin queue scheduler

module abz_cmd_sched
  import abz_pkg::*;
  import abz_cmd_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic [NumQueues-1:0]              req_i,
    input  logic [NumQueues-1:0][WeightW-1:0] weight_i,
    input  logic                              take_i,
    output logic                              gnt_valid_o,
    output qid_t                              gnt_idx_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  logic                 turn_valid_q;
  qid_t                 turn_q;
  logic [  WeightW-1:0] count_q;

  logic [  WeightW-1:0] turn_weight;
  logic                 stay;
  logic [NumQueues-1:0] arb_gnt;
  qid_t                 arb_idx;

  // Weight 0 acts as 1
  assign turn_weight = (weight_i[turn_q] == '0) ? WeightW'(1) : weight_i[turn_q];
  assign stay        = turn_valid_q && req_i[turn_q] && (count_q < turn_weight);

  // Next queue after the current turn
  abz_rr_arb #(
      .N(NumQueues)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .advance_i(take_i && !stay),
      .gnt_o    (arb_gnt),
      .gnt_idx_o(arb_idx)
  );

  assign gnt_valid_o = (req_i != '0);
  assign gnt_idx_o   = stay ? turn_q : arb_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_valid_q <= 1'b0;
      turn_q       <= '0;
      count_q      <= '0;
    end else if (take_i) begin
      if (stay) begin
        count_q <= count_q + 1'b1;
      end else begin
        turn_valid_q <= 1'b1;
        turn_q       <= arb_idx;
        count_q      <= WeightW'(1);
      end
    end
  end

  `ABZ_ASSERT(TakeNeedsGrant_A, take_i |-> gnt_valid_o)
  `ABZ_ASSERT(GrantRequested_A, gnt_valid_o |-> req_i[gnt_idx_o])
  `ABZ_ASSERT(ArbAgrees_A, gnt_valid_o && !stay |-> arb_gnt[arb_idx])

endmodule
