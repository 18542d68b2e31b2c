// Two-queue merge of one alphabet

module abz_huff_merge
  import abz_pkg::*;
  import abz_huff_tree_pkg::*;
#(
    parameter  int unsigned Symbols = NumLitLen,
    localparam int unsigned SymIdxW = $clog2(Symbols)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            start_i,
    input  build_state_e                    state_i,
    input  build_state_e                    next_state_i,
    input  logic                            load_valid_i,
    input  logic         [SymIdxW-1:0]      load_sym_i,
    input  logic         [WeightW-1:0]      load_weight_i,
    output logic         [    RankW:0]      used_o,
    output leaf_t        [        1:0]      head_o,
    output logic         [        1:0]      pop_o,
    output logic                            merge_step_o,
    output logic                            merge_single_o,
    output logic         [  RankW-1:0]      step_o,
    output logic         [        1:0][1:0] kind_pair_o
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

  // Leaves
  logic                                sort_clear;
  logic                                sort_insert;
  leaf_t                               sort_leaf;
  logic  [          1:0]               sort_pop;
  logic  [          1:0]               head_valid;
  leaf_t [          1:0]               head;
  logic  [      RankW:0]               used_q;

  // Merge
  logic  [    SlotW-1:0]               node_head_q;
  logic  [    SlotW-1:0]               node_second_q;
  logic  [    SlotW-1:0]               node_tail_q;
  logic  [      SlotW:0]               node_count_q;
  logic  [      SlotW:0]               node_count_d;
  logic  [    RankW-1:0]               step_q;
  logic  [    RankW-1:0]               step_d;
  logic  [  WeightW-1:0]               node0_weight_q;
  logic  [  WeightW-1:0]               node1_weight_q;
  logic  [  WeightW-1:0]               node2_weight;
  logic  [  WeightW-1:0]               node3_weight;
  logic  [      SlotW:0]               node_left;
  logic                                first_leaf;
  logic                                second_leaf;
  logic  [  WeightW-1:0]               merged_weight;
  logic  [          1:0]               leaves_taken;
  logic  [          1:0]               nodes_taken;
  logic                                merge_step;
  logic                                merge_single;

  // Node queue banks
  logic  [    SlotW-1:0]               node_slot2;
  logic  [    SlotW-1:0]               node_slot3;
  logic  [NodeBanks-1:0][NodeRowW-1:0] node_rd_row;
  logic  [NodeBanks-1:0][ WeightW-1:0] node_rd_weight;
  logic                                node_last_wr_q;
  logic  [    SlotW-1:0]               node_last_slot_q;
  logic  [  WeightW-1:0]               node_last_weight_q;

  // Step record banks
  logic  [    RankW-1:0]               kind_rd_step;
  logic                                kind_rd_en;
  logic  [    RankW-1:0]               kind_odd_step;
  logic  [          1:0]               kind_even_data;
  logic  [          1:0]               kind_odd_data;
  logic  [          1:0]               kind_last_q;
  logic                                replay_first_q;
  logic  [          1:0][         1:0] kind_pair;

  // Advance a node slot, wrapping at the end of the banks where the reads ahead also wrap
  function automatic logic [SlotW-1:0] next_slot(input logic [SlotW-1:0] slot);
    return (slot == SlotW'(NodeRing - 1)) ? '0 : slot + 1'b1;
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
  assign sort_insert      = (state_i == BuildLoad) && load_valid_i && (load_weight_i != '0);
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

  assign merge_step   = (state_i == BuildMerge) && (used_q > 1) && (step_q != RankW'(used_q - 1));
  assign merge_single = (state_i == BuildMerge) && (used_q == 1);
  assign sort_pop     = merge_step ? leaves_taken : (merge_single ? 2'd1 : 2'd0);

  always_comb begin
    node_count_d = node_count_q;
    if (merge_step) begin
      node_count_d = node_count_q + 1'b1 - (SlotW + 1)'(nodes_taken);
    end
  end

  // Count merge steps up, then replay steps down two at a time
  always_comb begin
    step_d = step_q;
    if (state_i == BuildReplay) begin
      step_d = (step_q < 2) ? '0 : step_q - RankW'(2);
    end else if (state_i == BuildMerge && merge_step) begin
      step_d = step_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q        <= '0;
      step_q        <= '0;
      node_head_q   <= '0;
      node_second_q <= SlotW'(1);
      node_tail_q   <= '0;
      node_count_q  <= '0;
    end else if (start_i) begin
      used_q        <= '0;
      step_q        <= '0;
      node_head_q   <= '0;
      node_second_q <= SlotW'(1);
      node_tail_q   <= '0;
      node_count_q  <= '0;
    end else begin
      if (sort_insert) begin
        used_q <= used_q + 1'b1;
      end
      step_q       <= step_d;
      node_count_q <= node_count_d;

      // Leave the merge with the last step
      if (state_i == BuildMerge && next_state_i == BuildReplay) begin
        step_q <= RankW'(used_q - 2);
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
        .rd_en_i  (state_i == BuildMerge),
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
    kind_rd_step  = (state_i == BuildMerge) ? RankW'(used_q - 2) : step_d;
    kind_rd_en    = (next_state_i == BuildReplay);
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
      replay_first_q <= (state_i == BuildMerge) && (next_state_i == BuildReplay);
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge_step) begin
      kind_last_q <= leaves_taken;
    end
  end

  assign used_o         = used_q;
  assign head_o         = head;
  assign pop_o          = sort_pop;
  assign merge_step_o   = merge_step;
  assign merge_single_o = merge_single;
  assign step_o         = step_q;
  assign kind_pair_o    = kind_pair;

  // Invariants
  `ABZ_ASSERT(SecondSlot_A, node_second_q == next_slot(node_head_q))
  `ABZ_ASSERT(NodeQueueBound_A, node_count_q <= (SlotW + 1)'(NodeSlots))
  `ABZ_ASSERT(
      MergeHasTwo_A,
      merge_step |-> 3'(head_valid[0]) + 3'(head_valid[1]) + ((node_count_q > 1) ? 3'd2 : 3'(node_count_q)) >= 3'd2)
  `ABZ_ASSERT(AllLeavesRanked_A, state_i == BuildReplay |-> !head_valid[0])
  `ABZ_STATIC_ASSERT(NodeBanksPower_A, NodeBanks == 2 ** $clog2(NodeBanks))

`ifndef SYNTHESIS
  // Check the head weights against a plain copy of the node queue
  logic [WeightW-1:0] shadow_node_q[NodeRing];

  always_ff @(posedge clk_i) begin
    if (merge_step) begin
      shadow_node_q[node_tail_q] <= merged_weight;
    end
  end

  `ABZ_ASSERT(NodeHeadWeight_A,
              state_i == BuildMerge && node_count_q != '0
              |-> node0_weight_q == shadow_node_q[node_head_q])
  `ABZ_ASSERT(NodeSecondWeight_A,
              state_i == BuildMerge && node_count_q > (SlotW + 1)'(1)
              |-> node1_weight_q == shadow_node_q[node_second_q])
`endif

endmodule
