// Deflate symbol tables and code functions

// Reverse the low len bits of value
function automatic int unsigned abz_reverse_bits(int unsigned value, int unsigned len);
  int unsigned result = 0;
  for (int unsigned i = 0; i < len; i++) begin
    result = (result << 1) | ((value >> i) & 1);
  end
  return result;
endfunction

// Length symbols 257..285
localparam int unsigned LenBase[29] = '{
    3,
    4,
    5,
    6,
    7,
    8,
    9,
    10,
    11,
    13,
    15,
    17,
    19,
    23,
    27,
    31,
    35,
    43,
    51,
    59,
    67,
    83,
    99,
    115,
    131,
    163,
    195,
    227,
    258
};
localparam int unsigned LenExtra[29] = '{
    0,
    0,
    0,
    0,
    0,
    0,
    0,
    0,
    1,
    1,
    1,
    1,
    2,
    2,
    2,
    2,
    3,
    3,
    3,
    3,
    4,
    4,
    4,
    4,
    5,
    5,
    5,
    5,
    0
};

// Distance codes 0..29
localparam int unsigned DistBase[30] = '{
    1,
    2,
    3,
    4,
    5,
    7,
    9,
    13,
    17,
    25,
    33,
    49,
    65,
    97,
    129,
    193,
    257,
    385,
    513,
    769,
    1025,
    1537,
    2049,
    3073,
    4097,
    6145,
    8193,
    12289,
    16385,
    24577
};
localparam int unsigned DistExtra[30] = '{
    0,
    0,
    0,
    0,
    1,
    1,
    2,
    2,
    3,
    3,
    4,
    4,
    5,
    5,
    6,
    6,
    7,
    7,
    8,
    8,
    9,
    9,
    10,
    10,
    11,
    11,
    12,
    12,
    13,
    13
};

// Order of the code-length code lengths in a dynamic header
localparam int unsigned ClOrder[19] = '{
    16,
    17,
    18,
    0,
    8,
    7,
    9,
    6,
    10,
    5,
    11,
    4,
    12,
    3,
    13,
    2,
    14,
    1,
    15
};

// Map a match length to its symbol index 0..28 (symbol 257 + index)
function automatic int unsigned abz_len_index(int unsigned len);
  for (int i = 28; i >= 0; i--) begin
    if (len >= LenBase[i]) return i;
  end
  return 0;
endfunction

// Map a distance to its code 0..29
function automatic int unsigned abz_dist_code(int unsigned distance);
  for (int i = 29; i >= 0; i--) begin
    if (distance >= DistBase[i]) return i;
  end
  return 0;
endfunction

// Fixed literal/length code length
function automatic int unsigned abz_fixed_ll_len(int unsigned sym);
  if (sym < 144) return 8;
  if (sym < 256) return 9;
  if (sym < 280) return 7;
  return 8;
endfunction

// Build canonical codes from lengths (code value, first bit is the most significant)
function automatic void abz_canonical_codes(input int unsigned lens[], ref int unsigned codes[]);
  int unsigned bl_count [16];
  int unsigned next_code[16];
  int unsigned code = 0;
  codes = new[lens.size()];
  foreach (bl_count[i]) bl_count[i] = 0;
  foreach (lens[i]) if (lens[i] != 0) bl_count[lens[i]]++;
  for (int bits = 1; bits < 16; bits++) begin
    code            = (code + bl_count[bits-1]) << 1;
    next_code[bits] = code;
  end
  foreach (lens[i]) begin
    codes[i] = 0;
    if (lens[i] != 0) begin
      codes[i] = next_code[lens[i]];
      next_code[lens[i]]++;
    end
  end
endfunction
