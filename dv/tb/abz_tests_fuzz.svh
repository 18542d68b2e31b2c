// Damaged stream tests

// Damaged streams aimed at each structure of a stream, one slice of 250 per seed
class abz_test_fuzz_wide extends abz_test;
  typedef enum {
    DamageFlip,
    DamageCut,
    DamageCutAtMark,
    DamageDynamicHeader,
    DamageStoredLength,
    DamageTrailer,
    DamageFramingHeader,
    DamageBlockHeader
  } damage_e;

  abz_rng fixed;
  abz_rng fixed_dict;
  int unsigned dict_total[string];
  int unsigned dict_rejected[string];
  int unsigned kind_total[int];
  int unsigned kind_rejected[int];
`ifndef ABZ_TB_NO_MODEL
  abz_model_pkg::abz_stream_checker parser;
`endif

  function new();
    super.new("fuzz_wide");
  endfunction

  virtual task run();
    abz_job jobs[$];
    int unsigned count;
    int only;
    real rate;
    damage_e kind;
    int unsigned split_count;
    abz_rng fixed_split;
    count = 250;
    only = -1;
    void'($value$plusargs("FUZZ_COUNT=%d", count));
    void'($value$plusargs("FUZZ_ONLY=%d", only));
`ifndef ABZ_TB_NO_MODEL
    parser = new();
    parser.max_distance = 32768;
`else
    abz_fatal("fuzz_wide needs the stream parser of the reference model");
`endif
    bring_up(8'h0f);

    // Streams come from a fixed generator per slice, whatever the memory timing
    fixed = new(64'h5eed_f100 + env.seed);
    abz_info($sformatf("fuzz_wide: slice %0d, %0d streams", env.seed, count));
    for (int i = 0; i < count; i++) begin
      abz_job job;
      job = make_stream(i);
      if (only < 0 || i == only) jobs.push_back(job);
    end

    // Streams with dictionaries follow, from a generator of their own, so the streams above stay
    // those of earlier runs
    fixed_dict = new(64'h5eed_d100 + env.seed);
    for (int i = count; i < count + count / 4; i++) begin
      abz_job job;
      job = make_dict_stream(i);
      if (only < 0 || i == only) jobs.push_back(job);
    end

    // Streams split at their sync flushes, from a generator of their own again
    split_count = count / 25;
    void'($value$plusargs("STREAM_MIX=%d", split_count));
    fixed_split = new(64'h5eed_5100 + env.seed);
    for (int i = count + count / 4; i < count + count / 4 + split_count; i++) begin
      abz_job split[$];
      split_stream(fixed_split, i, split);
      if (only < 0 || i == only) foreach (split[k]) jobs.push_back(split[k]);
    end

    // Run deep compress jobs among them, from a generator of their own again
    if (only < 0) mix_deep(64'h5eed_dee0 + env.seed, 10, jobs);
    run_jobs(jobs, "damaged streams");

    // Report the verdicts by damage kind
    kind = kind.first();
    forever begin
      if (kind_total.exists(int'(kind))) begin
        abz_info($sformatf("fuzz_wide: %s, %0d streams, %0d rejected by zlib", kind.name(), kind_total[int'(kind)],
                           kind_rejected.exists(int'(kind)) ? kind_rejected[int'(kind)] : 0));
      end
      if (kind == kind.last()) break;
      kind = kind.next();
    end
    foreach (dict_total[what]) begin
      abz_info($sformatf("fuzz_wide: with a dictionary, %s, %0d streams, %0d rejected by zlib", what, dict_total[what],
                         dict_rejected.exists(what) ? dict_rejected[what] : 0));
    end
    if (only >= 0) return;
    rate = env.sb.verdict_total == 0 ? 0.0 :
           100.0 * (env.sb.verdict_total - env.sb.verdict_miss) / env.sb.verdict_total;
    foreach (env.sb.verdict_misses[i]) $display("fuzz_wide miss: %s", env.sb.verdict_misses[i]);
    figure($sformatf("zlib verdict agreement, slice %0d", env.seed), rate, "%", ">= 99", rate >= 99.0,
           $sformatf("%0d streams, %0d misses", env.sb.verdict_total, env.sb.verdict_miss));
  endtask

  // Bit position of the first mark with this name at or after a position, or -1
  function longint find_mark(string what, longint unsigned from = 0);
`ifndef ABZ_TB_NO_MODEL
    foreach (parser.marks[i]) begin
      if (parser.marks[i].what == what && parser.marks[i].bit_pos >= from) return parser.marks[i].bit_pos;
    end
`endif
    return -1;
  endfunction

  function longint unsigned first_block();
    longint found;
    found = find_mark("block header");
    return found < 0 ? 0 : found;
  endfunction

  function void flip(ref bytes_t stream, input longint unsigned bit_index, ref string how);
    stream[bit_index/8] ^= 8'(1 << (bit_index % 8));
    how = $sformatf("%s bit %0d", how, bit_index);
  endfunction

  function void cut(ref bytes_t stream, input longint unsigned keep, ref string how);
    if (keep >= stream.size()) keep = stream.size() - 1;
    stream = new[keep](stream);
    how = $sformatf("%s, kept %0d bytes", how, keep);
  endfunction

  // One damaged stream made with a dictionary: damage anywhere, in the zlib header with DICTID,
  // the trailer, a dynamic header or a block header, or a cut at a mark. The dictionary itself
  // may be the damage: changed, shortened, left out, or given to a stream that does not
  // declare it.
  function abz_job make_dict_stream(int unsigned index);
    bytes_t plain;
    bytes_t dict;
    bytes_t given;
    bytes_t stream;
    bytes_t zlib_out;
    byte_q_t parsed;
    framing_e framing;
    int level;
    int zlib_consumed;
    int zlib_rc;
    string what;
    string how;
    abz_job job;
    longint unsigned dst_len;
    int unsigned pick;
    framing = fixed_dict.chance(50) ? FrameRaw : FrameZlib;
    level = int'(fixed_dict.range(0, 9));
    abz_data::make(abz_data::kind_e'(fixed_dict.range(0, 5)), fixed_dict,
                   fixed_dict.chance(10) ? fixed_dict.range(3000, 40000) : fixed_dict.range(1, 3000), plain);
    related_dict(abz_data::kind_e'(fixed_dict.range(0, 5)), fixed_dict,
                 fixed_dict.chance(20) ? 32768 : fixed_dict.range(1, 1 << fixed_dict.range(0, 15)), plain, dict);
    zlib_stream_dict(plain, framing, level, dict, stream);
`ifndef ABZ_TB_NO_MODEL
    if (!parser.check(stream, int'(framing), parsed, dict)) begin
      abz_error($sformatf("fuzz_wide %0d: the parser rejects an undamaged zlib stream with a %0d-byte dictionary: %s",
                          index, dict.size(), parser.errors[0]));
    end
`endif
    given = dict;
    how = $sformatf("level %0d, %0d-byte dictionary", level, dict.size());
    pick = index % 10;
    if (framing == FrameRaw && (pick == 2 || pick == 3 || pick == 5)) pick = fixed_dict.chance(50) ? 0 : 4;
    case (pick)
      0: begin
        int unsigned flips;
        what = "flip";
        flips = fixed_dict.range(1, 3);
        for (int f = 0; f < flips; f++) flip(stream, fixed_dict.range(0, stream.size() * 8 - 1), how);
      end
      1: begin
        what = "cut";
        cut(stream, fixed_dict.range(0, stream.size() - 1), how);
      end
      2: begin
        what = "zlib header and DICTID";
        flip(stream, fixed_dict.range(0, 47), how);
      end
      3: begin
        what = "trailer";
        if (fixed_dict.chance(30)) cut(stream, stream.size() - fixed_dict.range(1, 4), how);
        else flip(stream, fixed_dict.range((stream.size() - 4) * 8, stream.size() * 8 - 1), how);
      end
      4: begin
        int unsigned at;
        what = "dictionary changed or shortened";
        if (given.size() > 1 && fixed_dict.chance(40)) begin
          int unsigned keep;
          keep = fixed_dict.range(1, given.size() - 1);
          if (fixed_dict.chance(50)) given = new[keep](given);
          else begin
            bytes_t tail;
            tail = new[keep];
            foreach (tail[b]) tail[b] = given[given.size()-keep+b];
            given = tail;
          end
          how = $sformatf("%s, %0d bytes of it given", how, keep);
        end else begin
          at = fixed_dict.range(0, given.size() - 1);
          given[at] ^= 8'(1 << fixed_dict.range(0, 7));
          how = $sformatf("%s, byte %0d changed", how, at);
        end
      end
      5: begin
        what = "FDICT without a dictionary";
        given.delete();
      end
      7: begin
        longint header_start;
        longint header_end;
        what = "dynamic header";
        header_start = find_mark("dynamic header");
        header_end = find_mark("dynamic codes", header_start < 0 ? 0 : header_start);
        if (header_start < 0 || header_end <= header_start) flip(stream, first_block() + fixed_dict.range(0, 2), how);
        else flip(stream, fixed_dict.range(header_start, header_end - 1), how);
      end
      8: begin
        longint unsigned block_bits[$];
        what = "block header";
`ifndef ABZ_TB_NO_MODEL
        foreach (parser.marks[i]) if (parser.marks[i].what == "block header") block_bits.push_back(parser.marks[i].bit_pos);
`endif
        if (block_bits.size() == 0) block_bits.push_back(0);
        flip(stream, block_bits[fixed_dict.range(0, block_bits.size() - 1)] + fixed_dict.range(0, 2), how);
      end
      9: begin
        longint unsigned mark_bit;
        what = "cut at a mark";
        mark_bit = 0;
`ifndef ABZ_TB_NO_MODEL
        if (parser.marks.size() != 0) begin
          int unsigned at;
          at = fixed_dict.range(0, parser.marks.size() - 1);
          mark_bit = parser.marks[at].bit_pos;
          how = {how, " at ", parser.marks[at].what};
        end
`endif
        cut(stream, mark_bit / 8 + fixed_dict.range(0, 1), how);
      end
      default: begin
        what = "zlib without FDICT, given a dictionary";
        framing = FrameZlib;
        zlib_stream(plain, framing, level, stream);
        if (fixed_dict.chance(50)) flip(stream, fixed_dict.range(16, stream.size() * 8 - 1), how);
      end
    endcase

    dst_len = fixed_dict.chance(10) && plain.size() > 0 ? plain.size() - 1 : plain.size() + fixed_dict.range(0, 64);
    if (given.size() == 0) job = stream_job(index % 4, stream, framing, dst_len);
    else job = stream_dict_job(index % 4, stream, given, framing, dst_len);
    job.soft_verdict = 1;
    job.label = $sformatf("fuzz_wide %0d.%0d, %s, %s", env.seed, index, what, how);
    if (!dict_total.exists(what)) dict_total[what] = 0;
    dict_total[what]++;
    if (given.size() == 0) zlib_rc = abz_zlib_dpi_pkg::inflate_bytes(int'(framing), stream, dst_len, zlib_out, zlib_consumed);
    else zlib_rc = abz_zlib_dpi_pkg::inflate_bytes_dict(int'(framing), given, stream, dst_len, zlib_out, zlib_consumed);
    if (zlib_rc < 0) begin
      if (!dict_rejected.exists(what)) dict_rejected[what] = 0;
      dict_rejected[what]++;
    end
    return job;
  endfunction

  // One damaged stream of a kind chosen in turn
  function abz_job make_stream(int unsigned index);
    bytes_t plain;
    bytes_t stream;
    byte_q_t parsed;
    framing_e framing;
    damage_e kind;
    int level;
    int unsigned size;
    string how;
    abz_job job;
    longint unsigned dst_len;
    bytes_t zlib_out;
    int zlib_consumed;

    // Stored-length damage needs level 0, and trailer damage a framing with a trailer
    kind = damage_e'(index % 8);
    framing = framing_e'(fixed.range(0, 2));
    level = int'(fixed.range(0, 9));
    if (kind == DamageStoredLength) level = 0;
    if (kind == DamageTrailer && framing == FrameRaw) framing = framing_e'(fixed.range(1, 2));
    size = fixed.chance(10) ? fixed.range(3000, 40000) : fixed.range(1, 3000);
    abz_data::make(abz_data::kind_e'(fixed.range(0, 5)), fixed, size, plain);
    zlib_stream(plain, framing, level, stream);
`ifndef ABZ_TB_NO_MODEL
    if (!parser.check(stream, int'(framing), parsed)) begin
      abz_error($sformatf("fuzz_wide %0d: the parser rejects an undamaged zlib stream: %s", index,
                          parser.errors[0]));
    end
`endif
    how = $sformatf("level %0d, %s", level, kind.name());

    case (kind)
      DamageFlip: begin
        int unsigned flips;
        flips = fixed.range(1, 3);
        for (int f = 0; f < flips; f++) flip(stream, fixed.range(0, stream.size() * 8 - 1), how);
      end
      DamageCut: cut(stream, fixed.range(0, stream.size() - 1), how);
      DamageCutAtMark: begin
        // Walk the marks in turn so every boundary kind is cut, at its byte and the next
        longint unsigned mark_bit;
        string what;
        int unsigned pick;
        pick = 0;
        mark_bit = 0;
        what = "start";
`ifndef ABZ_TB_NO_MODEL
        if (parser.marks.size() != 0) begin
          pick = (index / 8) % parser.marks.size();
          mark_bit = parser.marks[pick].bit_pos;
          what = parser.marks[pick].what;
        end
`endif
        how = {how, " at ", what};
        cut(stream, mark_bit / 8 + fixed.range(0, 1), how);
      end
      DamageDynamicHeader: begin
        longint header_start;
        longint header_end;
        header_start = find_mark("dynamic header");
        header_end = find_mark("dynamic codes", header_start < 0 ? 0 : header_start);
        if (header_start < 0 || header_end <= header_start) begin
          how = {how, " (no dynamic block, block header instead)"};
          flip(stream, first_block() + fixed.range(0, 2), how);
        end else if (fixed.chance(25)) begin
          how = {how, " cut inside"};
          cut(stream, fixed.range(header_start, header_end - 1) / 8, how);
        end else begin
          flip(stream, fixed.range(header_start, header_end - 1), how);
        end
      end
      DamageStoredLength: begin
        longint len_bit;
        len_bit = find_mark("stored LEN");
        if (len_bit < 0) begin
          how = {how, " (no stored block, block header instead)"};
          flip(stream, first_block() + fixed.range(0, 2), how);
        end else if (fixed.chance(30)) begin
          // Change LEN and NLEN together so the pair still agrees
          int unsigned len_value;
          int unsigned byte_index;
          byte_index = len_bit / 8;
          len_value = {stream[byte_index+1], stream[byte_index]};
          len_value = (len_value + fixed.range(1, 40)) & 16'hffff;
          stream[byte_index] = len_value[7:0];
          stream[byte_index+1] = len_value[15:8];
          stream[byte_index+2] = ~len_value[7:0];
          stream[byte_index+3] = ~len_value[15:8];
          how = $sformatf("%s LEN and NLEN set to %0d", how, len_value);
        end else begin
          flip(stream, len_bit + fixed.range(0, 31), how);
        end
      end
      DamageTrailer: begin
        longint trailer_bit;
        trailer_bit = find_mark("trailer");
        if (trailer_bit < 0) trailer_bit = (stream.size() - 4) * 8;
        if (fixed.chance(30)) cut(stream, trailer_bit / 8 + fixed.range(0, 7), how);
        else flip(stream, fixed.range(trailer_bit, stream.size() * 8 - 1), how);
      end
      DamageFramingHeader: begin
        longint header_end;
        header_end = find_mark("framing header end");
        if (header_end <= 0) flip(stream, fixed.range(0, 2), how);
        else flip(stream, fixed.range(0, header_end - 1), how);
      end
      default: begin
        // Flip BFINAL or a BTYPE bit of a random block
        longint unsigned block_bits[$];
`ifndef ABZ_TB_NO_MODEL
        foreach (parser.marks[i]) if (parser.marks[i].what == "block header") block_bits.push_back(parser.marks[i].bit_pos);
`endif
        if (block_bits.size() == 0) block_bits.push_back(0);
        flip(stream, block_bits[fixed.range(0, block_bits.size() - 1)] + fixed.range(0, 2), how);
      end
    endcase

    // Destinations sometimes one byte short of the output
    dst_len = fixed.chance(10) && plain.size() > 0 ? plain.size() - 1 : plain.size() + fixed.range(0, 64);
    job = stream_job(index % 4, stream, framing, dst_len);
    job.soft_verdict = 1;
    job.label = $sformatf("fuzz_wide %0d.%0d, %s", env.seed, index, how);
    if (!kind_total.exists(int'(kind))) kind_total[int'(kind)] = 0;
    kind_total[int'(kind)]++;
    if (abz_zlib_dpi_pkg::inflate_bytes(int'(framing), stream, dst_len, zlib_out, zlib_consumed) < 0) begin
      if (!kind_rejected.exists(int'(kind))) kind_rejected[int'(kind)] = 0;
      kind_rejected[int'(kind)]++;
    end
    return job;
  endfunction
endclass
