// SECDED code geometry

package abz_secded_pkg;

  localparam int unsigned MaxDataW = 1024;

  typedef logic [MaxDataW-1:0] mask_t;

  // Count the Hamming check bits for a data width
  function automatic int unsigned hamming_width(int unsigned data_width);
    int unsigned checks = 1;
    while ((1 << checks) < (data_width + checks + 1)) begin
      checks++;
    end
    return checks;
  endfunction

  // Give the Hamming position of a data bit, skipping powers of two
  function automatic int unsigned data_position(int unsigned data_index);
    int unsigned position = 3;
    int unsigned seen = 0;
    for (int unsigned step = 0; step < 2 * MaxDataW; step++) begin
      if ((position & (position - 1)) != 0) begin
        if (seen == data_index) begin
          return position;
        end
        seen++;
      end
      position++;
    end
    return 0;
  endfunction

  // Mark the data bits a check bit covers
  function automatic mask_t check_mask(int unsigned data_width, int unsigned check);
    mask_t mask = '0;
    for (int unsigned bit_idx = 0; bit_idx < data_width; bit_idx++) begin
      mask[bit_idx] = ((data_position(bit_idx) >> check) & 1) != 0;
    end
    return mask;
  endfunction

  // Count the codeword bits for a data width
  function automatic int unsigned code_width(int unsigned data_width);
    return data_width + hamming_width(data_width) + 1;
  endfunction

endpackage
