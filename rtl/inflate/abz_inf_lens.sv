// Code lengths and their counts

`include "abz_assert.svh"

module abz_inf_lens
  import abz_pkg::*;
  import abz_inflate_pkg::*;
#(
    parameter int unsigned ClLanes = ClPerCycle
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    clear_i,
    input  logic                                    fixed_i,
    input  logic [               8:0]               nlen_i,
    input  logic [       ClLanes-1:0]               wr_valid_i,
    input  logic [       ClLanes-1:0][         9:0] wr_start_i,
    input  logic [       ClLanes-1:0][         7:0] wr_count_i,
    input  logic [       ClLanes-1:0][         3:0] wr_value_i,
    output logic [NumLitLenFixed-1:0][         3:0] ll_len_o,
    output logic [  NumDistFixed-1:0][         3:0] d_len_o,
    output logic [     MaxCodeBits:1][  LlCntW-1:0] ll_cnt_o,
    output logic [     MaxCodeBits:1][DistCntW-1:0] d_cnt_o
);

  `ABZ_ASSERT_RESET_SEEN
  logic [  ClLanes-1:0][         9:0] wr_stop;
  logic [MaxCodeBits:1][  LlCntW-1:0] ll_add;
  logic [MaxCodeBits:1][DistCntW-1:0] d_add;

  // Writes, cleared before a dynamic header or loaded with the fixed code
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ll_len_o <= '0;
      d_len_o  <= '0;
      ll_cnt_o <= '0;
      d_cnt_o  <= '0;
    end else if (clear_i) begin
      ll_len_o <= '0;
      d_len_o  <= '0;
      ll_cnt_o <= '0;
      d_cnt_o  <= '0;
    end else if (fixed_i) begin
      for (int unsigned s = 0; s < NumLitLenFixed; s++) begin
        ll_len_o[s] <= (s < 144) ? 4'd8 : ((s < 256) ? 4'd9 : ((s < 280) ? 4'd7 : 4'd8));
      end
      d_len_o     <= {NumDistFixed{4'd5}};
      ll_cnt_o    <= '0;
      d_cnt_o     <= '0;
      ll_cnt_o[7] <= LlCntW'(24);
      ll_cnt_o[8] <= LlCntW'(152);
      ll_cnt_o[9] <= LlCntW'(112);
      d_cnt_o[5]  <= DistCntW'(NumDistFixed);
    end else begin
      for (int unsigned w = 0; w < ClLanes; w++) begin
        if (wr_valid_i[w] && wr_value_i[w] != 4'd0) begin
          for (int unsigned s = 0; s < NumLitLen; s++) begin
            if (10'(s) >= wr_start_i[w] && 10'(s) < wr_stop[w] && 10'(s) < 10'(nlen_i)) begin
              ll_len_o[s] <= wr_value_i[w];
            end
          end
          for (int unsigned s = 0; s < NumDist; s++) begin
            if (10'(s) + 10'(nlen_i) >= wr_start_i[w] && 10'(s) + 10'(nlen_i) < wr_stop[w]) begin
              d_len_o[s] <= wr_value_i[w];
            end
          end
        end
      end
      for (int unsigned l = 1; l <= MaxCodeBits; l++) begin
        ll_cnt_o[l] <= ll_cnt_o[l] + ll_add[l];
        d_cnt_o[l]  <= d_cnt_o[l] + d_add[l];
      end
    end
  end

  // Count increments of this cycle's writes
  always_comb begin
    ll_add = '0;
    d_add  = '0;
    for (int unsigned w = 0; w < ClLanes; w++) begin
      logic [9:0] ll_part;
      wr_stop[w] = wr_start_i[w] + 10'(wr_count_i[w]);
      if (wr_start_i[w] >= 10'(nlen_i)) ll_part = '0;
      else if (wr_stop[w] > 10'(nlen_i)) ll_part = 10'(nlen_i) - wr_start_i[w];
      else ll_part = 10'(wr_count_i[w]);
      if (wr_valid_i[w] && wr_value_i[w] != 4'd0) begin
        ll_add[wr_value_i[w]] = ll_add[wr_value_i[w]] + LlCntW'(ll_part);
        d_add[wr_value_i[w]]  = d_add[wr_value_i[w]] + DistCntW'(10'(wr_count_i[w]) - ll_part);
      end
    end
  end

  // Checks
  `ABZ_ASSERT(LensOneSource_A, !(clear_i && fixed_i))
  `ABZ_ASSERT(LensWritesInRange_A, wr_valid_i[0] |-> wr_start_i[0] < 10'(nlen_i) + 10'(NumDist))
  `ABZ_ASSERT(LensCountBound_A, ll_cnt_o[1] <= LlCntW'(NumLitLenFixed))

endmodule
