// SECDED encoder

module abz_secded_enc #(
    parameter  int unsigned DataW = 64,
    localparam int unsigned HammW = abz_secded_pkg::hamming_width(DataW),
    localparam int unsigned CodeW = DataW + HammW + 1
) (
    input  logic [DataW-1:0] data_i,
    output logic [CodeW-1:0] code_o
);

  logic [HammW-1:0] hamming;

  // Compute each check bit over the data positions it covers
  for (genvar check = 0; check < HammW; check++) begin : g_check
    localparam logic [DataW-1:0] Mask = DataW'(abz_secded_pkg::check_mask(DataW, check));
    assign hamming[check] = ^(data_i & Mask);
  end

  // Append the overall parity over data and check bits
  assign code_o = {^{hamming, data_i}, hamming, data_i};

endmodule
