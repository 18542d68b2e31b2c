// CRC-32 and Adler-32

class abz_checksum;

  static int unsigned crc_table[256];
  static bit table_ready = 0;

  static function void build_table();
    for (int unsigned n = 0; n < 256; n++) begin
      int unsigned c = n;
      for (int k = 0; k < 8; k++) c = c[0] ? (32'hedb88320 ^ (c >> 1)) : (c >> 1);
      crc_table[n] = c;
    end
    table_ready = 1;
  endfunction

  static function int unsigned crc32(input byte unsigned data[]);
    return crc32_update(0, data);
  endfunction

  // Continue a CRC-32 from an earlier value, as zlib's crc32(crc, buf, len)
  static function int unsigned crc32_update(input int unsigned seed, input byte unsigned data[]);
    int unsigned c = ~seed;
    if (!table_ready) build_table();
    foreach (data[i]) c = crc_table[8'(c)^data[i]] ^ (c >> 8);
    return ~c;
  endfunction

  static function int unsigned adler32(input byte unsigned data[]);
    return adler32_update(1, data);
  endfunction

  // Reduce every 4,096 bytes, well inside the 5,552-byte bound that keeps the sums in 32 bits
  static function int unsigned adler32_update(input int unsigned seed, input byte unsigned data[]);
    int unsigned a = seed & 32'hffff;
    int unsigned b = seed >> 16;
    foreach (data[i]) begin
      a += 32'(data[i]);
      b += a;
      if ((i & 4095) == 4095) begin
        a %= 65521;
        b %= 65521;
      end
    end
    a %= 65521;
    b %= 65521;
    return (b << 16) | a;
  endfunction

endclass
