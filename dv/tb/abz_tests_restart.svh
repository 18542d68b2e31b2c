// Decoder restart tests

// DEFLATE writer for hand-made dynamic, fixed and stored blocks
class abz_block_writer extends abz_fixed_writer;
  typedef enum {
    Intact,
    ClOversub,
    ClIncomplete,
    RepeatFirst,
    RepeatInLiterals,
    RepeatInDistances,
    NoEob,
    LitOversub,
    LitIncomplete,
    DistOversub,
    DistIncomplete,
    DistTooFar
  } damage_e;

  int unsigned cl_order[19] = '{16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15};

  abz_rng      rng;
  int unsigned ll_len[];
  int unsigned dist_len[];
  int unsigned rle_mode;
  int unsigned hlit_pad;
  int unsigned hdist_pad;
  int unsigned produced;
  int unsigned shortest;

  // Bit positions in the first dynamic header
  bit marked;
  int mark_start = -1;
  int mark_cl = -1;
  int mark_symbols = -1;
  int mark_literals = -1;
  int mark_end = -1;

  function new(abz_rng rng);
    this.rng = rng;
  endfunction

  function void align();
    while (used_bits % 8 != 0) put(0, 1);
  endfunction

  function void garbage(int unsigned count);
    for (int i = 0; i < count; i++) put(rng.byte_val(), 8);
  endfunction

  static function void canonical(const ref int unsigned lens[], ref int unsigned codes[]);
    int unsigned count[16];
    int unsigned next[16];
    int unsigned code;
    codes = new[lens.size()];
    foreach (count[i]) count[i] = 0;
    foreach (lens[i]) if (lens[i] != 0) count[lens[i]]++;
    code = 0;
    next[0] = 0;
    for (int bits = 1; bits < 16; bits++) begin
      code = (code + count[bits-1]) << 1;
      next[bits] = code;
    end
    foreach (lens[i]) begin
      codes[i] = 0;
      if (lens[i] != 0) begin
        codes[i] = next[lens[i]];
        next[lens[i]]++;
      end
    end
  endfunction

  function void shuffle(ref int unsigned items[$]);
    for (int i = items.size() - 1; i > 0; i--) begin
      int unsigned j;
      int unsigned keep;
      j = rng.range(0, i);
      keep = items[i];
      items[i] = items[j];
      items[j] = keep;
    end
  endfunction

  // Depths of a complete prefix code. Splitting the deepest leaf keeps the short codes and grows
  // long ones, and splitting a random leaf gives a balanced code.
  function void shape(int unsigned leaves, int unsigned max_len, int unsigned chain_pct,
                      ref int unsigned depths[$]);
    depths.delete();
    depths.push_back(1);
    if (leaves <= 1) return;
    depths.push_back(1);
    while (depths.size() < leaves) begin
      int unsigned open[$];
      int unsigned pick;
      foreach (depths[i]) if (depths[i] < max_len) open.push_back(i);
      if (rng.chance(chain_pct)) begin
        pick = open[0];
        foreach (open[i]) if (depths[open[i]] > depths[pick]) pick = open[i];
      end else begin
        pick = open[rng.range(0, open.size() - 1)];
      end
      depths[pick]++;
      depths.push_back(depths[pick]);
    end
  endfunction

  function int unsigned count_codes(const ref int unsigned lens[], input int unsigned from = 0);
    int unsigned count;
    count = 0;
    foreach (lens[i]) if (i >= from && lens[i] != 0) count++;
    return count;
  endfunction

  // Random codes with short and long codes for a new dynamic block
  function void draw_codes();
    int unsigned symbols[$];
    int unsigned depths[$];
    int unsigned literals;
    int unsigned lengths;
    int unsigned distances;
    int unsigned chain_choices[5] = '{0, 50, 80, 95, 100};
    bit taken[286];
    bit dist_taken[30];
    ll_len = new[286];
    dist_len = new[30];

    // Pick the literal/length symbols
    literals = rng.range(1, rng.chance(30) ? 120 : 24);
    lengths = rng.chance(10) ? 0 : rng.range(1, 12);
    symbols.push_back(256);
    taken[256] = 1;
    while (literals != 0) begin
      int unsigned sym;
      sym = rng.range(0, 255);
      if (taken[sym]) continue;
      taken[sym] = 1;
      symbols.push_back(sym);
      literals--;
    end
    while (lengths != 0) begin
      int unsigned sym;
      sym = rng.chance(80) ? rng.range(257, 272) : rng.range(273, 285);
      if (taken[sym]) continue;
      taken[sym] = 1;
      symbols.push_back(sym);
      lengths--;
    end

    // Give them a complete code
    shape(symbols.size(), 15, chain_choices[rng.range(0, 4)], depths);
    shuffle(depths);
    shortest = 15;
    foreach (symbols[i]) begin
      ll_len[symbols[i]] = depths[i];
      if (depths[i] < shortest) shortest = depths[i];
    end

    // Pick the distance codes, one of them short enough for an early match
    if (count_codes(ll_len, 257) == 0 && rng.chance(50)) distances = 0;
    else distances = rng.chance(15) ? 1 : rng.range(2, 30);
    symbols.delete();
    if (distances != 0) begin
      int unsigned first;
      first = rng.range(0, 3);
      dist_taken[first] = 1;
      symbols.push_back(first);
    end
    while (symbols.size() < distances) begin
      int unsigned code;
      code = rng.chance(60) ? rng.range(0, 11) : rng.range(0, 29);
      if (dist_taken[code]) continue;
      dist_taken[code] = 1;
      symbols.push_back(code);
    end
    if (distances != 0) begin
      shape(distances, 15, chain_choices[rng.range(0, 4)], depths);
      shuffle(depths);
      foreach (symbols[i]) dist_len[symbols[i]] = depths[i];
    end

    hlit_pad = rng.chance(20) ? rng.range(0, 29) : 0;
    hdist_pad = rng.chance(20) ? rng.range(0, 29) : 0;
    rle_mode = rng.range(0, 2);
  endfunction

  // Largest distance that a code reaches, capped at the window
  function int unsigned dist_top(int unsigned code);
    int unsigned top;
    top = dist_base[code] + (1 << dist_extra[code]) - 1;
    return top > 32768 ? 32768 : top;
  endfunction

  // Whether a damage can be applied to the designed codes
  function bit fits(damage_e damage);
    case (damage)
      LitIncomplete: return count_codes(ll_len) >= 3;
      DistOversub: return count_codes(dist_len) >= 2;
      DistIncomplete: return count_codes(dist_len) >= 3;
      DistTooFar: begin
        if (count_codes(ll_len, 257) == 0 || produced >= 32768) return 0;
        foreach (dist_len[i]) if (dist_len[i] != 0 && dist_top(i) > produced) return 1;
        return 0;
      end
      default: return 1;
    endcase
  endfunction

  // Random match length, mostly short
  function int unsigned length_of(int unsigned sym);
    int unsigned index;
    index = sym - 257;
    return len_base[index] + rng.range(0, (1 << len_extra[index]) - 1);
  endfunction

  function void stored(bit final_block, int unsigned len);
    put(final_block, 1);
    put(0, 2);
    align();
    put(len, 16);
    put(~len & 32'hffff, 16);
    for (int i = 0; i < len; i++) put(rng.byte_val(), 8);
    produced += len;
  endfunction

  function void fixed(bit final_block, int unsigned tokens);
    start_block(final_block);
    for (int t = 0; t < tokens; t++) begin
      if (produced == 0 || rng.chance(60)) begin
        literal(rng.byte_val());
        produced++;
      end else begin
        int unsigned len;
        len = length_of(rng.chance(85) ? rng.range(257, 272) : rng.range(273, 285));
        match(len, rng.range(1, produced < 32768 ? produced : 32768));
        produced += len;
      end
    end
    end_block();
  endfunction

  // Code-length symbols of lengths from..to-1, with repeats as the mode allows
  function void lengths_rle(const ref int unsigned all[], input int unsigned from, input int unsigned to,
                            ref int unsigned syms[$], ref int unsigned extras[$], ref int unsigned ends[$]);
    int unsigned i;
    i = from;
    while (i < to) begin
      int unsigned run;
      int unsigned n;
      bit use_repeat;
      run = 1;
      while (i + run < to && all[i+run] == all[i]) run++;
      use_repeat = rle_mode == 1 || (rle_mode == 2 && rng.chance(50));
      if (use_repeat && all[i] == 0 && run >= 3) begin
        n = run > 138 ? 138 : run;
        if (rle_mode == 2) n = rng.range(3, n);
        if (n >= 11) begin
          syms.push_back(18);
          extras.push_back(n - 11);
        end else begin
          syms.push_back(17);
          extras.push_back(n - 3);
        end
      end else if (use_repeat && all[i] != 0 && i > 0 && all[i-1] == all[i] && run >= 3) begin
        n = run > 6 ? 6 : run;
        if (rle_mode == 2) n = rng.range(3, n);
        syms.push_back(16);
        extras.push_back(n - 3);
      end else begin
        n = 1;
        syms.push_back(all[i]);
        extras.push_back(0);
      end
      i += n;
      ends.push_back(i);
    end
  endfunction

  // Literals and matches of the block, then the end-of-block code
  function void tokens(int unsigned count, const ref int unsigned ll_codes[], const ref int unsigned dist_codes[]);
    int unsigned literal_syms[$];
    int unsigned length_syms[$];
    int unsigned dist_syms[$];
    foreach (ll_len[i]) begin
      if (ll_len[i] == 0 || i == 256) continue;
      if (i < 256) literal_syms.push_back(i);
      else length_syms.push_back(i);
    end
    foreach (dist_len[i]) if (dist_len[i] != 0) dist_syms.push_back(i);
    for (int t = 0; t < count; t++) begin
      bit is_match;
      is_match = length_syms.size() != 0 && produced != 0 && rng.chance(35);
      if (is_match) begin
        int unsigned usable[$];
        foreach (dist_syms[i]) if (dist_base[dist_syms[i]] <= produced) usable.push_back(dist_syms[i]);
        if (usable.size() == 0) begin
          is_match = 0;
        end else begin
          int unsigned sym;
          int unsigned len;
          int unsigned code;
          int unsigned top;
          int unsigned distance;
          sym = length_syms[rng.range(0, length_syms.size() - 1)];
          len = length_of(sym);
          code = usable[rng.range(0, usable.size() - 1)];
          top = dist_top(code) > produced ? produced : dist_top(code);
          distance = rng.range(dist_base[code], top);
          put_code(ll_codes[sym], ll_len[sym]);
          put(len - len_base[sym-257], len_extra[sym-257]);
          put_code(dist_codes[code], dist_len[code]);
          put(distance - dist_base[code], dist_extra[code]);
          produced += len;
        end
      end
      if (!is_match) begin
        int unsigned sym;
        sym = literal_syms[rng.range(0, literal_syms.size() - 1)];
        put_code(ll_codes[sym], ll_len[sym]);
        produced++;
      end
    end
    put_code(ll_codes[256], ll_len[256]);
  endfunction

  // A first match that reaches before the output
  function void far_match(const ref int unsigned ll_codes[], const ref int unsigned dist_codes[]);
    int unsigned length_syms[$];
    int unsigned far_codes[$];
    int unsigned sym;
    int unsigned len;
    int unsigned code;
    int unsigned distance;
    foreach (ll_len[i]) if (i > 256 && ll_len[i] != 0) length_syms.push_back(i);
    foreach (dist_len[i]) if (dist_len[i] != 0 && dist_top(i) > produced) far_codes.push_back(i);
    sym = length_syms[rng.range(0, length_syms.size() - 1)];
    len = length_of(sym);
    code = far_codes[rng.range(0, far_codes.size() - 1)];
    distance = rng.range(dist_base[code] > produced ? dist_base[code] : produced + 1, dist_top(code));
    put_code(ll_codes[sym], ll_len[sym]);
    put(len - len_base[sym-257], len_extra[sym-257]);
    put_code(dist_codes[code], dist_len[code]);
    put(distance - dist_base[code], dist_extra[code]);
  endfunction

  // Dynamic block of the designed codes. A damaged header is followed by random bytes.
  function void dynamic(bit final_block, int unsigned count, damage_e damage = Intact);
    int unsigned lit_lens[];
    int unsigned dist_lens[];
    int unsigned all[];
    int unsigned cl_len[];
    int unsigned cl_codes[];
    int unsigned ll_codes[];
    int unsigned dist_codes[];
    int unsigned syms[$];
    int unsigned extras[$];
    int unsigned ends[$];
    int unsigned freq[19];
    int unsigned used[$];
    int unsigned depths[$];
    int unsigned hlit;
    int unsigned hdist;
    int unsigned hclen;
    int unsigned total;
    bit first;
    lit_lens = ll_len;
    dist_lens = dist_len;

    // Damage the lengths themselves
    case (damage)
      NoEob: lit_lens[256] = 0;
      LitOversub: begin
        int unsigned sym;
        do sym = rng.range(0, 255); while (lit_lens[sym] != 0);
        lit_lens[sym] = 1;
      end
      LitIncomplete: begin
        int unsigned sym;
        do sym = rng.range(0, 285); while (lit_lens[sym] == 0 || sym == 256);
        lit_lens[sym] = 0;
      end
      DistOversub: begin
        int unsigned code;
        if (count_codes(dist_lens) < 30) begin
          do code = rng.range(0, 29); while (dist_lens[code] != 0);
        end else begin
          do code = rng.range(0, 29); while (dist_lens[code] < 2);
        end
        dist_lens[code] = 1;
      end
      DistIncomplete: begin
        int unsigned code;
        do code = rng.range(0, 29); while (dist_lens[code] == 0);
        dist_lens[code] = 0;
      end
      default: ;
    endcase

    // Lay out the lengths
    hlit = 257;
    for (int i = 257; i < 286; i++) if (lit_lens[i] != 0) hlit = i + 1;
    hlit = hlit + hlit_pad > 286 ? 286 : hlit + hlit_pad;
    hdist = 1;
    foreach (dist_lens[i]) if (dist_lens[i] != 0) hdist = i + 1;
    hdist = hdist + hdist_pad > 30 ? 30 : hdist + hdist_pad;
    total = hlit + hdist;
    all = new[total];
    for (int i = 0; i < hlit; i++) all[i] = lit_lens[i];
    for (int i = 0; i < hdist; i++) all[hlit+i] = dist_lens[i];

    // Turn them into code-length symbols, a bad repeat last where the damage asks for one
    case (damage)
      RepeatFirst: begin
        syms.push_back(16);
        extras.push_back(rng.range(0, 3));
      end
      RepeatInLiterals: begin
        int unsigned at;
        at = rng.range(total > 137 ? total - 137 : 0, hlit - 1);
        lengths_rle(all, 0, at, syms, extras, ends);
        syms.push_back(18);
        extras.push_back(127);
      end
      RepeatInDistances: begin
        int unsigned at;
        at = rng.range(hlit, total - 1);
        lengths_rle(all, 0, at, syms, extras, ends);
        if (total - at < 6 && all[at-1] != 0 && rng.chance(50)) begin
          syms.push_back(16);
          extras.push_back(3);
        end else if (total - at < 10 && rng.chance(50)) begin
          syms.push_back(17);
          extras.push_back(7);
        end else begin
          syms.push_back(18);
          extras.push_back(127);
        end
      end
      default: lengths_rle(all, 0, total, syms, extras, ends);
    endcase

    // Give the code-length symbols a code, the most frequent the shortest
    foreach (freq[i]) freq[i] = 0;
    foreach (syms[i]) freq[syms[i]]++;
    for (int s = 0; s < 19; s++) if (freq[s] != 0) used.push_back(s);
    if (used.size() == 1) used.push_back(used[0] == 0 ? 8 : 0);
    for (int i = 0; i < used.size(); i++) begin
      for (int k = i + 1; k < used.size(); k++) begin
        if (freq[used[k]] > freq[used[i]]) begin
          int unsigned keep;
          keep = used[i];
          used[i] = used[k];
          used[k] = keep;
        end
      end
    end
    shape(used.size(), 7, rng.chance(50) ? 0 : 100, depths);
    depths.sort();
    cl_len = new[19];
    foreach (used[i]) cl_len[used[i]] = depths[i];

    // Damage the code-length code
    if (damage == ClOversub) begin
      int unsigned sym;
      if (used.size() < 19) begin
        do sym = rng.range(0, 18); while (cl_len[sym] != 0);
      end else begin
        do sym = rng.range(0, 18); while (cl_len[sym] < 2);
      end
      cl_len[sym] = 1;
    end
    if (damage == ClIncomplete) cl_len[used[rng.range(0, used.size() - 1)]] = 0;
    hclen = 4;
    foreach (cl_order[i]) if (cl_len[cl_order[i]] != 0) hclen = i + 1;

    // Write the header
    first = !marked;
    marked = 1;
    if (first) mark_start = used_bits;
    put(final_block, 1);
    put(2, 2);
    put(hlit - 257, 5);
    put(hdist - 1, 5);
    put(hclen - 4, 4);
    if (first) mark_cl = used_bits;
    for (int i = 0; i < hclen; i++) put(cl_len[cl_order[i]], 3);
    if (first) mark_symbols = used_bits;
    if (damage == ClOversub || damage == ClIncomplete) begin
      garbage(rng.range(0, 160));
      return;
    end
    canonical(cl_len, cl_codes);
    foreach (syms[i]) begin
      put_code(cl_codes[syms[i]], cl_len[syms[i]]);
      case (syms[i])
        16: put(extras[i], 2);
        17: put(extras[i], 3);
        18: put(extras[i], 7);
        default: ;
      endcase
      if (first && mark_literals < 0 && i < ends.size() && ends[i] >= hlit) mark_literals = used_bits;
    end
    if (first) mark_end = used_bits;
    if (damage != Intact && damage != DistTooFar) begin
      garbage(rng.range(0, 160));
      return;
    end

    // Write the data
    canonical(lit_lens, ll_codes);
    canonical(dist_lens, dist_codes);
    if (damage == DistTooFar) begin
      far_match(ll_codes, dist_codes);
      garbage(rng.range(0, 160));
      return;
    end
    tokens(count, ll_codes, dist_codes);
  endfunction
endclass

// One hand-made stream in its framing
class abz_restart_stream;
  bytes_t   bytes;
  bytes_t   plain;
  framing_e framing;
  string    kind;
  int       mark_start;
  int       mark_cl;
  int       mark_symbols;
  int       mark_literals;
  int       mark_end;

  // Header phase that a source of the given bytes ends in
  function string phase_of(int unsigned len);
    longint unsigned bits;
    bits = 8 * len;
    if (bits <= mark_start) return "before the header";
    if (bits < mark_cl) return "in HLIT, HDIST and HCLEN";
    if (bits < mark_symbols) return "in the code-length code";
    if (bits < mark_literals) return "in the literal/length lengths";
    if (bits < mark_end) return "in the distance lengths";
    return "in the data";
  endfunction
endclass

// Failed decompress jobs, each followed at once by good jobs in the same decoder
class abz_test_header_cuts extends abz_test;
  typedef abz_block_writer::damage_e damage_e;

  int unsigned latencies[14] = '{1, 1, 2, 3, 4, 6, 8, 11, 16, 23, 32, 48, 64, 96};
  int unsigned latency;
  abz_job round[$];
  int unsigned by_phase[string];
  int unsigned by_good[string];
  int unsigned pairs;
  int unsigned verify_jobs;
  int unsigned verify_behind;
  bit good_only;

  function new();
    super.new("header_cuts");
  endfunction

  virtual function void configure();
    env.mem.latency = 1;
    env.mem.set_backpressure(100);
    env.axil.max_delay = 0;
    abz_info("header_cuts: no backpressure, memory latency chosen per round");
  endfunction

  function void from_hex(string text, ref bytes_t out);
    out = new[text.len() / 2];
    foreach (out[i]) begin
      int unsigned value;
      void'($sscanf(text.substr(2 * i, 2 * i + 1), "%h", value));
      out[i] = value;
    end
  endfunction

  function void wrap(const ref bytes_t raw, input framing_e framing, input bit intact, abz_restart_stream stream);
    byte_q_t bytes;
    int unsigned prefix;
    int unsigned check;
    stream.framing = framing;
    if (intact) begin
      int rc;
      int consumed;
      rc = abz_zlib_dpi_pkg::inflate_bytes(abz_zlib_dpi_pkg::ZlibFrameRaw, raw, 1 << 20, stream.plain, consumed);
      if (rc < 0 || consumed != raw.size()) begin
        abz_fatal($sformatf("header_cuts: zlib rejects a stream the test made (%s, rc %0d, %0d of %0d bytes)",
                            stream.kind, rc, consumed, raw.size()));
      end
    end

    // Add the framing header
    case (framing)
      FrameZlib: bytes = '{8'h78, 8'h01};
      FrameGzip: bytes = '{8'h1f, 8'h8b, 8'h08, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'hff};
      default: ;
    endcase
    prefix = bytes.size();
    foreach (raw[i]) bytes.push_back(raw[i]);

    // Add the trailer, which a damaged stream never reaches
    if (framing == FrameZlib) begin
      check = intact ? abz_adler32(stream.plain) : 0;
      for (int i = 3; i >= 0; i--) bytes.push_back(check[8*i+:8]);
    end
    if (framing == FrameGzip) begin
      check = intact ? abz_crc32(stream.plain) : 0;
      for (int i = 0; i < 4; i++) bytes.push_back(check[8*i+:8]);
      check = stream.plain.size();
      for (int i = 0; i < 4; i++) bytes.push_back(check[8*i+:8]);
    end
    stream.bytes = new[bytes.size()];
    foreach (bytes[i]) stream.bytes[i] = bytes[i];
    stream.mark_start += 8 * prefix;
    stream.mark_cl += 8 * prefix;
    stream.mark_symbols += 8 * prefix;
    stream.mark_literals += 8 * prefix;
    stream.mark_end += 8 * prefix;
  endfunction

  function framing_e pick_framing();
    int unsigned roll;
    roll = rng.range(0, 99);
    return roll < 70 ? FrameRaw : roll < 85 ? FrameZlib : FrameGzip;
  endfunction

  // Stream whose first dynamic header carries the damage, with fixed, dynamic and stored
  // blocks around it when it is intact
  function abz_restart_stream make_stream(damage_e damage, framing_e framing, bit fixed_first,
                                          int unsigned blocks_after);
    abz_block_writer writer;
    abz_restart_stream stream;
    bytes_t raw;
    int unsigned tries;
    writer = new(rng);
    stream = new();
    if (fixed_first) writer.fixed(0, rng.range(4, 40));

    // Draw codes until the damage fits them
    tries = 0;
    do begin
      writer.draw_codes();
      tries++;
      if (tries > 200) abz_fatal($sformatf("header_cuts: no codes fit damage %s", damage.name()));
    end while (!writer.fits(damage));
    writer.dynamic(damage != abz_block_writer::Intact || blocks_after == 0, rng.range(40, 160), damage);

    // Add the blocks behind it
    if (damage == abz_block_writer::Intact) begin
      for (int b = 0; b < blocks_after; b++) begin
        bit final_block;
        final_block = b == blocks_after - 1;
        case (rng.range(0, 2))
          0: writer.fixed(final_block, rng.range(4, 60));
          1: begin
            writer.draw_codes();
            writer.dynamic(final_block, rng.range(20, 120));
          end
          default: writer.stored(final_block, rng.range(0, 300));
        endcase
      end
    end
    writer.get(raw);
    stream.kind = $sformatf("%s%s dynamic header, %0d-bit shortest code%s", abz_pick(fixed_first, "fixed block, ", ""),
                            abz_pick(damage == abz_block_writer::Intact, "intact", damage.name()), writer.shortest,
                            abz_pick(blocks_after == 0, "", $sformatf(", %0d blocks after", blocks_after)));
    stream.mark_start = writer.mark_start;
    stream.mark_cl = writer.mark_cl;
    stream.mark_symbols = writer.mark_symbols;
    stream.mark_literals = writer.mark_literals < 0 ? writer.mark_end : writer.mark_literals;
    stream.mark_end = writer.mark_end;
    wrap(raw, framing, damage == abz_block_writer::Intact, stream);
    return stream;
  endfunction

  function abz_job new_job(const ref bytes_t src, input framing_e framing, input longint unsigned dst_len);
    abz_job job;
    job = new();
    job.uid = env.host.next_uid++;
    job.qid = 0;
    job.opcode = OpDecompress;
    job.framing = framing;
    job.src = src;
    job.src_buf = env.host.plain_buf(src.size(), rng.range(0, 127));
    job.dst_buf = env.host.plain_buf(dst_len, rng.range(0, 127));
    return job;
  endfunction

  function abz_job failing_job(const ref bytes_t src, input framing_e framing, input err_e code, input string label);
    abz_job job;
    bytes_t zlib_out;
    int rc;
    int consumed;
    job = new_job(src, framing, 65536);
    rc = abz_zlib_dpi_pkg::inflate_bytes(int'(framing), src, 65536, zlib_out, consumed);
    if (rc >= 0) abz_fatal($sformatf("header_cuts: zlib accepts the failing stream of %s", label));
    if (code == ErrTruncated && rc != abz_zlib_dpi_pkg::ZlibBufError) begin
      abz_fatal($sformatf("header_cuts: zlib gives %0d, not a truncation, on %s", rc, label));
    end
    job.expect_kind = abz_job::ExpectErr;
    job.expect_err = code;
    job.label = $sformatf("%s, latency %0d", label, latency);
    return job;
  endfunction

  // Good job of a kind chosen in turn: dynamic with short codes, zlib-made, fixed or stored
  function abz_job good_job(abz_job after);
    abz_job job;
    bytes_t plain;
    bytes_t stream;
    framing_e framing;
    string kind;
    string family;
    framing = pick_framing();
    case (pairs % 4)
      0: begin
        abz_restart_stream made;
        made = make_stream(abz_block_writer::Intact, framing, rng.chance(30), rng.range(0, 2));
        plain = made.plain;
        stream = made.bytes;
        kind = $sformatf("good %s", made.kind);
        family = "dynamic";
      end
      1: begin
        int level;
        level = int'(rng.range(1, 9));
        data(rng.chance(70) ? abz_data::DataText : abz_data::DataBinary, rng.range(100, 1200), plain);
        zlib_stream(plain, framing, level, stream);
        kind = $sformatf("good zlib level %0d stream of %0d bytes", level, plain.size());
        family = "zlib-made";
      end
      2: begin
        abz_block_writer writer;
        bytes_t raw;
        abz_restart_stream made;
        int unsigned blocks;
        writer = new(rng);
        made = new();
        blocks = rng.range(1, 2);
        for (int b = 0; b < blocks; b++) writer.fixed(b == blocks - 1, rng.range(8, 80));
        writer.get(raw);
        made.kind = "fixed blocks";
        wrap(raw, framing, 1, made);
        plain = made.plain;
        stream = made.bytes;
        kind = $sformatf("good %0d fixed blocks", blocks);
        family = "fixed";
      end
      default: begin
        abz_block_writer writer;
        bytes_t raw;
        abz_restart_stream made;
        writer = new(rng);
        made = new();
        writer.stored(0, rng.range(0, 400));
        if (rng.chance(50)) writer.fixed(1, rng.range(4, 40));
        else writer.stored(1, rng.range(1, 200));
        writer.get(raw);
        made.kind = "stored blocks";
        wrap(raw, framing, 1, made);
        plain = made.plain;
        stream = made.bytes;
        kind = "good stored block, then a fixed or stored block";
        family = "stored";
      end
    endcase
    job = new_job(stream, framing, plain.size() + (rng.chance(50) ? 0 : rng.range(1, 64)));
    job.plain = plain;
    job.expect_kind = abz_job::ExpectOk;
    job.label = $sformatf("%s, right after job %0d, latency %0d", kind, after.uid, latency);
    by_good[family]++;
    return job;
  endfunction

  // Queue a failed job and a good job behind it, and run the round when it is full
  task add_pair(abz_job failing, string phase, abz_job second = null);
    round.push_back(failing);
    if (second != null) round.push_back(second);
    round.push_back(good_job(round[$]));
    by_phase[phase]++;
    pairs++;
    if (round.size() >= 24) run_round();
  endtask

  task run_round();
    if (round.size() == 0) return;
    if (good_only) begin
      abz_job kept[$];
      foreach (round[i]) if (round[i].expect_kind == abz_job::ExpectOk) kept.push_back(round[i]);
      round = kept;
    end
    foreach (round[i]) env.host.submit(round[i], 0);
    env.host.ring_doorbell(0);
    env.host.wait_all($sformatf("a round at latency %0d", latency));

    // Name the last failed job in front of each good job that went wrong
    foreach (round[i]) begin
      if (round[i].passed) continue;
      if (round[i].opcode == OpCompress) check_verify_output(round[i]);
      for (int k = i - 1; k >= 0; k--) begin
        if (round[k].cqe.err == ErrNone) continue;
        abz_info($sformatf("header_cuts: job %0d went wrong %0d jobs behind %s, which ended with %s", round[i].uid,
                           i - k, round[k].describe(), abz_err_name(round[k].cqe.err)));
        break;
      end
    end
    abz_info($sformatf("header_cuts: %0d jobs done at latency %0d, %0d pairs so far", round.size(), latency, pairs));
    round.delete();
    new_latency();
  endtask

  function void new_latency();
    latency = latencies[rng.range(0, $size(latencies) - 1)];
    env.mem.latency = latency;
  endfunction

  // Header cut 2 bits before its end, then zlib text, both aligned to 128 bytes
  task known_pair();
    abz_job failing;
    abz_job good;
    bytes_t source;
    bytes_t plain;
    int consumed;
    latency = 1;
    env.mem.latency = 1;
    from_hex("05e0db922449922ccbfe36d2df13", source);
    failing = failing_job(source, FrameRaw, ErrTruncated, "header cut 2 bits before its end");
    failing.src_buf = env.host.plain_buf(source.size(), 0);
    failing.dst_buf = env.host.plain_buf(100, 0);
    from_hex({"5d504b0ec22010dd738a3940638c31c61e87c2c3a2c22843d3787b0b0517ae26ccbc2f0ed9cc10baf344098693",
              "ede3bd6001419b99569f677a22deb6312dce21519e3178190aad420c875782086d281f41aee936b1d3f9781d2b",
              "b030fab14db55b4d4f360f25cb14bc88e77868dc8e366c410181d3871c27929ca0c31e2ee8dcb475b43bb2b8a9",
              "6a69bd641d0dfe43aad547cbeb2ff2a65949bf529d38d457eb69a11aa12ed8fd772deba1ef6aa9ee50842fe378",
              "dcfb6e5f58f3b5fa2538f417"}, source);
    void'(abz_zlib_dpi_pkg::inflate_bytes(abz_zlib_dpi_pkg::ZlibFrameRaw, source, 500, plain, consumed));
    good = new_job(source, FrameRaw, 500);
    good.src_buf = env.host.plain_buf(source.size(), 0);
    good.dst_buf = env.host.plain_buf(500, 0);
    good.plain = plain;
    good.label = $sformatf("zlib level 6 text, right after job %0d, latency 1", failing.uid);
    round.push_back(failing);
    round.push_back(good);
    by_phase["in the distance lengths"]++;
    pairs++;
    run_round();
  endtask

  // Cut streams at every byte up to a few bytes into the data of their first dynamic header,
  // through the fixed block in front of it too
  task cut_sweep(int unsigned streams);
    for (int s = 0; s < streams; s++) begin
      abz_restart_stream stream;
      int unsigned first;
      int unsigned last;
      stream = make_stream(abz_block_writer::Intact, pick_framing(), s % 2 == 1, rng.range(1, 2));
      first = 1;
      last = (stream.mark_end + 7) / 8 + 4;
      if (last > stream.bytes.size() - 1) last = stream.bytes.size() - 1;
      abz_info($sformatf("header_cuts: stream %0d (%s, %s), %0d bytes, header bits %0d to %0d, cuts %0d to %0d",
                         s, stream.kind, stream.framing.name(), stream.bytes.size(), stream.mark_start,
                         stream.mark_end, first, last));
      for (int unsigned len = first; len <= last; len++) begin
        bytes_t source;
        string phase;
        abz_job failing;
        abz_job second;
        source = new[len](stream.bytes);
        phase = stream.phase_of(len);
        failing = failing_job(source, stream.framing, ErrTruncated,
                              $sformatf("stream %0d cut to %0d of %0d bytes, %s, %s", s, len, stream.bytes.size(),
                                        phase, stream.kind));

        // Put a second failure in front of the good job now and then
        second = null;
        if (rng.chance(10)) begin
          abz_restart_stream quick;
          quick = make_stream(abz_block_writer::ClOversub, FrameRaw, 0, 0);
          second = failing_job(quick.bytes, FrameRaw, ErrClOversub, "second failure, over-subscribed code-length code");
        end
        add_pair(failing, phase, second);
      end
    end
    run_round();
  endtask

  function err_e damage_code(damage_e damage);
    case (damage)
      abz_block_writer::ClOversub: return ErrClOversub;
      abz_block_writer::ClIncomplete: return ErrClIncomplete;
      abz_block_writer::NoEob: return ErrNoEob;
      abz_block_writer::LitOversub: return ErrLitOversub;
      abz_block_writer::LitIncomplete: return ErrLitIncomplete;
      abz_block_writer::DistOversub: return ErrDistOversub;
      abz_block_writer::DistIncomplete: return ErrDistIncompl;
      abz_block_writer::DistTooFar: return ErrDistTooFar;
      default: return ErrBadRepeat;
    endcase
  endfunction

  function string damage_phase(damage_e damage);
    case (damage)
      abz_block_writer::ClOversub, abz_block_writer::ClIncomplete: return "in the code-length code";
      abz_block_writer::RepeatFirst, abz_block_writer::RepeatInLiterals: return "in the literal/length lengths";
      abz_block_writer::RepeatInDistances: return "in the distance lengths";
      abz_block_writer::DistTooFar: return "in the data";
      default: return "just after the last length";
    endcase
  endfunction

  // Headers that fail their checks in every phase
  task damage_sweep(int unsigned each);
    damage_e damage;
    damage = abz_block_writer::ClOversub;
    forever begin
      for (int i = 0; i < each; i++) begin
        abz_restart_stream stream;
        stream = make_stream(damage, pick_framing(), i % 2 == 1, 0);
        add_pair(failing_job(stream.bytes, stream.framing, damage_code(damage),
                             $sformatf("%s, %s, %0d bytes", stream.kind, stream.framing.name(), stream.bytes.size())),
                 damage_phase(damage));
      end
      if (damage == damage.last()) break;
      damage = damage.next();
    end
    run_round();
  endtask

  // Single bit flips in the code-length code and the lengths, judged by zlib
  task flip_sweep(int unsigned count);
    for (int i = 0; i < count; i++) begin
      abz_restart_stream stream;
      abz_job job;
      int unsigned bit_index;
      bytes_t source;
      stream = make_stream(abz_block_writer::Intact, pick_framing(), rng.chance(50), rng.range(0, 1));
      bit_index = rng.range(stream.mark_cl, stream.mark_end - 1);
      source = stream.bytes;
      source[bit_index/8] ^= 8'(1 << (bit_index % 8));
      job = new_job(source, stream.framing, stream.plain.size() + 64);
      job.expect_kind = abz_job::ExpectZlib;
      job.label = $sformatf("bit %0d flipped, %s, %s, latency %0d", bit_index, stream.phase_of((bit_index + 8) / 8),
                            stream.kind, latency);
      add_pair(job, "flipped");
    end
    run_round();
  endtask

  function abz_job verify_job(int unsigned q, abz_job after);
    abz_job job;
    bytes_t plain;
    data(rng.chance(70) ? abz_data::DataText : abz_data::DataBinary, rng.range(200, 3000), plain);
    job = compress_job(q, plain, pick_framing());
    job.uid = env.host.next_uid++;
    job.verify = 1;
    job.label = $sformatf("verify job right after job %0d, latency %0d", after.uid, latency);
    verify_jobs++;
    return job;
  endfunction

  // A failure whose table build is still running when it ends
  function abz_job build_failure();
    abz_restart_stream stream;
    bytes_t source;
    int unsigned len;
    if (rng.chance(40)) begin
      damage_e damage;
      damage = rng.chance(50) ? abz_block_writer::RepeatInDistances : abz_block_writer::DistOversub;
      stream = make_stream(damage, FrameRaw, rng.chance(50), 0);
      return failing_job(stream.bytes, FrameRaw, damage_code(damage), stream.kind);
    end
    stream = make_stream(abz_block_writer::Intact, FrameRaw, rng.chance(50), 1);
    len = rng.range((stream.mark_literals + 7) / 8, (stream.mark_end + 7) / 8 + 2);
    source = new[len](stream.bytes);
    return failing_job(source, FrameRaw, ErrTruncated,
                       $sformatf("cut to %0d bytes, %s, %s", len, stream.phase_of(len), stream.kind));
  endfunction

  // Tell whether a failed verify job still wrote a stream that zlib inflates to its source
  function void check_verify_output(abz_job job);
    bytes_t written;
    bytes_t inflated;
    int rc;
    int consumed;
    job.dst_buf.get(env.mem, env.mem.bytes_of(job.uid), written);
    rc = abz_zlib_dpi_pkg::inflate_bytes(int'(job.framing), written, job.src.size() + 64, inflated, consumed);
    abz_info($sformatf("header_cuts: verify job %0d wrote %0d bytes, which zlib %s", job.uid, written.size(),
                       abz_pick(rc >= 0 && abz_first_diff(inflated, job.src) < 0, "inflates to its source",
                                "does not inflate to its source")));
  endfunction

  // Verify jobs behind failed decompress jobs, queued behind them or waiting for them
  task verify_sweep(int unsigned count);
    for (int i = 0; i < count; i++) begin
      abz_job failing;
      if (i % 2 == 0) begin
        failing = build_failure();
        round.push_back(failing);
        round.push_back(verify_job(0, failing));
        round.push_back(good_job(round[$]));
        by_phase["before a queued verify job"]++;
        pairs++;
        if (round.size() >= 24) run_round();
      end else begin
        run_round();
        failing = build_failure();
        held_verify(failing);
      end
    end
    run_round();
  endtask

  // Hold the failed job's source until the verify job on queue 1 has sent its first word, so
  // that its stream waits for the decoder when the failure ends
  task held_verify(abz_job failing);
    abz_job checked;
    abz_job good;
    int unsigned waited;
    checked = verify_job(1, failing);
    checked.label = $sformatf("verify job on queue 1 waiting for job %0d, latency %0d", failing.uid, latency);
    if (!good_only) begin
      env.mem.hold_lo = failing.src_buf.addr;
      env.mem.hold_hi = failing.src_buf.addr + failing.src.size();
      env.host.submit(failing);
      waited = 0;
      while (!env.mem.hold_reached()) begin
        env.wait_cycles(4);
        if (++waited > 5000) abz_fatal($sformatf("header_cuts: the source of job %0d was never read", failing.uid));
      end
    end
    env.host.submit(checked);
    waited = 0;
    while (env.mem.bytes_of(checked.uid) == 0) begin
      env.wait_cycles(4);
      if (++waited > 50000) abz_fatal($sformatf("header_cuts: verify job %0d wrote no output", checked.uid));
    end
    env.wait_cycles(rng.range(0, 40));
    env.mem.hold_lo = 0;
    env.mem.hold_hi = 0;

    // Queue a good job behind both
    good = good_job(checked);
    env.host.submit(good);
    env.host.wait_all("a verify job behind a failed job");
    if (!good_only && checked.done_cycle > failing.done_cycle) verify_behind++;
    if (!checked.passed) check_verify_output(checked);
    if (!checked.passed || !good.passed) begin
      abz_info($sformatf("header_cuts: job %0d or %0d went wrong behind %s, which ended with %s", checked.uid,
                         good.uid, failing.describe(), abz_err_name(failing.cqe.err)));
    end
    by_phase["before a waiting verify job"]++;
    pairs++;
    new_latency();
  endtask

  virtual task run();
    int unsigned cut_streams;
    int unsigned damage_each;
    int unsigned flips;
    int unsigned verifies;
    cut_streams = 16;
    damage_each = 6;
    flips = 60;
    verifies = 24;
    void'($value$plusargs("CUT_STREAMS=%d", cut_streams));
    good_only = $test$plusargs("GOOD_ONLY");
    if (good_only) abz_info("header_cuts: the failing jobs are left out");
    bring_up(8'h03);

    abz_info("header_cuts: the header-cut pair");
    known_pair();
    abz_info("header_cuts: cuts through the first header");
    new_latency();
    cut_sweep(cut_streams);
    abz_info("header_cuts: damaged headers");
    damage_sweep(damage_each);
    abz_info("header_cuts: flipped bits in the lengths");
    flip_sweep(flips);
    abz_info("header_cuts: verify jobs behind failed jobs");
    verify_sweep(verifies);

    // Report what ran
    foreach (by_phase[phase]) abz_info($sformatf("header_cuts: %0d pairs with the failure %s", by_phase[phase], phase));
    foreach (by_good[kind]) abz_info($sformatf("header_cuts: %0d good jobs of kind '%s'", by_good[kind], kind));
    abz_info($sformatf("header_cuts: %0d pairs, %0d verify jobs, %0d of them completed after the failed job they waited for",
                       pairs, verify_jobs, verify_behind));
  endtask
endclass
