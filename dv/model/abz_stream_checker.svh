// Compressed stream parser and invariant checker

// Structure of a parsed stream and a checked code
typedef struct {
  string           what;
  longint unsigned bit_pos;
} abz_stream_mark_t;

typedef struct {
  string           kind;
  int unsigned     used;
  int unsigned     max_len;
  longint unsigned kraft;
} abz_code_note_t;

class abz_stream_checker;

  // Limits applied to the streams under test
  int unsigned max_distance = WindowBytes;
  int unsigned max_out = 64 * 1024 * 1024;

  // Results of the last check
  string errors[$];
  int unsigned consumed;
  int unsigned stored_blocks;
  int unsigned fixed_blocks;
  int unsigned dynamic_blocks;
  int unsigned codes_checked;

  // Bit positions where the parser met each structure of the last stream
  abz_stream_mark_t marks[$];

  // Every code checked in the last stream, for reports
  abz_code_note_t code_notes[$];

  // Matches of the last stream by distance
  int unsigned distances[int unsigned];

  // Dictionary bytes ahead of the output while a stream is inflated
  protected int unsigned history;

  // Bit reader state
  protected byte unsigned src[];
  protected longint unsigned bit_index;
  protected bit overrun;

  // Canonical decode tables of one code
  typedef struct {
    int unsigned count[16];
    int unsigned symbol[$];
  } decoder_t;

  function void fail(string msg);
    errors.push_back(msg);
  endfunction

  function int unsigned distance_count(int unsigned distance);
    return distances.exists(distance) ? distances[distance] : 0;
  endfunction

  protected function void mark(string what);
    abz_stream_mark_t entry;
    entry.what = what;
    entry.bit_pos = bit_index;
    marks.push_back(entry);
  endfunction

  // Read count bits, least significant first
  protected function int unsigned get_bits(int unsigned count);
    int unsigned value = 0;
    for (int unsigned i = 0; i < count; i++) begin
      longint unsigned byte_index = bit_index >> 3;
      if (byte_index >= longint'(src.size())) begin
        overrun = 1;
        return value;
      end
      value |= 32'(src[byte_index][bit_index[2:0]]) << i;
      bit_index++;
    end
    return value;
  endfunction

  protected function void skip_to_byte();
    bit_index = (bit_index + 7) & ~64'd7;
  endfunction

  // Skip a zero-terminated header field
  protected function void skip_string();
    int unsigned value;
    do value = get_byte(); while (!overrun && value != 0);
  endfunction

  protected function int unsigned get_byte();
    return get_bits(8);
  endfunction

  // Check one code and build its decoder. kind names the code in messages.
  protected function bit build(input string kind, input int unsigned lens[],
                               input int unsigned limit, input bit must_be_complete,
                               output decoder_t dec);
    longint unsigned kraft = 0;
    int unsigned     used = 0;
    foreach (dec.count[i]) dec.count[i] = 0;
    dec.symbol.delete();
    foreach (lens[i]) begin
      if (lens[i] > limit) begin
        fail($sformatf(
             "%s code: symbol %0d has length %0d over the limit %0d", kind, i, lens[i], limit));
        return 0;
      end
      if (lens[i] != 0) begin
        dec.count[lens[i]]++;
        kraft += 64'd1 << (15 - lens[i]);
        used++;
      end
    end
    for (int unsigned len = 1; len < 16; len++) begin
      foreach (lens[i]) if (lens[i] == len) dec.symbol.push_back(i);
    end
    codes_checked++;
    begin
      abz_code_note_t note;
      note.kind = kind;
      note.used = used;
      note.kraft = kraft;
      note.max_len = 0;
      foreach (lens[i]) if (lens[i] > note.max_len) note.max_len = lens[i];
      code_notes.push_back(note);
    end

    // Two or more used symbols need a Kraft sum of exactly one
    if (kraft > (64'd1 << 15)) begin
      fail($sformatf("%s code over-subscribed (Kraft sum %0d/32768)", kind, kraft));
      return 0;
    end
    if ((used >= 2 || must_be_complete) && kraft != (64'd1 << 15)) begin
      fail($sformatf(
           "%s code incomplete with %0d used symbols (Kraft sum %0d/32768)", kind, used, kraft));
      return 0;
    end
    if (used == 1 && !must_be_complete && kraft != (64'd1 << 14)) begin
      fail($sformatf("%s code has one used symbol whose length is not 1", kind));
      return 0;
    end
    return 1;
  endfunction

  // Decode one symbol, or return -1
  protected function int decode(const ref decoder_t dec);
    int code = 0;
    int first = 0;
    int index = 0;
    for (int len = 1; len < 16; len++) begin
      int count;
      code |= get_bits(1);
      if (overrun) return -1;
      count = dec.count[len];
      if (code - first < count) return dec.symbol[index+code-first];
      index += count;
      first += count;
      first <<= 1;
      code <<= 1;
    end
    return -1;
  endfunction

  // Decode the symbols of one Huffman block
  protected function bit inflate_codes(const ref decoder_t ll, const ref decoder_t dist_dec,
                                       ref byte unsigned out[$]);
    forever begin
      int sym = decode(ll);
      if (sym < 0) begin
        fail(overrun ? "truncated in a Huffman block" : "undecodable literal/length code");
        return 0;
      end
      if (sym < 256) begin
        out.push_back(8'(sym));
      end else if (sym == 256) begin
        return 1;
      end else begin
        int unsigned len;
        int unsigned distance;
        int          dsym;
        if (sym > 285) begin
          fail($sformatf("literal/length symbol %0d", sym));
          return 0;
        end
        len  = LenBase[sym-257] + get_bits(LenExtra[sym-257]);
        dsym = decode(dist_dec);
        if (dsym < 0) begin
          fail(overrun ? "truncated in a Huffman block" : "undecodable distance code");
          return 0;
        end
        if (dsym > 29) begin
          fail($sformatf("distance symbol %0d", dsym));
          return 0;
        end
        distance = DistBase[dsym] + get_bits(DistExtra[dsym]);
        if (overrun) begin
          fail("truncated in a Huffman block");
          return 0;
        end
        if (distance > out.size()) begin
          fail($sformatf("distance %0d beyond the %0d bytes produced and %0d of dictionary",
                         distance, out.size() - history, history));
          return 0;
        end
        if (distance > max_distance) begin
          fail($sformatf("distance %0d beyond the %0d-byte window", distance, max_distance));
          return 0;
        end
        if (distances.exists(distance)) distances[distance]++;
        else distances[distance] = 1;
        for (int unsigned k = 0; k < len; k++) out.push_back(out[out.size()-distance]);
      end
      if (out.size() - history > max_out) begin
        fail("output too long");
        return 0;
      end
    end
  endfunction

  // Parse a dynamic block header and build its codes
  protected function bit read_dynamic(output decoder_t ll, output decoder_t dist_dec);
    int unsigned hlit = get_bits(5) + 257;
    int unsigned hdist = get_bits(5) + 1;
    int unsigned hclen = get_bits(4) + 4;
    int unsigned cl_lens                  [] = new[19];
    int unsigned lens                     [] = new[hlit + hdist];
    int unsigned ll_lens                  [];
    int unsigned dist_lens                [];
    decoder_t    cl;
    int unsigned filled = 0;

    if (hlit > 286 || hdist > 30) begin
      fail($sformatf("HLIT %0d or HDIST %0d out of range", hlit, hdist));
      return 0;
    end
    foreach (cl_lens[i]) cl_lens[i] = 0;
    for (int unsigned i = 0; i < hclen; i++) cl_lens[ClOrder[i]] = get_bits(3);
    if (overrun) begin
      fail("truncated in a dynamic header");
      return 0;
    end
    if (!build("code-length", cl_lens, MaxClCodeBits, 1, cl)) return 0;

    // Read the run-length coded lengths
    while (filled < hlit + hdist) begin
      int          sym = decode(cl);
      int unsigned repeat_len = 0;
      int unsigned repeat_count = 0;
      if (sym < 0) begin
        fail(overrun ? "truncated in a dynamic header" : "undecodable code-length code");
        return 0;
      end
      if (sym < 16) begin
        lens[filled++] = sym;
        continue;
      end
      if (sym == 16) begin
        if (filled == 0) begin
          fail("repeat code 16 with no previous length");
          return 0;
        end
        repeat_len   = lens[filled-1];
        repeat_count = 3 + get_bits(2);
      end else if (sym == 17) begin
        repeat_count = 3 + get_bits(3);
      end else begin
        repeat_count = 11 + get_bits(7);
      end
      if (filled + repeat_count > hlit + hdist) begin
        fail("code-length repeat runs past the end");
        return 0;
      end
      repeat (repeat_count) lens[filled++] = repeat_len;
    end

    ll_lens   = new[hlit];
    dist_lens = new[hdist];
    foreach (ll_lens[i]) ll_lens[i] = lens[i];
    foreach (dist_lens[i]) dist_lens[i] = lens[hlit+i];
    if (ll_lens[EobSym] == 0) begin
      fail("no end-of-block code");
      return 0;
    end
    if (!build("literal/length", ll_lens, MaxCodeBits, 0, ll)) return 0;
    if (!build("distance", dist_lens, MaxCodeBits, 0, dist_dec)) return 0;
    return 1;
  endfunction

  // Build the fixed codes
  protected function void fixed_codes(output decoder_t ll, output decoder_t dist_dec);
    int unsigned ll_lens  [] = new[288];
    int unsigned dist_lens[] = new[30];
    foreach (ll_lens[i]) ll_lens[i] = abz_fixed_ll_len(i);
    foreach (dist_lens[i]) dist_lens[i] = 5;
    foreach (ll.count[i]) ll.count[i] = 0;
    foreach (dist_dec.count[i]) dist_dec.count[i] = 0;
    ll.symbol.delete();
    dist_dec.symbol.delete();
    foreach (ll_lens[i]) ll.count[ll_lens[i]]++;
    foreach (dist_lens[i]) dist_dec.count[dist_lens[i]]++;
    for (int unsigned len = 1; len < 16; len++) begin
      foreach (ll_lens[i]) if (ll_lens[i] == len) ll.symbol.push_back(i);
      foreach (dist_lens[i]) if (dist_lens[i] == len) dist_dec.symbol.push_back(i);
    end
  endfunction

  // Parse the raw deflate data starting at the current bit
  protected function bit inflate_raw(ref byte unsigned out[$]);
    bit final_block = 0;
    while (!final_block) begin
      int unsigned btype;
      mark("block header");
      final_block = get_bits(1) != 0;
      btype       = get_bits(2);
      if (overrun) begin
        fail("truncated at a block header");
        return 0;
      end
      case (btype)
        0: begin
          int unsigned len;
          int unsigned nlen;
          skip_to_byte();
          mark("stored LEN");
          len  = get_bits(16);
          nlen = get_bits(16);
          mark("stored data");
          if (overrun) begin
            fail("truncated in a stored header");
            return 0;
          end
          if (16'(len) != ~16'(nlen)) begin
            fail($sformatf("stored LEN %04h does not match NLEN %04h", len, nlen));
            return 0;
          end
          repeat (len) out.push_back(8'(get_byte()));
          if (overrun) begin
            fail("truncated in stored data");
            return 0;
          end
          stored_blocks++;
          mark("block end");
        end
        1: begin
          decoder_t ll;
          decoder_t dist_dec;
          fixed_codes(ll, dist_dec);
          mark("fixed codes");
          if (!inflate_codes(ll, dist_dec, out)) return 0;
          fixed_blocks++;
          mark("block end");
        end
        2: begin
          decoder_t ll;
          decoder_t dist_dec;
          mark("dynamic header");
          if (!read_dynamic(ll, dist_dec)) return 0;
          mark("dynamic codes");
          if (!inflate_codes(ll, dist_dec, out)) return 0;
          dynamic_blocks++;
          mark("block end");
        end
        default: begin
          fail("reserved block type 3");
          return 0;
        end
      endcase
    end
    return 1;
  endfunction

  // Parse a whole stream in the given framing, check it, and return the inflated bytes. A
  // dictionary is in force for a raw stream, and for a zlib stream that sets FDICT.
  function bit check(input byte unsigned stream[], input int framing, ref byte unsigned out[$],
                     input byte unsigned dict[] = {});
    byte unsigned data    [];
    int unsigned  trailer;
    bit           in_force = (framing == int'(FrameRaw)) && dict.size() != 0;
    bit           ok;
    errors.delete();
    consumed       = 0;
    stored_blocks  = 0;
    fixed_blocks   = 0;
    dynamic_blocks = 0;
    codes_checked  = 0;
    marks.delete();
    code_notes.delete();
    distances.delete();
    out.delete();
    src       = stream;
    bit_index = 0;
    overrun   = 0;
    history   = 0;

    // Parse the framing header
    if (framing == int'(FrameZlib)) begin
      int unsigned cmf = get_byte();
      int unsigned flg = get_byte();
      if (overrun || (cmf & 15) != 8 || (cmf >> 4) > 7 || ((cmf << 8) | flg) % 31 != 0
          || (flg[5] && dict.size() == 0)) begin
        fail($sformatf("bad zlib header %02h %02h", cmf, flg));
        return 0;
      end

      // Check DICTID against the dictionary
      if (flg[5]) begin
        int unsigned dict_id = get_byte() << 24;
        dict_id |= get_byte() << 16;
        dict_id |= get_byte() << 8;
        dict_id |= get_byte();
        if (overrun) begin
          fail("truncated in DICTID");
          return 0;
        end
        if (dict_id != abz_checksum::adler32(dict)) begin
          fail($sformatf("DICTID %08h differs from the dictionary's Adler-32 %08h", dict_id,
                         abz_checksum::adler32(dict)));
          return 0;
        end
        in_force = 1;
      end
    end else if (framing == int'(FrameGzip)) begin
      int unsigned flg;
      if (get_byte() != 32'h1f || get_byte() != 32'h8b || get_byte() != 32'h08) begin
        fail("bad gzip magic or method");
        return 0;
      end
      flg = get_byte();
      repeat (6) void'(get_byte());
      if (flg[2]) begin
        int unsigned xlen = get_byte();
        xlen |= get_byte() << 8;
        repeat (xlen) void'(get_byte());
      end
      if (flg[3]) skip_string();
      if (flg[4]) skip_string();
      if (flg[1]) begin
        byte unsigned head   [];
        int unsigned  stored;
        head = new[bit_index >> 3];
        foreach (head[i]) head[i] = src[i];
        stored = get_byte();
        stored |= get_byte() << 8;
        if (!overrun && stored != (abz_checksum::crc32(head) & 32'hffff)) begin
          fail("gzip header CRC mismatch");
          return 0;
        end
      end
      if (overrun || (flg & 32'he0) != 0) begin
        fail("bad gzip header");
        return 0;
      end
    end

    mark("framing header end");

    // Inflate behind the dictionary, then drop it from the output
    if (in_force) begin
      foreach (dict[i]) out.push_back(dict[i]);
      history = dict.size();
    end
    ok = inflate_raw(out);
    repeat (history) void'(out.pop_front());
    history = 0;
    if (!ok) return 0;
    skip_to_byte();
    mark("trailer");

    // Check the trailer
    data = new[out.size()];
    foreach (out[i]) data[i] = out[i];
    if (framing == int'(FrameZlib)) begin
      trailer = get_byte() << 24;
      trailer |= get_byte() << 16;
      trailer |= get_byte() << 8;
      trailer |= get_byte();
      if (overrun || trailer != abz_checksum::adler32(data)) begin
        fail("zlib trailer mismatch or truncated");
        return 0;
      end
    end else if (framing == int'(FrameGzip)) begin
      int unsigned isize;
      trailer = get_byte();
      trailer |= get_byte() << 8;
      trailer |= get_byte() << 16;
      trailer |= get_byte() << 24;
      isize = get_byte();
      isize |= get_byte() << 8;
      isize |= get_byte() << 16;
      isize |= get_byte() << 24;
      if (overrun || trailer != abz_checksum::crc32(data) || isize != data.size()) begin
        fail("gzip trailer mismatch or truncated");
        return 0;
      end
    end
    consumed = 32'(bit_index >> 3);
    mark("stream end");
    return errors.size() == 0;
  endfunction

endclass
