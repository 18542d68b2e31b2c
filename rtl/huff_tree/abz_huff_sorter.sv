// Leaf sorter

module abz_huff_sorter
  import abz_huff_tree_pkg::*;
#(
    parameter int unsigned Cells = 286
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        clear_i,
    input  logic        insert_i,
    input  leaf_t       leaf_i,
    input  logic  [1:0] pop_i,
    output logic  [1:0] head_valid_o,
    output leaf_t [1:0] head_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  logic  [Cells-1:0] valid_q;
  logic  [Cells-1:0] valid_d;
  leaf_t [Cells-1:0] leaf_q;
  leaf_t [Cells-1:0] leaf_d;
  logic  [Cells-1:0] after;

  // Find the cells the new leaf goes in front of
  // Symbols arrive in ascending order, so an equal weight already held stays in front.
  always_comb begin
    for (int i = 0; i < Cells; i++) begin
      after[i] = !valid_q[i] || (leaf_q[i].weight > leaf_i.weight);
    end
  end

  // Insert with a shift up, or pop one or two from the head
  always_comb begin
    valid_d = valid_q;
    leaf_d  = leaf_q;
    if (clear_i) begin
      valid_d = '0;
    end else if (insert_i) begin
      for (int i = 0; i < Cells; i++) begin
        if (i > 0 && after[i-1]) begin
          valid_d[i] = valid_q[i-1];
          leaf_d[i]  = leaf_q[i-1];
        end else if (after[i]) begin
          valid_d[i] = 1'b1;
          leaf_d[i]  = leaf_i;
        end
      end
    end else if (pop_i != 2'd0) begin
      for (int i = 0; i < Cells; i++) begin
        if (i + int'(pop_i) < Cells) begin
          valid_d[i] = valid_q[i+int'(pop_i)];
          leaf_d[i]  = leaf_q[i+int'(pop_i)];
        end else begin
          valid_d[i] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    leaf_q <= leaf_d;
  end

  assign head_valid_o = valid_q[1:0];
  assign head_o       = leaf_q[1:0];

  `ABZ_ASSERT(InsertIntoFree_A, insert_i |-> !valid_q[Cells-1])
  `ABZ_ASSERT(InsertOrPop_A, !(insert_i && pop_i != 2'd0))
  `ABZ_ASSERT(PopHeld_A, pop_i <= 2'(valid_q[0]) + 2'(valid_q[1]))
  `ABZ_ASSERT(ValidPacked_A, ((valid_q >> 1) & ~valid_q) == '0)

endmodule
