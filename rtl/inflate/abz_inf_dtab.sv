// Distance code register table

`include "abz_assert.svh"

module abz_inf_dtab
  import abz_pkg::*;
  import abz_inflate_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               start_i,
    input  logic [             NumDistFixed-1:0][         3:0] lens_i,
    input  logic [                MaxCodeBits:1][DistCntW-1:0] counts_i,
    output logic                                               done_o,
    output err_e                                               err_o,
    input  logic [MaxDistOffset+MaxCodeBits-1:1]               window_i,
    output logic [              MaxDistOffset:1]               ok_o,
    output logic [              MaxDistOffset:1][ConsumeW-1:0] step_o,
    output logic [              MaxDistOffset:1][         3:0] len_o,
    output logic [              MaxDistOffset:1][         4:0] rank_o,
    input  logic [                          4:0]               value_rank_i,
    input  logic [                         12:0]               value_bits_i,
    output logic [                    DistW-1:0]               value_o
);

  `ABZ_ASSERT_RESET_SEEN
  localparam int unsigned SymW = 5;
  localparam int unsigned LimitW = MaxCodeBits + 1;

  typedef enum logic [1:0] {
    DtIdle,
    DtLimits,
    DtSort,
    DtDone
  } dt_state_e;

  dt_state_e                                state_q;
  err_e                                     err_q;
  logic      [             3:0]             len_q;
  logic      [      SpaceW-1:0]             first_q;
  logic      [          SymW:0]             offs_run_q;
  logic      [   MaxCodeBits:1][    SymW:0] next_rank_q;
  logic      [          SymW:0]             sym_q;
  logic      [   MaxCodeBits:1][LimitW-1:0] limit_q;
  logic      [   MaxCodeBits:1][LimitW-1:0] index_base_q;
  // Flops, as every offset decoder reads the rank arrays in the same cycle
  logic      [NumDistFixed-1:0][  SymW-1:0] sorted_q;
  logic      [NumDistFixed-1:0][       4:0] total_q;
  logic      [NumDistFixed-1:0]             usable_q;

  logic      [      SpaceW-1:0]             first_plus;
  logic                                     kraft_over;
  logic                                     kraft_under;
  logic      [             3:0]             sym_len;

  always_comb begin
    first_plus = first_q + SpaceW'(counts_i[len_q]);
    kraft_over = first_plus > SpaceW'(1 << MaxCodeBits);
    kraft_under = (first_plus < SpaceW'(1 << MaxCodeBits)) && (first_plus != '0) &&
                  !((first_plus == SpaceW'(1 << (MaxCodeBits - 1))) &&
                    (counts_i[1] == DistCntW'(1)));
    sym_len = lens_i[sym_q[SymW-1:0]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= DtIdle;
      err_q        <= ErrNone;
      len_q        <= 4'd1;
      first_q      <= '0;
      offs_run_q   <= '0;
      next_rank_q  <= '0;
      sym_q        <= '0;
      limit_q      <= '0;
      index_base_q <= '0;
      sorted_q     <= '0;
      total_q      <= '0;
      usable_q     <= '0;
    end else if (start_i) begin
      state_q    <= DtLimits;
      err_q      <= ErrNone;
      len_q      <= 4'd1;
      first_q    <= '0;
      offs_run_q <= '0;
      sym_q      <= '0;
    end else begin
      unique case (state_q)
        DtLimits: begin
          // Limits saturate, which only matters for sets already rejected
          limit_q[len_q]      <= (first_plus > SpaceW'(1 << MaxCodeBits)) ?
                                 LimitW'(1 << MaxCodeBits) : LimitW'(first_plus);
          index_base_q[len_q] <= LimitW'(offs_run_q) - LimitW'(first_q);
          next_rank_q[len_q] <= offs_run_q;
          offs_run_q <= offs_run_q + (SymW + 1)'(counts_i[len_q]);
          first_q <= first_plus << 1;
          len_q <= len_q + 4'd1;
          if (len_q == 4'(MaxCodeBits)) begin
            state_q <= DtSort;
            err_q   <= kraft_over ? ErrDistOversub : (kraft_under ? ErrDistIncompl : ErrNone);
          end
        end
        DtSort: begin
          if (sym_len != 4'd0) begin
            sorted_q[next_rank_q[sym_len][SymW-1:0]] <= sym_q[SymW-1:0];
            total_q[next_rank_q[sym_len][SymW-1:0]] <= 5'(sym_len) + 5'(dist_extra(
                sym_q[SymW-1:0]
            ));
            usable_q[next_rank_q[sym_len][SymW-1:0]] <= sym_q < (SymW + 1)'(NumDist);
            next_rank_q[sym_len] <= next_rank_q[sym_len] + 1'b1;
          end
          sym_q <= sym_q + 1'b1;
          if (sym_q == (SymW + 1)'(NumDistFixed - 1)) state_q <= DtDone;
        end
        default: ;
      endcase
    end
  end

  assign done_o = (state_q == DtDone);
  assign err_o  = err_q;

  // Size a distance at every offset it can start at. Only the bit count and the symbol check
  // are formed here, because the value is needed one cycle later and only at one offset.
  for (genvar o = 1; o <= MaxDistOffset; o++) begin : gen_offset
    logic [MaxCodeBits-1:0] bits;
    logic                   valid;
    logic [            3:0] code_len;
    logic [       SymW-1:0] rank;
    logic [       SymW-1:0] unused_sym;

    assign bits = window_i[o+:MaxCodeBits];

    abz_inf_canon #(
        .MaxLen (MaxCodeBits),
        .NumSyms(NumDistFixed),
        .SymW   (SymW)
    ) u_canon (
        .bits_i      (bits),
        .limit_i     (limit_q),
        .index_base_i(index_base_q),
        .sorted_i    (sorted_q),
        .valid_o     (valid),
        .len_o       (code_len),
        .rank_o      (rank),
        .sym_o       (unused_sym)
    );

    // The bit count takes the code length and extra bits of the rank straight from total_q,
    // because it lies on the decoder's one-cycle loop
    always_comb begin
      ok_o[o]   = valid && usable_q[rank];
      step_o[o] = ConsumeW'(o) + (valid ? ConsumeW'(total_q[rank]) : ConsumeW'(1));
      len_o[o]  = code_len;
      rank_o[o] = rank;
    end

    `ABZ_ASSERT(DtabStepMatches_A,
                done_o && err_q == ErrNone && valid |->
                step_o[o] == ConsumeW'(o) + ConsumeW'(code_len) + ConsumeW'(dist_extra(
                    sorted_q[rank]
                )))
  end

  // Distance of one rank from the bits that follow its code
  always_comb begin
    logic [SymW-1:0] sym;
    logic [    12:0] mask;
    sym     = sorted_q[value_rank_i];
    mask    = (13'd1 << dist_extra(sym)) - 13'd1;
    value_o = dist_base(sym) + DistW'(value_bits_i & mask);
  end

  // Checks
  `ABZ_ASSERT_KNOWN(DtabStateKnown_A, state_q)

endmodule
