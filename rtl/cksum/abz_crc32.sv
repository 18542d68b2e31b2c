// CRC-32 unit

`include "abz_assert.svh"

module abz_crc32
  import abz_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        clear_i,
    input  logic [31:0] seed_i,
    input  logic        valid_i,
    input  logic [63:0] data_i,
    input  logic [ 3:0] nbytes_i,
    output logic [31:0] crc32_o
);

  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned WordBytes = 8;
  localparam logic [31:0] CrcPoly = 32'hedb88320;
  localparam logic [31:0] CrcInit = 32'hffffffff;

  // Reflected CRC over whole bytes, no inversion
  function automatic logic [31:0] crc_raw(input logic [31:0] state, input logic [63:0] word,
                                          input int unsigned nbytes);
    logic [31:0] crc;
    crc = state;
    for (int unsigned b = 0; b < nbytes; b++) begin
      crc = crc ^ {24'd0, word[8*b+:8]};
      for (int unsigned i = 0; i < 8; i++) begin
        crc = crc[0] ? ((crc >> 1) ^ CrcPoly) : (crc >> 1);
      end
    end
    return crc;
  endfunction

  // Input stage
  logic        clear_q;
  logic [31:0] seed_q;
  logic        valid_q;
  logic [ 3:0] nbytes_q;
  logic [31:0] crc_data_q;

  logic [63:0] aligned;
  logic [ 3:0] nbytes_clamped;
  logic [31:0] crc_data_d;

  // Right-align the bytes so leading zeros stand in for absent bytes
  always_comb begin
    nbytes_clamped = (nbytes_i > 4'(WordBytes)) ? 4'(WordBytes) : nbytes_i;
    aligned        = data_i << (8 * (4'(WordBytes) - nbytes_clamped));
    crc_data_d     = crc_raw(32'd0, aligned, WordBytes);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q    <= 1'b0;
      seed_q     <= '0;
      valid_q    <= 1'b0;
      nbytes_q   <= '0;
      crc_data_q <= '0;
    end else begin
      clear_q <= clear_i;
      if (clear_i) seed_q <= seed_i;
      valid_q <= valid_i;
      if (valid_i) begin
        nbytes_q   <= nbytes_clamped;
        crc_data_q <= crc_data_d;
      end
    end
  end

  // Running state
  logic [31:0] crc_q;
  logic [31:0] crc_d;
  logic [31:0] crc_base;
  logic [31:0] crc_shifted;

  // Advance the state over nbytes zero bytes
  always_comb begin
    crc_base    = clear_q ? ~seed_q : crc_q;

    crc_shifted = crc_base;
    for (int unsigned n = 0; n <= WordBytes; n++) begin
      if (nbytes_q == 4'(n)) crc_shifted = crc_raw(crc_base, 64'd0, n);
    end

    crc_d = crc_base;
    if (valid_q) crc_d = crc_shifted ^ crc_data_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) crc_q <= CrcInit;
    else crc_q <= crc_d;
  end

  assign crc32_o = ~crc_q;

  // Checks
  `ABZ_ASSERT_KNOWN(CrcValidKnown_A, valid_i)
  `ABZ_ASSERT(CrcNbytesRange_A, valid_i |-> nbytes_i <= 4'(WordBytes))

endmodule
