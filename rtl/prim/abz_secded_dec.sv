// SECDED decoder

module abz_secded_dec #(
    parameter  int unsigned DataW = 64,
    localparam int unsigned HammW = abz_secded_pkg::hamming_width(DataW),
    localparam int unsigned CodeW = DataW + HammW + 1
) (
    input  logic [CodeW-1:0] code_i,
    output logic [DataW-1:0] data_o,
    output logic             corrected_o,
    output logic             uncorrectable_o
);

  logic [DataW-1:0] data_in;
  logic [HammW-1:0] hamming_in;
  logic [HammW-1:0] syndrome;
  logic             parity_odd;

  assign data_in    = code_i[DataW-1:0];
  assign hamming_in = code_i[DataW+:HammW];
  assign parity_odd = ^code_i;

  // Recompute the check bits
  for (genvar check = 0; check < HammW; check++) begin : g_check
    localparam logic [DataW-1:0] Mask = DataW'(abz_secded_pkg::check_mask(DataW, check));
    assign syndrome[check] = hamming_in[check] ^ (^(data_in & Mask));
  end

  // Flip the data bit the syndrome points at
  for (genvar bit_idx = 0; bit_idx < DataW; bit_idx++) begin : g_fix
    localparam logic [HammW-1:0] Position = HammW'(abz_secded_pkg::data_position(bit_idx));
    assign data_o[bit_idx] = data_in[bit_idx] ^ (parity_odd && (syndrome == Position));
  end

  // Odd parity means one flipped bit, even parity with a syndrome means two
  assign corrected_o     = parity_odd;
  assign uncorrectable_o = !parity_odd && (syndrome != '0);

endmodule
