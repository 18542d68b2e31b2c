// Tree build and length limit for one alphabet

module abz_huff_build
  import abz_pkg::*;
  import abz_huff_tree_pkg::*;
#(
    parameter  int unsigned Symbols = NumLitLen,
    parameter  int unsigned Limit   = MaxCodeBits,
    parameter  int unsigned NumRd   = 2,
    localparam int unsigned SymIdxW = $clog2(Symbols)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                start_i,
    input  logic                                load_valid_i,
    input  logic [SymIdxW-1:0]                  load_sym_i,
    input  logic [WeightW-1:0]                  load_weight_i,
    input  logic                                build_i,
    output logic                                done_o,
    output logic [    RankW:0]                  used_o,
    output logic [    Limit:1][MaxCodeBits-1:0] first_code_o,
    input  logic [  NumRd-1:0][    SymIdxW-1:0] rd_sym_i,
    output logic [  NumRd-1:0][   CodeLenW-1:0] rd_len_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned NodeSlots = (Symbols + 1) / 2;
  localparam int unsigned NodeBanks = 4;
  localparam int unsigned NodeRing = ((NodeSlots + NodeBanks - 1) / NodeBanks) * NodeBanks;
  localparam int unsigned NodeRows = NodeRing / NodeBanks;
  localparam int unsigned NodeRowW = (NodeRows > 1) ? $clog2(NodeRows) : 1;
  localparam int unsigned BankSelW = $clog2(NodeBanks);
  localparam int unsigned SlotW = $clog2(NodeRing);
  localparam int unsigned Steps = Symbols - 1;
  localparam int unsigned EvenSteps = (Steps + 1) / 2;
  localparam int unsigned OddSteps = (Steps > 1) ? Steps / 2 : 1;
  localparam int unsigned EvenStepW = (EvenSteps > 1) ? $clog2(EvenSteps) : 1;
  localparam int unsigned OddStepW = (OddSteps > 1) ? $clog2(OddSteps) : 1;
  localparam int unsigned EvenSyms = (Symbols + 1) / 2;
  localparam int unsigned OddSyms = Symbols / 2;
  localparam int unsigned OrderRows = (Symbols / 2 + 2) / 2;
  localparam int unsigned OrderRowW = (OrderRows > 1) ? $clog2(OrderRows) : 1;
  localparam int unsigned KraftW = CountW + Limit + 1;
  localparam int unsigned SetupLevels = 3;
  localparam int unsigned LenCntW = $clog2(Limit + SetupLevels + 1);

  typedef enum logic [3:0] {
    StLoad,
    StMerge,
    StReplay,
    StClamp,
    StKraft,
    StExcess,
    StLimit,
    StSetup,
    StDone
  } state_e;

  state_e                                         state_q;
  state_e                                         state_d;

  // Leaves
  logic                                           sort_clear;
  logic                                           sort_insert;
  leaf_t                                          sort_leaf;
  logic        [            1:0]                  sort_pop;
  logic        [            1:0]                  head_valid;
  leaf_t       [            1:0]                  head;
  logic        [        RankW:0]                  used_q;
  logic        [        RankW:0]                  loaded_q;

  // Merge
  logic        [      SlotW-1:0]                  node_head_q;
  logic        [      SlotW-1:0]                  node_second_q;
  logic        [      SlotW-1:0]                  node_tail_q;
  logic        [        SlotW:0]                  node_count_q;
  logic        [        SlotW:0]                  node_count_d;
  logic        [      RankW-1:0]                  step_q;
  logic        [      RankW-1:0]                  step_d;
  logic        [      RankW-1:0]                  next_rank_q;
  logic        [    WeightW-1:0]                  node0_weight_q;
  logic        [    WeightW-1:0]                  node1_weight_q;
  logic        [    WeightW-1:0]                  node2_weight;
  logic        [    WeightW-1:0]                  node3_weight;
  logic        [        SlotW:0]                  node_left;
  logic                                           first_leaf;
  logic                                           second_leaf;
  logic        [    WeightW-1:0]                  merged_weight;
  logic        [            1:0]                  leaves_taken;
  logic        [            1:0]                  nodes_taken;
  logic                                           merge_step;
  logic                                           merge_single;

  // Replay
  logic        [     DepthW-1:0]                  depth_q;
  logic        [     DepthW-1:0]                  depth_d;
  logic        [        RankW:0]                  at_depth_q;
  logic        [        RankW:0]                  at_depth_d;
  logic        [        RankW:0]                  below_q;
  logic        [        RankW:0]                  below_d;
  // Keep the depth counts in flops, because the replay, limit and Kraft steps read them all at once
  logic        [     MaxDepth:0][     CountW-1:0] bl_count_q;
  logic        [     MaxDepth:0][     CountW-1:0] bl_count_d;

  logic        [     DepthW-1:0]                  depth;
  logic        [        RankW:0]                  at_depth;
  logic        [        RankW:0]                  below;

  // Limit and canonical setup
  logic                                           limit_apply_q;
  logic        [        Limit:1][     CountW-1:0] limit_delta;
  logic        [        Limit:1][     CountW-1:0] limit_delta_q;
  logic        [     CountW-1:0]                  limit_sub;
  logic        [     CountW-1:0]                  limit_sub_q;
  logic        [     CountW-1:0]                  limit_moved;
  logic        [     DepthW-1:0]                  limit_split;
  logic        [     DepthW-1:0]                  limit_steps;
  logic        [            1:0]                  limit_tail;
  logic        [     KraftW-1:0]                  kraft_lo_q;
  logic        [     KraftW-1:0]                  kraft_lo_d;
  logic        [     KraftW-1:0]                  kraft_hi_d;
  logic        [     KraftW-1:0]                  kraft_hi_q;
  logic        [     KraftW-1:0]                  excess_q;
  logic        [     KraftW-1:0]                  excess_d;
  logic        [    LenCntW-1:0]                  setup_len_q;
  logic        [        RankW:0]                  setup_placed;
  logic        [  MaxCodeBits:0]                  setup_code;
  logic        [SetupLevels-1:0][        RankW:0] setup_thresh;
  logic        [SetupLevels-1:0][MaxCodeBits-1:0] setup_first;
  logic        [        RankW:0]                  placed_q;
  logic        [  MaxCodeBits:0]                  code_q;
  // Keep thresholds in flops, because every lookup compares against all of them
  logic        [        Limit:1][        RankW:0] thresh_q;
  logic        [        Limit:1][MaxCodeBits-1:0] first_code_q;
  rank_entry_t [      NumRd-1:0]                  rd_entry;

  // Node queue banks
  logic        [      SlotW-1:0]                  node_slot2;
  logic        [      SlotW-1:0]                  node_slot3;
  logic        [  NodeBanks-1:0][   NodeRowW-1:0] node_rd_row;
  logic        [  NodeBanks-1:0][    WeightW-1:0] node_rd_weight;
  logic                                           node_last_wr_q;
  logic        [      SlotW-1:0]                  node_last_slot_q;
  logic        [    WeightW-1:0]                  node_last_weight_q;

  // Step record banks
  logic        [      RankW-1:0]                  kind_rd_step;
  logic                                           kind_rd_en;
  logic        [      RankW-1:0]                  kind_odd_step;
  logic        [            1:0]                  kind_even_data;
  logic        [            1:0]                  kind_odd_data;
  logic        [            1:0]                  kind_last_q;
  logic                                           replay_first_q;
  logic        [            1:0][            1:0] kind_pair;

  // Sorted order and rank table
  logic        [      RankW-1:0]                  pop_rank_odd;
  logic                                           order_even_wr;
  logic                                           order_odd_wr;
  logic        [       SymW-1:0]                  order_even_sym;
  logic        [       SymW-1:0]                  order_odd_sym;
  logic        [      RankW-1:0]                  order_even_rank;
  logic                                           copy_rd;
  logic        [      RankW-1:0]                  copy_next_q;
  logic                                           copy_valid_q;
  logic        [      RankW-1:0]                  copy_rank_q;
  logic                                           copy_odd_q;
  logic        [       SymW-1:0]                  order_even_data;
  logic        [       SymW-1:0]                  order_odd_data;
  logic        [    SymIdxW-1:0]                  copy_sym;
  logic                                           table_wr;
  logic        [    SymIdxW-1:0]                  table_sym;
  rank_entry_t                                    table_entry;

  // Place a rank in its bank row, wrapping at the ring size
  function automatic logic [OrderRowW-1:0] order_row(input logic [RankW-1:0] rank);
    logic [RankW-1:0] row;
    row = rank >> 1;
    if (row >= RankW'(OrderRows)) begin
      row = row - RankW'(OrderRows);
    end
    return OrderRowW'(row);
  endfunction

  // Advance a node slot with wrap
  function automatic logic [SlotW-1:0] next_slot(input logic [SlotW-1:0] slot);
    return (slot == SlotW'(NodeSlots - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Keep the sort cells in flops, because every insert compares the new leaf with all of them
  abz_huff_sorter #(
      .Cells(Symbols)
  ) u_sorter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (sort_clear),
      .insert_i    (sort_insert),
      .leaf_i      (sort_leaf),
      .pop_i       (sort_pop),
      .head_valid_o(head_valid),
      .head_o      (head)
  );

  assign sort_clear       = start_i;
  assign sort_insert      = (state_q == StLoad) && load_valid_i && (load_weight_i != '0);
  assign sort_leaf.weight = load_weight_i;
  assign sort_leaf.sym    = SymW'(load_sym_i);

  // Pick the two lightest heads
  // A leaf has merge depth 0 and a merged node at least 1, so on equal weight the leaf wins.
  always_comb begin
    first_leaf  = head_valid[0] && (node_count_q == '0 || head[0].weight <= node0_weight_q);
    second_leaf = 1'b0;
    if (first_leaf) begin
      second_leaf = head_valid[1] && (node_count_q == '0 || head[1].weight <= node0_weight_q);
    end else begin
      second_leaf = head_valid[0] && (node_count_q < 2 || head[0].weight <= node1_weight_q);
    end
    leaves_taken = 2'(first_leaf) + 2'(second_leaf);
    nodes_taken  = 2'd2 - leaves_taken;
  end

  // Form all three possible sums beside the compares
  // With one leaf taken, it is always the leaf head and the node head in either order.
  always_comb begin
    unique case (leaves_taken)
      2'd2:    merged_weight = head[0].weight + head[1].weight;
      2'd1:    merged_weight = head[0].weight + node0_weight_q;
      default: merged_weight = node0_weight_q + node1_weight_q;
    endcase
  end

  assign merge_step   = (state_q == StMerge) && (used_q > 1) && (step_q != RankW'(used_q - 1));
  assign merge_single = (state_q == StMerge) && (used_q == 1);
  assign sort_pop     = merge_step ? leaves_taken : (merge_single ? 2'd1 : 2'd0);

  always_comb begin
    node_count_d = node_count_q;
    if (merge_step) begin
      node_count_d = node_count_q + 1'b1 - (SlotW + 1)'(nodes_taken);
    end
  end

  // Keep the two head weights of the node queue in registers
  // The weights behind them are read a step ahead, so the compares never wait on the queue read.
  // A node merged in this step becomes a head at once when fewer than two nodes remain.
  assign node_slot2 = next_slot(node_second_q);
  assign node_slot3 = next_slot(node_slot2);
  assign node_left  = node_count_q - (SlotW + 1)'(nodes_taken);

  // Take the weights behind the heads from the reads of the last cycle
  // A node written in the last cycle is taken from its register, because the read saw the old
  // word.
  always_comb begin
    node2_weight = node_rd_weight[node_slot2[BankSelW-1:0]];
    node3_weight = node_rd_weight[node_slot3[BankSelW-1:0]];
    if (node_last_wr_q && node_last_slot_q == node_slot2) begin
      node2_weight = node_last_weight_q;
    end
    if (node_last_wr_q && node_last_slot_q == node_slot3) begin
      node3_weight = node_last_weight_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge_step) begin
      unique case (nodes_taken)
        2'd0: begin
          node0_weight_q <= node0_weight_q;
          node1_weight_q <= node1_weight_q;
        end
        2'd1: begin
          node0_weight_q <= node1_weight_q;
          node1_weight_q <= node2_weight;
        end
        default: begin
          node0_weight_q <= node2_weight;
          node1_weight_q <= node3_weight;
        end
      endcase
      if (node_left == '0) begin
        node0_weight_q <= merged_weight;
      end else if (node_left == (SlotW + 1)'(1)) begin
        node1_weight_q <= merged_weight;
      end
    end
  end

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
      limit_apply_q <= (state_q == StLimit) && !limit_apply_q && (excess_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StLimit && !limit_apply_q) begin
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
    step_d     = step_q;
    if (state_q == StReplay) begin
      for (int i = 0; i < 2; i++) begin
        if (i == 0 || step_q != '0) begin
          bl_count_d[depth+1] = bl_count_d[depth+1] + CountW'(kind_pair[i]);
          below               = below + (RankW + 1)'(2'd2 - kind_pair[i]);
          at_depth            = at_depth - 1'b1;
          if (at_depth == '0) begin
            depth    = depth + 1'b1;
            at_depth = below;
            below    = '0;
          end
        end
      end
      step_d = (step_q < 2) ? '0 : step_q - RankW'(2);
    end else if (state_q == StMerge) begin
      if (merge_step) begin
        step_d = step_q + 1'b1;
      end
      if (merge_single) begin
        bl_count_d[1] = CountW'(1);
      end
    end else if (state_q == StClamp) begin
      for (int d = Limit + 1; d <= MaxDepth; d++) begin
        bl_count_d[Limit] = bl_count_d[Limit] + bl_count_q[d];
        bl_count_d[d]     = '0;
      end
    end else if (state_q == StLimit && limit_apply_q) begin
      for (int d = 1; d <= Limit; d++) begin
        bl_count_d[d] = bl_count_q[d] + limit_delta_q[d];
      end
      excess_d = excess_q - KraftW'(limit_sub_q);
    end else if (state_q == StExcess) begin
      excess_d = kraft_lo_q + kraft_hi_q - (KraftW'(1) << Limit);
    end
    depth_d    = depth;
    at_depth_d = at_depth;
    below_d    = below;
  end

  // Sequence the phases
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StLoad: begin
        if (build_i) begin
          state_d = StMerge;
        end
      end
      StMerge: begin
        if (used_q < 2) begin
          state_d = StSetup;
        end else if (step_q == RankW'(used_q - 2) && merge_step) begin
          state_d = StReplay;
        end
      end
      StReplay: begin
        if (step_q < 2) begin
          state_d = StClamp;
        end
      end
      StClamp:  state_d = StKraft;
      StKraft:  state_d = StExcess;
      StExcess: state_d = StLimit;
      StLimit: begin
        if (!limit_apply_q && excess_q == '0) begin
          state_d = StSetup;
        end
      end
      StSetup: begin
        if (setup_len_q + LenCntW'(SetupLevels) > LenCntW'(Limit)) begin
          state_d = StDone;
        end
      end
      StDone:   state_d = StDone;
      default:  state_d = StLoad;
    endcase
    if (start_i) begin
      state_d = StLoad;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StLoad;
      used_q        <= '0;
      loaded_q      <= '0;
      step_q        <= '0;
      next_rank_q   <= '0;
      node_head_q   <= '0;
      node_second_q <= SlotW'(1);
      node_tail_q   <= '0;
      node_count_q  <= '0;
      depth_q       <= '0;
      at_depth_q    <= '0;
      below_q       <= '0;
      bl_count_q    <= '0;
      kraft_lo_q    <= '0;
      kraft_hi_q    <= '0;
      excess_q      <= '0;
      setup_len_q   <= '0;
      placed_q      <= '0;
      code_q        <= '0;
    end else begin
      state_q <= state_d;
      if (start_i) begin
        used_q        <= '0;
        loaded_q      <= '0;
        step_q        <= '0;
        next_rank_q   <= '0;
        node_head_q   <= '0;
        node_second_q <= SlotW'(1);
        node_tail_q   <= '0;
        node_count_q  <= '0;
        bl_count_q    <= '0;
        setup_len_q   <= LenCntW'(1);
        placed_q      <= '0;
        code_q        <= '0;
      end else begin
        if (sort_insert) begin
          used_q <= used_q + 1'b1;
        end
        if (state_q == StLoad && load_valid_i) begin
          loaded_q <= loaded_q + 1'b1;
        end
        bl_count_q   <= bl_count_d;
        excess_q     <= excess_d;
        step_q       <= step_d;
        node_count_q <= node_count_d;
        depth_q      <= depth_d;
        at_depth_q   <= at_depth_d;
        below_q      <= below_d;

        // Leave the merge with the last step and the root at depth 0
        if (state_q == StMerge && state_d == StReplay) begin
          step_q     <= RankW'(used_q - 2);
          depth_q    <= '0;
          at_depth_q <= (RankW + 1)'(1);
          below_q    <= '0;
        end

        if (merge_step || merge_single) begin
          next_rank_q <= next_rank_q + RankW'(sort_pop);
        end
        if (merge_step) begin
          node_tail_q <= next_slot(node_tail_q);
          if (nodes_taken == 2'd1) begin
            node_head_q   <= node_second_q;
            node_second_q <= next_slot(node_second_q);
          end else if (nodes_taken == 2'd2) begin
            node_head_q   <= next_slot(node_second_q);
            node_second_q <= next_slot(next_slot(node_second_q));
          end
        end

        if (state_q == StKraft) begin
          kraft_lo_q <= kraft_lo_d;
          kraft_hi_q <= kraft_hi_d;
        end

        if (state_q == StSetup) begin
          setup_len_q <= setup_len_q + LenCntW'(SetupLevels);
          placed_q    <= setup_placed;
          code_q      <= setup_code;
        end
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

  // Thresholds and first codes
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < SetupLevels; k++) begin
      if (state_q == StSetup && int'(setup_len_q) + k <= Limit) begin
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
      count           = (int'(setup_len_q) + k <= Limit) ? bl_count_q[int'(setup_len_q)+k] : '0;
      setup_thresh[k] = used_q - setup_placed - (RankW + 1)'(count);
      setup_first[k]  = setup_code[MaxCodeBits-1:0];
      setup_placed    = setup_placed + (RankW + 1)'(count);
      setup_code      = (setup_code + (MaxCodeBits + 1)'(count)) << 1;
    end
  end

  // Read the four slots that can follow the heads in the next cycle
  // The heads move by at most two slots a step, so slots head + 2 to head + 5 cover both
  // weights behind them, one slot in each bank.
  always_comb begin
    for (int b = 0; b < NodeBanks; b++) begin
      logic [NodeRowW:0] row;
      row = (NodeRowW + 1)'(node_slot2 >> BankSelW);
      if (BankSelW'(b) < node_slot2[BankSelW-1:0]) begin
        row = row + 1'b1;
      end
      if (row == (NodeRowW + 1)'(NodeRows)) begin
        row = '0;
      end
      node_rd_row[b] = NodeRowW'(row);
    end
  end

  for (genvar b = 0; b < NodeBanks; b++) begin : g_node_bank
    abz_ram_1r1w #(
        .Width(WeightW),
        .Depth(NodeRows)
    ) u_node (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (merge_step && node_tail_q[BankSelW-1:0] == BankSelW'(b)),
        .wr_addr_i(NodeRowW'(node_tail_q >> BankSelW)),
        .wr_data_i(merged_weight),
        .rd_en_i  (state_q == StMerge),
        .rd_addr_i(node_rd_row[b]),
        .rd_data_o(node_rd_weight[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_last_wr_q <= 1'b0;
    end else begin
      node_last_wr_q <= merge_step;
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge_step) begin
      node_last_slot_q   <= node_tail_q;
      node_last_weight_q <= merged_weight;
    end
  end

  // Record each step in two banks, even and odd steps
  for (genvar k = 0; k < 2; k++) begin : g_kind_bank
    localparam int unsigned Depth = (k == 0) ? EvenSteps : OddSteps;
    localparam int unsigned AddrW = (k == 0) ? EvenStepW : OddStepW;

    logic [AddrW-1:0] rd_row;
    logic [      1:0] rd_data;

    assign rd_row = (k == 0) ? AddrW'(kind_rd_step >> 1) : AddrW'(kind_odd_step >> 1);

    abz_ram_1r1w #(
        .Width(2),
        .Depth(Depth)
    ) u_kind (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (merge_step && step_q[0] == 1'(k)),
        .wr_addr_i(AddrW'(step_q >> 1)),
        .wr_data_i(leaves_taken),
        .rd_en_i  (kind_rd_en && (k == 0 || kind_rd_step != '0)),
        .rd_addr_i(rd_row),
        .rd_data_o(rd_data)
    );

    if (k == 0) begin : g_even
      assign kind_even_data = rd_data;
    end else begin : g_odd
      assign kind_odd_data = rd_data;
    end
  end

  // Read the two steps that the replay takes in the next cycle
  always_comb begin
    kind_rd_step  = (state_q == StMerge) ? RankW'(used_q - 2) : step_d;
    kind_rd_en    = (state_d == StReplay);
    kind_odd_step = kind_rd_step[0] ? kind_rd_step : kind_rd_step - 1'b1;
  end

  // Take the last merge step from its register, because its write and read share a cycle
  always_comb begin
    kind_pair[0] = step_q[0] ? kind_odd_data : kind_even_data;
    kind_pair[1] = step_q[0] ? kind_even_data : kind_odd_data;
    if (replay_first_q) begin
      kind_pair[0] = kind_last_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_first_q <= 1'b0;
    end else begin
      replay_first_q <= (state_q == StMerge) && (state_d == StReplay);
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge_step) begin
      kind_last_q <= leaves_taken;
    end
  end

  // Write the sorted order, one bank for even ranks and one for odd
  // Two leaves taken together have consecutive ranks, so each bank takes one of them.
  assign pop_rank_odd    = next_rank_q + 1'b1;
  assign order_even_wr   = (sort_pop != 2'd0) && (!next_rank_q[0] || sort_pop == 2'd2);
  assign order_odd_wr    = (sort_pop != 2'd0) && (next_rank_q[0] || sort_pop == 2'd2);
  assign order_even_sym  = next_rank_q[0] ? head[1].sym : head[0].sym;
  assign order_odd_sym   = next_rank_q[0] ? head[0].sym : head[1].sym;
  assign order_even_rank = next_rank_q[0] ? pop_rank_odd : next_rank_q;

  // Copy each rank into the symbol-indexed table, one a cycle behind the merge
  // After k steps a merge has taken at least k + 1 leaves, so the copy never waits and ends a few
  // cycles after the merge. At most Symbols / 2 + 1 ranks are then waiting, which sets the ring
  // size of the two banks.
  assign copy_rd         = (copy_next_q != next_rank_q);

  abz_ram_1r1w #(
      .Width(SymW),
      .Depth(OrderRows)
  ) u_order_even (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (order_even_wr),
      .wr_addr_i(order_row(order_even_rank)),
      .wr_data_i(order_even_sym),
      .rd_en_i  (copy_rd && !copy_next_q[0]),
      .rd_addr_i(order_row(copy_next_q)),
      .rd_data_o(order_even_data)
  );

  abz_ram_1r1w #(
      .Width(SymW),
      .Depth(OrderRows)
  ) u_order_odd (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (order_odd_wr),
      .wr_addr_i(order_row(next_rank_q)),
      .wr_data_i(order_odd_sym),
      .rd_en_i  (copy_rd && copy_next_q[0]),
      .rd_addr_i(order_row(copy_next_q)),
      .rd_data_o(order_odd_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_next_q  <= '0;
      copy_valid_q <= 1'b0;
    end else if (start_i) begin
      copy_next_q  <= '0;
      copy_valid_q <= 1'b0;
    end else begin
      copy_valid_q <= copy_rd;
      if (copy_rd) begin
        copy_next_q <= copy_next_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_rd) begin
      copy_rank_q <= copy_next_q;
      copy_odd_q  <= copy_next_q[0];
    end
  end

  assign copy_sym = SymIdxW'(copy_odd_q ? order_odd_data : order_even_data);

  // Write every symbol as it loads, so a symbol left out of the tree reads as unused
  always_comb begin
    table_wr         = 1'b0;
    table_sym        = load_sym_i;
    table_entry.used = (load_weight_i != '0);
    table_entry.rank = '0;
    if (state_q == StLoad && load_valid_i) begin
      table_wr = 1'b1;
    end else if (copy_valid_q) begin
      table_wr         = 1'b1;
      table_sym        = copy_sym;
      table_entry.used = 1'b1;
      table_entry.rank = copy_rank_q;
    end
  end

  // Look up ranks, registered
  // Ports 0 and 1 always read an even symbol and the odd one after it, so each reads its own
  // half of the table. A further port reads a full copy.
  for (genvar p = 0; p < NumRd; p++) begin : g_rank_port
    localparam bit Half = (NumRd >= 2) && (p < 2);
    localparam int unsigned Depth = !Half ? Symbols : ((p == 0) ? EvenSyms : OddSyms);
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;

    logic             wr_en;
    logic [AddrW-1:0] wr_addr;
    logic [AddrW-1:0] rd_addr;

    if (Half) begin : g_half
      assign wr_en   = table_wr && (table_sym[0] == 1'(p));
      assign wr_addr = AddrW'(table_sym >> 1);
      assign rd_addr = AddrW'(rd_sym_i[p] >> 1);
    end else begin : g_full
      assign wr_en   = table_wr;
      assign wr_addr = AddrW'(table_sym);
      assign rd_addr = AddrW'(rd_sym_i[p]);
    end

    abz_ram_1r1w #(
        .Width($bits(rank_entry_t)),
        .Depth(Depth)
    ) u_rank (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(table_entry),
        .rd_en_i  (1'b1),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_entry[p])
    );

    `ABZ_ASSERT(LookupInTable_A, int'(rd_sym_i[p]) < Symbols)
  end

  // Turn ranks into lengths
  // The thresholds fall with length, so the compares form a thermometer and its edge gives the
  // length.
  always_comb begin
    for (int p = 0; p < NumRd; p++) begin
      logic [Limit:0] longer;
      longer    = '0;
      longer[0] = 1'b1;
      for (int l = 1; l < Limit; l++) begin
        longer[l] = (RankW + 1)'(rd_entry[p].rank) < thresh_q[l];
      end
      rd_len_o[p] = '0;
      for (int l = 1; l <= Limit; l++) begin
        if (longer[l-1] && !longer[l]) begin
          rd_len_o[p] = rd_len_o[p] | CodeLenW'(l);
        end
      end
      if (!rd_entry[p].used) begin
        rd_len_o[p] = '0;
      end
    end
  end

  assign done_o       = (state_q == StDone);
  assign used_o       = used_q;
  assign first_code_o = first_code_q;

  // Invariants
  `ABZ_ASSERT(LoadInOrder_A, state_q == StLoad || !load_valid_i)
  `ABZ_ASSERT(SecondSlot_A, node_second_q == next_slot(node_head_q))
  `ABZ_ASSERT(NodeQueueBound_A, node_count_q <= (SlotW + 1)'(NodeSlots))
  `ABZ_ASSERT(
      MergeHasTwo_A,
      merge_step |-> 3'(head_valid[0]) + 3'(head_valid[1]) + ((node_count_q > 1) ? 3'd2 : 3'(node_count_q)) >= 3'd2)
  `ABZ_ASSERT(ReplayDepth_A, state_q == StReplay |-> depth_q < DepthW'(MaxDepth - 1))
  `ABZ_ASSERT(AllLeavesRanked_A, state_q == StReplay |-> !head_valid[0])
  `ABZ_ASSERT(AllSymbolsLoaded_A,
              state_q == StLoad && build_i |-> int'(loaded_q) + int'(load_valid_i) == Symbols)
  `ABZ_ASSERT(TableOneWrite_A, !(state_q == StLoad && load_valid_i && copy_valid_q))
  `ABZ_ASSERT(CopyBehindMerge_A, copy_next_q <= next_rank_q)
  `ABZ_ASSERT(
      OrderRingFits_A,
      int'(next_rank_q) + int'(sort_pop) - int'(copy_next_q) - int'(copy_rd) <= 2 * OrderRows)
  `ABZ_ASSERT(CopyKeepsUp_A, state_q == StMerge && step_q != '0 |-> copy_rd)
  `ABZ_ASSERT(RanksCopied_A, done_o |-> !copy_rd && !copy_valid_q)
  if (NumRd >= 2) begin : g_pair_check
    `ABZ_ASSERT(PairedPorts_A, !rd_sym_i[0][0] && rd_sym_i[1] == (rd_sym_i[0] | SymIdxW'(1)))
  end
  `ABZ_STATIC_ASSERT(EvenPairs_A, NumRd < 2 || Symbols % 2 == 0)
  `ABZ_STATIC_ASSERT(NodeBanksPower_A, NodeBanks == 2 ** $clog2(NodeBanks))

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

  `ABZ_ASSERT(KraftExact_A, done_o && used_q > 1 |-> kraft_done == (KraftW'(1) << Limit))
  `ABZ_ASSERT(LengthLimit_A, done_o |-> !deep_done)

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

  `ABZ_ASSERT(ThreshFalling_A, done_o |-> thresh_falling)
  `ABZ_COVER(LimitSplit_C, state_q == StLimit && excess_q != '0 && bl_count_q[Limit-1] == '0)
  `ABZ_COVER(LimitMove_C, state_q == StLimit && excess_q != '0 && bl_count_q[Limit-1] != '0)

endmodule
