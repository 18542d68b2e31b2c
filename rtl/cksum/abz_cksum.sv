// CRC-32 and Adler-32 unit

module abz_cksum
  import abz_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        clear_i,
    input  logic [31:0] crc32_seed_i,
    input  logic [31:0] adler32_seed_i,
    input  logic        valid_i,
    input  logic [63:0] data_i,
    input  logic [ 3:0] nbytes_i,
    output logic [31:0] crc32_o,
    output logic [31:0] adler32_o
);

  abz_crc32 u_crc32 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_i),
      .seed_i  (crc32_seed_i),
      .valid_i (valid_i),
      .data_i  (data_i),
      .nbytes_i(nbytes_i),
      .crc32_o (crc32_o)
  );

  abz_adler32 u_adler32 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear_i),
      .seed_i   (adler32_seed_i),
      .valid_i  (valid_i),
      .data_i   (data_i),
      .nbytes_i (nbytes_i),
      .adler32_o(adler32_o)
  );

endmodule
