// Deflate bit writer

class abz_bit_writer;

  byte unsigned bytes[$];
  longint unsigned acc;
  int unsigned acc_bits;

  function new();
    clear();
  endfunction

  function void clear();
    bytes.delete();
    acc      = 0;
    acc_bits = 0;
  endfunction

  // Append count bits of value, least significant bit first
  function void put(longint unsigned value, int unsigned count);
    if (count == 0) return;
    acc |= (value & ((64'd1 << count) - 1)) << acc_bits;
    acc_bits += count;
    while (acc_bits >= 8) begin
      bytes.push_back(8'(acc));
      acc >>= 8;
      acc_bits -= 8;
    end
  endfunction

  // Append a Huffman code, most significant code bit first
  function void put_code(int unsigned code, int unsigned len);
    put(longint'(abz_reverse_bits(code, len)), len);
  endfunction

  // Fill with zero bits up to the next byte boundary
  function void align();
    if (acc_bits != 0) put(0, 8 - acc_bits);
  endfunction

  function void put_byte(byte unsigned value);
    put(longint'(value), 8);
  endfunction

  // Bits written into the current partial byte
  function int unsigned bit_pos();
    return acc_bits;
  endfunction

  function longint unsigned total_bits();
    return longint'(bytes.size()) * 8 + longint'(acc_bits);
  endfunction

endclass
