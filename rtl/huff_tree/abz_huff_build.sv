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

  build_state_e                          state_q;
  build_state_e                          state_d;
  logic         [   RankW:0]             loaded_q;

  // Merge
  logic         [   RankW:0]             used;
  leaf_t        [       1:0]             head;
  logic         [       1:0]             sort_pop;
  logic                                  merge_step;
  logic                                  merge_single;
  logic         [ RankW-1:0]             step;
  logic         [       1:0][       1:0] kind_pair;

  // Replay, limit and canonical setup
  logic         [MaxDepth:0][CountW-1:0] bl_count;
  logic                                  limit_done;
  logic                                  setup_last;
  logic         [   Limit:1][   RankW:0] thresh;

  abz_huff_merge #(
      .Symbols(Symbols)
  ) u_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .state_i       (state_q),
      .next_state_i  (state_d),
      .load_valid_i  (load_valid_i),
      .load_sym_i    (load_sym_i),
      .load_weight_i (load_weight_i),
      .used_o        (used),
      .head_o        (head),
      .pop_o         (sort_pop),
      .merge_step_o  (merge_step),
      .merge_single_o(merge_single),
      .step_o        (step),
      .kind_pair_o   (kind_pair)
  );

  abz_huff_replay #(
      .Limit(Limit)
  ) u_replay (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .state_i       (state_q),
      .next_state_i  (state_d),
      .merge_single_i(merge_single),
      .step_i        (step),
      .kind_pair_i   (kind_pair),
      .used_i        (used),
      .bl_count_o    (bl_count),
      .limit_done_o  (limit_done)
  );

  abz_huff_canon #(
      .Limit(Limit)
  ) u_canon (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .state_i     (state_q),
      .used_i      (used),
      .bl_count_i  (bl_count),
      .last_o      (setup_last),
      .thresh_o    (thresh),
      .first_code_o(first_code_o)
  );

  abz_huff_rank #(
      .Symbols(Symbols),
      .Limit  (Limit),
      .NumRd  (NumRd)
  ) u_rank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .state_i      (state_q),
      .step_i       (step),
      .load_valid_i (load_valid_i),
      .load_sym_i   (load_sym_i),
      .load_weight_i(load_weight_i),
      .pop_i        (sort_pop),
      .head_i       (head),
      .thresh_i     (thresh),
      .rd_sym_i     (rd_sym_i),
      .rd_len_o     (rd_len_o)
  );

  // Sequence the phases
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      BuildLoad: begin
        if (build_i) begin
          state_d = BuildMerge;
        end
      end
      BuildMerge: begin
        if (used < 2) begin
          state_d = BuildSetup;
        end else if (step == RankW'(used - 2) && merge_step) begin
          state_d = BuildReplay;
        end
      end
      BuildReplay: begin
        if (step < 2) begin
          state_d = BuildClamp;
        end
      end
      BuildClamp:  state_d = BuildKraft;
      BuildKraft:  state_d = BuildExcess;
      BuildExcess: state_d = BuildLimit;
      BuildLimit: begin
        if (limit_done) begin
          state_d = BuildSetup;
        end
      end
      BuildSetup: begin
        if (setup_last) begin
          state_d = BuildDone;
        end
      end
      BuildDone:   state_d = BuildDone;
      default:     state_d = BuildLoad;
    endcase
    if (start_i) begin
      state_d = BuildLoad;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= BuildLoad;
      loaded_q <= '0;
    end else begin
      state_q <= state_d;
      if (start_i) begin
        loaded_q <= '0;
      end else if (state_q == BuildLoad && load_valid_i) begin
        loaded_q <= loaded_q + 1'b1;
      end
    end
  end

  assign done_o = (state_q == BuildDone);
  assign used_o = used;

  // Invariants
  `ABZ_ASSERT(LoadInOrder_A, state_q == BuildLoad || !load_valid_i)
  `ABZ_ASSERT(AllSymbolsLoaded_A,
              state_q == BuildLoad && build_i |-> int'(loaded_q) + int'(load_valid_i) == Symbols)

endmodule
