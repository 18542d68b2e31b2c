// Length thresholds and first codes of one alphabet

module abz_huff_canon
  import abz_pkg::*;
  import abz_huff_tree_pkg::*;
#(
    parameter int unsigned Limit = MaxCodeBits
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       start_i,
    input  build_state_e                               state_i,
    input  logic         [   RankW:0]                  used_i,
    input  logic         [MaxDepth:0][     CountW-1:0] bl_count_i,
    output logic                                       last_o,
    output logic         [   Limit:1][        RankW:0] thresh_o,
    output logic         [   Limit:1][MaxCodeBits-1:0] first_code_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned SetupLevels = 3;
  localparam int unsigned LenCntW = $clog2(Limit + SetupLevels + 1);

  logic [    LenCntW-1:0]                  setup_len_q;
  logic [        RankW:0]                  setup_placed;
  logic [  MaxCodeBits:0]                  setup_code;
  logic [SetupLevels-1:0][        RankW:0] setup_thresh;
  logic [SetupLevels-1:0][MaxCodeBits-1:0] setup_first;
  logic [        RankW:0]                  placed_q;
  logic [  MaxCodeBits:0]                  code_q;
  // Keep thresholds in flops, because every lookup compares against all of them
  logic [        Limit:1][        RankW:0] thresh_q;
  logic [        Limit:1][MaxCodeBits-1:0] first_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_len_q <= '0;
      placed_q    <= '0;
      code_q      <= '0;
    end else if (start_i) begin
      setup_len_q <= LenCntW'(1);
      placed_q    <= '0;
      code_q      <= '0;
    end else if (state_i == BuildSetup) begin
      setup_len_q <= setup_len_q + LenCntW'(SetupLevels);
      placed_q    <= setup_placed;
      code_q      <= setup_code;
    end
  end

  // Thresholds and first codes
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < SetupLevels; k++) begin
      if (state_i == BuildSetup && int'(setup_len_q) + k <= Limit) begin
        thresh_q[int'(setup_len_q)+k]     <= setup_thresh[k];
        first_code_q[int'(setup_len_q)+k] <= setup_first[k];
      end
    end
  end

  // Walk three lengths a cycle for thresholds and first codes
  always_comb begin
    setup_placed = placed_q;
    setup_code   = code_q;
    for (int k = 0; k < SetupLevels; k++) begin
      logic [CountW-1:0] count;
      count           = (int'(setup_len_q) + k <= Limit) ? bl_count_i[int'(setup_len_q)+k] : '0;
      setup_thresh[k] = used_i - setup_placed - (RankW + 1)'(count);
      setup_first[k]  = setup_code[MaxCodeBits-1:0];
      setup_placed    = setup_placed + (RankW + 1)'(count);
      setup_code      = (setup_code + (MaxCodeBits + 1)'(count)) << 1;
    end
  end

  assign last_o       = setup_len_q + LenCntW'(SetupLevels) > LenCntW'(Limit);
  assign thresh_o     = thresh_q;
  assign first_code_o = first_code_q;

  // Check the thresholds fall with length, as the lookup needs
  logic thresh_falling;
  always_comb begin
    thresh_falling = 1'b1;
    for (int l = 2; l < Limit; l++) begin
      if (thresh_q[l] > thresh_q[l-1]) begin
        thresh_falling = 1'b0;
      end
    end
  end

  `ABZ_ASSERT(ThreshFalling_A, state_i == BuildDone |-> thresh_falling)

endmodule
