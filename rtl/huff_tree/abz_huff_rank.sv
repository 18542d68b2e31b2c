// Rank tables and length lookup of one alphabet

module abz_huff_rank
  import abz_pkg::*;
  import abz_huff_tree_pkg::*;
#(
    parameter  int unsigned Symbols = NumLitLen,
    parameter  int unsigned Limit   = MaxCodeBits,
    parameter  int unsigned NumRd   = 2,
    localparam int unsigned SymIdxW = $clog2(Symbols)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     start_i,
    input  build_state_e                             state_i,
    input  logic         [  RankW-1:0]               step_i,
    input  logic                                     load_valid_i,
    input  logic         [SymIdxW-1:0]               load_sym_i,
    input  logic         [WeightW-1:0]               load_weight_i,
    input  logic         [        1:0]               pop_i,
    input  leaf_t        [        1:0]               head_i,
    input  logic         [    Limit:1][     RankW:0] thresh_i,
    input  logic         [  NumRd-1:0][ SymIdxW-1:0] rd_sym_i,
    output logic         [  NumRd-1:0][CodeLenW-1:0] rd_len_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned EvenSyms = (Symbols + 1) / 2;
  localparam int unsigned OddSyms = Symbols / 2;
  localparam int unsigned OrderRows = (Symbols / 2 + 2) / 2;
  localparam int unsigned OrderRowW = (OrderRows > 1) ? $clog2(OrderRows) : 1;

  // Sorted order
  logic        [  RankW-1:0] next_rank_q;
  logic        [  RankW-1:0] pop_rank_odd;
  logic                      order_even_wr;
  logic                      order_odd_wr;
  logic        [   SymW-1:0] order_even_sym;
  logic        [   SymW-1:0] order_odd_sym;
  logic        [  RankW-1:0] order_even_rank;
  logic        [   SymW-1:0] order_even_data;
  logic        [   SymW-1:0] order_odd_data;

  // Copy into the rank table
  logic                      copy_rd;
  logic        [  RankW-1:0] copy_next_q;
  logic                      copy_valid_q;
  logic        [  RankW-1:0] copy_rank_q;
  logic                      copy_odd_q;
  logic        [SymIdxW-1:0] copy_sym;
  logic                      table_wr;
  logic        [SymIdxW-1:0] table_sym;
  rank_entry_t               table_entry;
  rank_entry_t [  NumRd-1:0] rd_entry;

  // Place a rank in its bank row, wrapping at the ring size
  function automatic logic [OrderRowW-1:0] order_row(input logic [RankW-1:0] rank);
    logic [RankW-1:0] row;
    row = rank >> 1;
    if (row >= RankW'(OrderRows)) begin
      row = row - RankW'(OrderRows);
    end
    return OrderRowW'(row);
  endfunction

  // Write the sorted order, one bank for even ranks and one for odd
  // Two leaves taken together have consecutive ranks, so each bank takes one of them.
  assign pop_rank_odd    = next_rank_q + 1'b1;
  assign order_even_wr   = (pop_i != 2'd0) && (!next_rank_q[0] || pop_i == 2'd2);
  assign order_odd_wr    = (pop_i != 2'd0) && (next_rank_q[0] || pop_i == 2'd2);
  assign order_even_sym  = next_rank_q[0] ? head_i[1].sym : head_i[0].sym;
  assign order_odd_sym   = next_rank_q[0] ? head_i[0].sym : head_i[1].sym;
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
      next_rank_q  <= '0;
      copy_next_q  <= '0;
      copy_valid_q <= 1'b0;
    end else if (start_i) begin
      next_rank_q  <= '0;
      copy_next_q  <= '0;
      copy_valid_q <= 1'b0;
    end else begin
      if (pop_i != 2'd0) begin
        next_rank_q <= next_rank_q + RankW'(pop_i);
      end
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
    if (state_i == BuildLoad && load_valid_i) begin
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
        longer[l] = (RankW + 1)'(rd_entry[p].rank) < thresh_i[l];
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

  // Invariants
  `ABZ_ASSERT(TableOneWrite_A, !(state_i == BuildLoad && load_valid_i && copy_valid_q))
  `ABZ_ASSERT(CopyBehindMerge_A, copy_next_q <= next_rank_q)
  `ABZ_ASSERT(OrderRingFits_A,
              int'(next_rank_q) + int'(pop_i) - int'(copy_next_q) - int'(copy_rd) <= 2 * OrderRows)
  `ABZ_ASSERT(CopyKeepsUp_A, state_i == BuildMerge && step_i != '0 |-> copy_rd)
  `ABZ_ASSERT(RanksCopied_A, state_i == BuildDone |-> !copy_rd && !copy_valid_q)
  if (NumRd >= 2) begin : g_pair_check
    `ABZ_ASSERT(PairedPorts_A, !rd_sym_i[0][0] && rd_sym_i[1] == (rd_sym_i[0] | SymIdxW'(1)))
  end
  `ABZ_STATIC_ASSERT(EvenPairs_A, NumRd < 2 || Symbols % 2 == 0)

endmodule
