// Saved history Adler-32

module abz_lz_save_sum
  import abz_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  logic                valid_i,
    input  logic [AxiDataW-1:0] data_i,
    input  logic [BeatCntW-1:0] nbytes_i,
    output logic                busy_o,
    output logic [        31:0] adler32_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned AdlerMod = 65521;
  localparam int unsigned AdlerW = 17;
  localparam int unsigned HalfBytes = BeatBytes / 2;
  localparam int unsigned SumW = $clog2(BeatBytes * 255 + 1);
  localparam int unsigned WeightedW = $clog2(BeatBytes * (BeatBytes + 1) / 2 * 255 + 1);
  localparam int unsigned WideW = 23;

  typedef logic [AdlerW-1:0] adler_t;

  // Fold 2^16 into 15, which keeps a value under 2^17
  function automatic adler_t adler_fold(input logic [WideW-1:0] value);
    return adler_t'(value[15:0]) + adler_t'({value[WideW-1:16], 4'd0})
         - adler_t'(value[WideW-1:16]);
  endfunction

  function automatic logic [15:0] adler_final(input adler_t value);
    adler_t reduced;
    reduced = value;
    if (reduced >= adler_t'(AdlerMod)) reduced = reduced - adler_t'(AdlerMod);
    if (reduced >= adler_t'(AdlerMod)) reduced = reduced - adler_t'(AdlerMod);
    return reduced[15:0];
  endfunction

  // Right-align the bytes, so leading zeros stand in for absent bytes
  logic                align_valid_q;
  logic [AxiDataW-1:0] align_q;
  logic [BeatCntW-1:0] align_nbytes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_valid_q  <= 1'b0;
      align_q        <= '0;
      align_nbytes_q <= '0;
    end else begin
      align_valid_q <= valid_i;
      if (valid_i) begin
        align_q        <= data_i << (8 * (BeatBytes - 32'(nbytes_i)));
        align_nbytes_q <= nbytes_i;
      end
    end
  end

  // Sum each half, plain and weighted by the distance to the end of the beat
  logic                 part_valid_q;
  logic [ BeatCntW-1:0] part_nbytes_q;
  logic [     SumW-1:0] sum_lo;
  logic [     SumW-1:0] sum_hi;
  logic [WeightedW-1:0] weighted_lo;
  logic [WeightedW-1:0] weighted_hi;
  logic [     SumW-1:0] sum_lo_q;
  logic [     SumW-1:0] sum_hi_q;
  logic [WeightedW-1:0] weighted_lo_q;
  logic [WeightedW-1:0] weighted_hi_q;

  always_comb begin
    sum_lo      = '0;
    sum_hi      = '0;
    weighted_lo = '0;
    weighted_hi = '0;
    for (int unsigned p = 0; p < HalfBytes; p++) begin
      sum_lo = sum_lo + SumW'(align_q[8*p+:8]);
      sum_hi = sum_hi + SumW'(align_q[8*(p+HalfBytes)+:8]);
      weighted_lo = weighted_lo + WeightedW'(align_q[8*p+:8]) * WeightedW'(BeatBytes - p);
      weighted_hi = weighted_hi + WeightedW'(align_q[8*(p+HalfBytes)+:8]) * WeightedW'(HalfBytes - p);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q  <= 1'b0;
      part_nbytes_q <= '0;
      sum_lo_q      <= '0;
      sum_hi_q      <= '0;
      weighted_lo_q <= '0;
      weighted_hi_q <= '0;
    end else begin
      part_valid_q <= align_valid_q;
      if (align_valid_q) begin
        part_nbytes_q <= align_nbytes_q;
        sum_lo_q      <= sum_lo;
        sum_hi_q      <= sum_hi;
        weighted_lo_q <= weighted_lo;
        weighted_hi_q <= weighted_hi;
      end
    end
  end

  // Add the beat to both running sums
  adler_t             a_q;
  adler_t             b_q;
  logic   [WideW-1:0] a_sum;
  logic   [WideW-1:0] b_sum;

  assign a_sum = WideW'(a_q) + WideW'(sum_lo_q) + WideW'(sum_hi_q);
  assign b_sum = WideW'(b_q) + WideW'(a_q) * WideW'(part_nbytes_q) + WideW'(weighted_lo_q)
               + WideW'(weighted_hi_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_q <= adler_t'(1);
      b_q <= '0;
    end else if (clear_i) begin
      a_q <= adler_t'(1);
      b_q <= '0;
    end else if (part_valid_q) begin
      a_q <= adler_fold(a_sum);
      b_q <= adler_fold(b_sum);
    end
  end

  assign busy_o    = align_valid_q || part_valid_q;
  assign adler32_o = {adler_final(b_q), adler_final(a_q)};

  `ABZ_ASSERT(NbytesRange_A, valid_i |-> nbytes_i <= BeatCntW'(BeatBytes))
  `ABZ_COVER(SumShortBeat_C, valid_i && nbytes_i != '0 && nbytes_i < BeatCntW'(BeatBytes))
  `ABZ_COVER(SumEmptySave_C, valid_i && nbytes_i == '0)
  `ABZ_ASSERT(SumBound_A, a_q < adler_t'(2 * AdlerMod) && b_q < adler_t'(2 * AdlerMod))

endmodule
