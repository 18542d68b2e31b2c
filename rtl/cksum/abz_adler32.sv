// Adler-32 unit

`include "abz_assert.svh"

module abz_adler32
  import abz_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        clear_i,
    input  logic [31:0] seed_i,
    input  logic        valid_i,
    input  logic [63:0] data_i,
    input  logic [ 3:0] nbytes_i,
    output logic [31:0] adler32_o
);

  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned WordBytes = 8;
  localparam int unsigned AdlerMod = 65521;
  localparam int unsigned AdlerW = 17;
  localparam int unsigned SumW = 12;
  localparam int unsigned WeightedW = 14;

  typedef logic [AdlerW-1:0] adler_t;

  // Fold 2^16 into 15, which keeps a value under 2^17
  function automatic adler_t adler_fold(input logic [20:0] value);
    return adler_t'(value[15:0]) + adler_t'({value[20:16], 4'd0}) - adler_t'(value[20:16]);
  endfunction

  // Reduce a folded value below the modulus
  function automatic logic [15:0] adler_final(input adler_t value);
    adler_t reduced;
    reduced = value;
    if (reduced >= adler_t'(AdlerMod)) reduced = reduced - adler_t'(AdlerMod);
    if (reduced >= adler_t'(AdlerMod)) reduced = reduced - adler_t'(AdlerMod);
    return reduced[15:0];
  endfunction

  // Input stage
  logic                 clear_q;
  logic [         31:0] seed_q;
  logic                 valid_q;
  logic [          3:0] nbytes_q;
  logic [     SumW-1:0] sum_q;
  logic [WeightedW-1:0] weighted_q;

  logic [         63:0] aligned;
  logic [          3:0] nbytes_clamped;
  logic [     SumW-1:0] sum_d;
  logic [WeightedW-1:0] weighted_d;

  // Right-align the bytes so leading zeros stand in for absent bytes
  always_comb begin
    nbytes_clamped = (nbytes_i > 4'(WordBytes)) ? 4'(WordBytes) : nbytes_i;
    aligned        = data_i << (8 * (4'(WordBytes) - nbytes_clamped));
    sum_d          = '0;
    weighted_d     = '0;
    for (int unsigned p = 0; p < WordBytes; p++) begin
      sum_d      = sum_d + SumW'(aligned[8*p+:8]);
      weighted_d = weighted_d + WeightedW'(aligned[8*p+:8]) * WeightedW'(WordBytes - p);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q    <= 1'b0;
      seed_q     <= '0;
      valid_q    <= 1'b0;
      nbytes_q   <= '0;
      sum_q      <= '0;
      weighted_q <= '0;
    end else begin
      clear_q <= clear_i;
      if (clear_i) seed_q <= seed_i;
      valid_q <= valid_i;
      if (valid_i) begin
        nbytes_q   <= nbytes_clamped;
        sum_q      <= sum_d;
        weighted_q <= weighted_d;
      end
    end
  end

  // Running sums
  adler_t        a_q;
  adler_t        a_d;
  adler_t        a_base;
  adler_t        b_q;
  adler_t        b_d;
  adler_t        b_base;
  logic   [20:0] b_sum;

  // Add the word to both sums
  always_comb begin
    a_base = clear_q ? adler_t'(seed_q[15:0]) : a_q;
    b_base = clear_q ? adler_t'(seed_q[31:16]) : b_q;

    b_sum  = 21'(b_base) + 21'(a_base) * 21'(nbytes_q) + 21'(weighted_q);
    a_d    = a_base;
    b_d    = b_base;
    if (valid_q) begin
      a_d = adler_fold(21'(a_base) + 21'(sum_q));
      b_d = adler_fold(b_sum);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_q <= adler_t'(1);
      b_q <= '0;
    end else begin
      a_q <= a_d;
      b_q <= b_d;
    end
  end

  assign adler32_o = {adler_final(b_q), adler_final(a_q)};

  // Checks
  `ABZ_ASSERT_KNOWN(AdlerValidKnown_A, valid_i)
  `ABZ_ASSERT(AdlerNbytesRange_A, valid_i |-> nbytes_i <= 4'(WordBytes))
  `ABZ_ASSERT(AdlerBound_A, a_q < adler_t'(2 * AdlerMod) && b_q < adler_t'(2 * AdlerMod))

endmodule
