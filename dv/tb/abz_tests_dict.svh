// Preset dictionary tests

// Fixed-code DEFLATE writer for hand-made streams
class abz_fixed_writer;
  byte_q_t     bytes;
  int unsigned used_bits;

  int unsigned len_base[29] = '{3, 4, 5, 6, 7, 8, 9, 10, 11, 13, 15, 17, 19, 23, 27, 31, 35, 43, 51, 59, 67, 83,
                                99, 115, 131, 163, 195, 227, 258};
  int unsigned len_extra[29] = '{0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 5, 5, 0};
  int unsigned dist_base[30] = '{1, 2, 3, 4, 5, 7, 9, 13, 17, 25, 33, 49, 65, 97, 129, 193, 257, 385, 513, 769, 1025,
                                 1537, 2049, 3073, 4097, 6145, 8193, 12289, 16385, 24577};
  int unsigned dist_extra[30] = '{0, 0, 0, 0, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 10, 10, 11, 11, 12,
                                  12, 13, 13};

  // Bits least significant first
  function void put(int unsigned value, int unsigned count);
    for (int i = 0; i < count; i++) begin
      if (used_bits % 8 == 0) bytes.push_back(8'h00);
      bytes[$] |= 8'(((value >> i) & 1) << (used_bits % 8));
      used_bits++;
    end
  endfunction

  // Huffman codes most significant bit first
  function void put_code(int unsigned code, int unsigned count);
    for (int i = count - 1; i >= 0; i--) put((code >> i) & 1, 1);
  endfunction

  function void symbol(int unsigned sym);
    if (sym < 144) put_code(8'h30 + sym, 8);
    else if (sym < 256) put_code(9'h190 + sym - 144, 9);
    else if (sym < 280) put_code(sym - 256, 7);
    else put_code(8'hc0 + sym - 280, 8);
  endfunction

  function void start_block(bit final_block);
    put(final_block, 1);
    put(1, 2);
  endfunction

  function void literal(byte unsigned value);
    symbol(value);
  endfunction

  function void match(int unsigned len, int unsigned distance);
    int code;
    code = 28;
    while (len_base[code] > len) code--;
    symbol(257 + code);
    put(len - len_base[code], len_extra[code]);
    code = 29;
    while (dist_base[code] > distance) code--;
    put_code(code, 5);
    put(distance - dist_base[code], dist_extra[code]);
  endfunction

  function void end_block();
    symbol(256);
  endfunction

  function void get(ref bytes_t stream);
    stream = new[bytes.size()];
    foreach (bytes[i]) stream[i] = bytes[i];
  endfunction
endclass

// Helpers shared by the dictionary tests
class abz_test_dict_base extends abz_test;
  function new(string name);
    super.new(name);
  endfunction

  function void expect_error(abz_job job, err_e code, string what);
    job.expect_kind = abz_job::ExpectErr;
    job.expect_err = code;
    job.label = what;
  endfunction

  // Random bytes without zero, so that hand-made matches stay unique
  function void unique_bytes(int unsigned len, ref bytes_t out);
    out = new[len];
    foreach (out[i]) out[i] = byte'(rng.range(1, 255));
  endfunction

  function void slice(const ref bytes_t data, input int unsigned from, input int unsigned len, ref bytes_t out);
    out = new[len];
    foreach (out[i]) out[i] = data[from+i];
  endfunction

  // Text of a class with its first bytes and some later pieces taken from the dictionary's end
  function void dict_text(abz_data::kind_e kind, int unsigned len, const ref bytes_t dict, ref bytes_t out);
    data(kind, len, out);
    if (dict.size() == 0 || len == 0) return;
    for (int i = 0; i < 1 + len / 1024; i++) begin
      int unsigned piece;
      int unsigned from;
      int unsigned to;
      piece = rng.range(3, 120);
      if (piece > dict.size()) piece = dict.size();
      if (piece > len) piece = len;
      from = i == 0 ? dict.size() - piece : rng.range(0, dict.size() - piece);
      to = i == 0 ? 0 : rng.range(0, len - piece);
      for (int k = 0; k < piece; k++) out[to+k] = dict[from+k];
    end
  endfunction

  // Wrap a raw stream in a zlib header without FDICT and the Adler-32 of its output
  function void zlib_wrap(const ref bytes_t raw, const ref bytes_t plain, ref bytes_t stream);
    int unsigned adler;
    adler = abz_adler32(plain);
    stream = new[raw.size() + 6];
    stream[0] = 8'h78;
    stream[1] = 8'h01;
    foreach (raw[i]) stream[2+i] = raw[i];
    for (int i = 0; i < 4; i++) stream[2+raw.size()+i] = adler[31-8*i-:8];
  endfunction

  // Submit the jobs on their queues and wait for every record
  task run_all(abz_job jobs[$], string what);
    abz_info($sformatf("%s: %0d jobs, %s", name, jobs.size(), what));
    run_jobs(jobs, what);
  endtask

  // Injections that must be reached, and those a job may skip because the specification lets
  // it drop a read after an earlier error
  int unsigned planned;
  int unsigned optional;

  // Check that the decompressor's dictionary client read a job's whole dictionary
  function void check_dict_read(abz_job job);
    if (!env.mem.lines_read(RdIdDecDict, job.dict_buf.addr, job.dict_buf.addr + job.dict_buf.len)) begin
      abz_error($sformatf("%s: the dictionary client did not read the whole dictionary", job.describe()));
    end
  endfunction

  function void check_injected(string what);
    abz_info($sformatf("%s: %0d injected errors reached, %0d planned and %0d more that may be skipped", what,
                       env.mem.injected, planned, optional));
    if (env.mem.injected < planned || env.mem.injected > planned + optional) begin
      abz_error($sformatf("%s: %0d injected errors were reached, expected %0d to %0d", what, env.mem.injected,
                          planned, planned + optional));
    end
  endfunction
endclass

// Compress jobs with dictionaries
class abz_test_dict_compress extends abz_test_dict_base;
  function new();
    super.new("dict_compress");
  endfunction

  virtual task run();
    bring_up(8'h0f);
    behind_long_jobs();
    short_dictionaries();
    empty_sources();
    mixed_streams();
    slow_outputs();
  endtask

  // zlib jobs with dictionaries back to back, each writing incompressible data through a
  // destination list of many short pieces, so that the output queue is still full when the next
  // job's header with its DICTID is due
  task slow_outputs();
    abz_job jobs[$];
    for (int i = 0; i < 8; i++) begin
      bytes_t plain;
      bytes_t dict;
      data(abz_data::DataRandom, 4096, plain);
      data(abz_data::DataText, rng.range(1, 4096), dict);
      jobs.push_back(compress_dict_job(0, plain, dict, FrameZlib, 0, 1, 160));
    end
    run_all(jobs, "zlib headers behind a slow destination");
  endtask

  // zlib jobs with dictionaries right behind long jobs without, so that DICTID must come from
  // the right job
  task behind_long_jobs();
    abz_job jobs[$];
    bytes_t plain;
    bytes_t dict;
    abz_data::kind_e kinds[2] = '{abz_data::DataText, abz_data::DataBinary};
    foreach (kinds[k]) begin
      data(kinds[k], k == 0 ? 65536 : 40000, plain);
      jobs.push_back(compress_job(k, plain, k == 0 ? FrameZlib : FrameRaw));
      jobs[$].label = "long job without a dictionary";
      for (int i = 0; i < 3; i++) begin
        data(kinds[k], i == 0 ? 16384 : 1000 + 3000 * i, dict);
        dict_text(kinds[k], 2000 + 1500 * i, dict, plain);
        jobs.push_back(compress_dict_job(k, plain, dict, FrameZlib));
      end
      data(kinds[k], 40000, plain);
      jobs.push_back(compress_job(k, plain, FrameZlib));
      data(kinds[k], 16384, dict);
      dict_text(kinds[k], 4096, dict, plain);
      jobs.push_back(compress_dict_job(k, plain, dict, FrameZlib));
    end
    run_all(jobs, "zlib dictionary jobs behind long jobs");
  endtask

  // Dictionary lengths 1 to 9, 16,383 and 16,384 with incompressible data, raw and zlib, and
  // the same short lengths with data that repeats the dictionary
  task short_dictionaries();
    abz_job jobs[$];
    int unsigned lengths[12] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 13, 16383, 16384};
    framing_e framings[2] = '{FrameRaw, FrameZlib};
    foreach (lengths[i]) begin
      foreach (framings[f]) begin
        bytes_t plain;
        bytes_t dict;
        data(abz_data::DataRandom, lengths[i], dict);
        data(abz_data::DataRandom, 4096, plain);
        jobs.push_back(compress_dict_job(1 + f, plain, dict, framings[f]));
        jobs[$].label = $sformatf("%0d-byte dictionary, random data", lengths[i]);
        if (i < 10) begin
          bytes_t repeated;
          repeated = new[300 + i * 7];
          foreach (repeated[b]) repeated[b] = b < 40 ? dict[b%dict.size()] : rng.chance(70) ? repeated[b-lengths[i]-3] : rng.byte_val();
          jobs.push_back(compress_dict_job(3 - f, repeated, dict, framings[f]));
          jobs[$].label = $sformatf("%0d-byte dictionary, data repeating it", lengths[i]);
        end
      end
    end
    run_all(jobs, "short and full-window dictionaries");
  endtask

  // Empty sources with dictionaries, raw and zlib
  task empty_sources();
    abz_job jobs[$];
    int unsigned lengths[4] = '{1, 64, 5000, 16384};
    bytes_t empty;
    foreach (lengths[i]) begin
      bytes_t dict;
      data(abz_data::DataText, lengths[i], dict);
      jobs.push_back(compress_dict_job(i % 2, empty, dict, FrameRaw));
      jobs[$].label = $sformatf("empty source, %0d-byte dictionary", lengths[i]);
      jobs.push_back(compress_dict_job(i % 2, empty, dict, FrameZlib));
      jobs[$].label = $sformatf("empty source, %0d-byte dictionary", lengths[i]);
    end

    // Check the zlib form that the specification gives for an empty job
    run_all(jobs, "empty sources with dictionaries");
    foreach (jobs[i]) begin
      bytes_t want;
      int unsigned dictid;
      if (jobs[i].framing != FrameZlib || jobs[i].cqe.err != ErrNone) continue;
      dictid = abz_adler32(jobs[i].dict);
      want = '{8'h68, 8'h24, dictid[31:24], dictid[23:16], dictid[15:8], dictid[7:0], 8'h03, 8'h00, 8'h00, 8'h00, 8'h00, 8'h01};
      if (abz_first_diff(jobs[i].out, want) >= 0) abz_error($sformatf("%s: output is not 68 24, DICTID, 03 00 00 00 00 01",
                                                                     jobs[i].describe()));
    end
  endtask

  // Jobs with and without dictionaries back to back, SG sources and destinations, a dictionary
  // shared by several jobs and dictionaries at every offset of a beat
  task mixed_streams();
    abz_job jobs[$];
    bytes_t shared;
    abz_buf shared_buf;
    data(abz_data::DataText, 8192, shared);
    for (int i = 0; i < 24; i++) begin
      bytes_t plain;
      bytes_t dict;
      abz_data::kind_e kind;
      framing_e framing;
      abz_job job;
      kind = abz_data::kind_e'(rng.range(0, 5));
      framing = framing_e'(rng.range(0, 2));
      if (i % 2 == 1) begin
        data(kind, rng.range(1, 20000), plain);
        job = compress_job(i % 4, plain, framing, rng.chance(30), rng.chance(30), rng.range(1, 12));
      end else begin
        if (framing == FrameGzip) framing = FrameRaw;
        data(kind, rng.range(1, 16384), dict);
        dict_text(kind, rng.range(1, 20000), dict, plain);
        job = compress_dict_job(i % 4, plain, dict, framing, i % 6 == 0, i % 8 == 2, rng.range(2, 12));
        job.dict_buf = env.host.plain_buf(dict.size(), (i / 2) % 33 == 11 ? 31 : (i * 5) % 64);
      end
      jobs.push_back(job);
    end

    // Several jobs naming one buffer
    shared_buf = env.host.plain_buf(shared.size(), 17);
    for (int i = 0; i < 4; i++) begin
      bytes_t plain;
      dict_text(abz_data::DataText, 3000 + 500 * i, shared, plain);
      jobs.push_back(compress_job(i, plain, i % 2 ? FrameZlib : FrameRaw, i == 2, 0, 5));
      jobs[$].dict = shared;
      jobs[$].dict_buf = shared_buf;
      jobs[$].label = "shared 8 KiB dictionary";
    end
    run_all(jobs, "jobs with and without dictionaries");
  endtask
endclass

// Decompress jobs with dictionaries
class abz_test_dict_decompress extends abz_test_dict_base;
  function new();
    super.new("dict_decompress");
  endfunction

  virtual task run();
    bring_up(8'h0f);
    behind_long_jobs();
    dictionary_lengths();
    distance_edges();
    zlib_without_fdict();
    mixed_streams();
  endtask

  // zlib jobs with dictionaries right behind long jobs without
  task behind_long_jobs();
    abz_job jobs[$];
    for (int k = 0; k < 2; k++) begin
      bytes_t plain;
      bytes_t dict;
      data(k == 0 ? abz_data::DataText : abz_data::DataBinary, k == 0 ? 65536 : 40000, plain);
      jobs.push_back(decompress_job(k, plain, FrameZlib, 6));
      for (int i = 0; i < 3; i++) begin
        data(abz_data::DataText, i == 0 ? 32768 : 16384 / i, dict);
        dict_text(abz_data::DataText, 3000 + 1000 * i, dict, plain);
        jobs.push_back(decompress_dict_job(k, plain, dict, FrameZlib, 6 + i));
      end
    end
    run_all(jobs, "zlib dictionary jobs behind long jobs");
  endtask

  // Lengths 1 to 9, 16,383, 16,384, 32,767 and 32,768, raw and zlib
  task dictionary_lengths();
    abz_job jobs[$];
    int unsigned lengths[13] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 16383, 16384, 32767, 32768};
    foreach (lengths[i]) begin
      for (int f = 0; f < 2; f++) begin
        bytes_t plain;
        bytes_t dict;
        data(abz_data::DataRandom, lengths[i], dict);
        dict_text(abz_data::DataRandom, 2048, dict, plain);
        jobs.push_back(decompress_dict_job(2 + f, plain, dict, f ? FrameZlib : FrameRaw, 9));
      end
    end
    run_all(jobs, "dictionary lengths");
  endtask

  // Distances that reach exactly the dictionary's first byte, and the same streams with the
  // dictionary one byte shorter, so that the distance is one too far
  task distance_edges();
    abz_job jobs[$];
    int unsigned lengths[4] = '{1, 300, 16384, 32768};
    foreach (lengths[i]) begin
      bytes_t dict;
      bytes_t shorter;
      bytes_t stream;
      bytes_t lead;
      bytes_t plain;
      abz_fixed_writer writer;
      int unsigned at;
      unique_bytes(lengths[i], dict);
      at = lengths[i] == 32768 ? 0 : 5;
      unique_bytes(at, lead);
      writer = new();
      writer.start_block(1);
      foreach (lead[b]) writer.literal(lead[b]);
      writer.match(3 + i, at + lengths[i]);
      writer.literal(8'h00);
      if (lengths[i] > 2) writer.match(lengths[i] > 258 ? 258 : lengths[i], lengths[i] > 258 ? 2 : lengths[i] - 1);
      writer.end_block();
      writer.get(stream);

      jobs.push_back(stream_dict_job(i % 2, stream, dict, FrameRaw, 600));
      jobs[$].label = $sformatf("distance %0d at output byte %0d, %0d-byte dictionary", at + lengths[i], at, lengths[i]);
      if (lengths[i] > 1) begin
        slice(dict, 1, lengths[i] - 1, shorter);
        jobs.push_back(stream_dict_job(i % 2, stream, shorter, FrameRaw, 600));
        expect_error(jobs[$], ErrDistTooFar, $sformatf("distance %0d at output byte %0d, %0d-byte dictionary",
                                                      at + lengths[i], at, lengths[i] - 1));
      end
    end

    // Matches that start in the dictionary and run on into the output
    begin
      bytes_t dict;
      bytes_t stream;
      abz_fixed_writer writer;
      unique_bytes(1000, dict);
      writer = new();
      writer.start_block(1);
      writer.literal(8'h41);
      writer.literal(8'h42);
      writer.match(30, 4);
      writer.match(258, 1000);
      writer.match(100, 1290);
      writer.end_block();
      writer.get(stream);
      jobs.push_back(stream_dict_job(2, stream, dict, FrameRaw, 500));
      jobs[$].label = "matches across the end of a 1,000-byte dictionary";
    end
    run_all(jobs, "distances at the dictionary's first byte");
    foreach (jobs[i]) begin
      bytes_t zlib_out;
      int consumed;
      int rc;
      rc = env.sb.zlib_inflate_job(jobs[i], jobs[i].src, 600, zlib_out, consumed);
      abz_info($sformatf("dict_decompress: %s, zlib rc %0d, engine %s", jobs[i].label, rc, abz_err_name(jobs[i].cqe.err)));
    end
  endtask

  // zlib streams with FDICT clear decode with an empty history, dictionary or not
  task zlib_without_fdict();
    abz_job jobs[$];
    for (int i = 0; i < 3; i++) begin
      bytes_t plain;
      bytes_t dict;
      data(abz_data::DataText, 3000 + 4000 * i, plain);
      data(abz_data::DataText, i == 2 ? 32768 : 1 + 5000 * i, dict);
      jobs.push_back(decompress_job(i, plain, FrameZlib, 6));
      attach_dict(jobs[$], dict);
      jobs[$].label = $sformatf("zlib without FDICT, %0d-byte dictionary", dict.size());
    end

    // A distance past the output is too far when the dictionary is not in force
    begin
      bytes_t dict;
      bytes_t lead;
      bytes_t plain;
      bytes_t raw;
      bytes_t stream;
      abz_fixed_writer writer;
      unique_bytes(2000, dict);
      unique_bytes(20, lead);
      writer = new();
      writer.start_block(1);
      foreach (lead[b]) writer.literal(lead[b]);
      writer.match(10, 500);
      writer.end_block();
      writer.get(raw);
      plain = new[30];
      foreach (lead[b]) plain[b] = lead[b];
      for (int b = 0; b < 10; b++) plain[20+b] = dict[2000-480+b];
      zlib_wrap(raw, plain, stream);
      jobs.push_back(stream_dict_job(3, stream, dict, FrameZlib, 100));
      expect_error(jobs[$], ErrDistTooFar, "zlib without FDICT, distance into a dictionary that is not in force");
    end
    run_all(jobs, "zlib streams without FDICT");
  endtask

  // Jobs with and without dictionaries back to back, SG sources and destinations
  task mixed_streams();
    abz_job jobs[$];
    for (int i = 0; i < 16; i++) begin
      bytes_t plain;
      bytes_t dict;
      abz_data::kind_e kind;
      framing_e framing;
      kind = abz_data::kind_e'(rng.range(0, 5));
      framing = framing_e'(rng.range(0, 2));
      if (i % 2 == 1) begin
        data(kind, rng.range(1, 12000), plain);
        jobs.push_back(decompress_job(i % 4, plain, framing, rng.range(1, 9), rng.chance(30), rng.chance(30),
                                      rng.range(1, 12)));
      end else begin
        if (framing == FrameGzip) framing = FrameZlib;
        data(kind, rng.range(1, 32768), dict);
        dict_text(kind, rng.range(1, 12000), dict, plain);
        jobs.push_back(decompress_dict_job(i % 4, plain, dict, framing, rng.range(1, 9), i % 6 == 0, i % 8 == 2,
                                           rng.range(2, 12)));
      end
    end
    run_all(jobs, "decompress jobs with and without dictionaries");
  endtask
endclass

// Invalid dictionary descriptors, DICTID checks, failed jobs ahead of dictionary jobs and
// dictionary read errors
class abz_test_dict_errors extends abz_test_dict_base;
  function new();
    super.new("dict_errors");
  endfunction

  virtual task run();
    bring_up(8'h0f);
    descriptors();
    dictid();
    early_failures();
    read_errors();
    check_injected("dict_errors");
  endtask

  // One descriptor per DESC_FIELD case, each followed by a good dictionary job
  task descriptors();
    abz_job jobs[$];
    bytes_t plain;
    bytes_t dict;
    data(abz_data::DataText, 2000, plain);
    data(abz_data::DataText, 4000, dict);
    for (int i = 0; i < 14; i++) begin
      abz_job job;
      string what;
      bytes_t long_dict;
      case (i)
        0, 1: job = compress_dict_job(0, plain, dict, FrameGzip);
        2: begin
          job = decompress_job(0, plain, FrameGzip, 6);
          attach_dict(job, dict);
        end
        3: begin
          job = new();
          job.qid = 0;
          job.opcode = OpNop;
          attach_dict(job, dict);
        end
        4: begin
          data(abz_data::DataText, 16385, long_dict);
          job = compress_dict_job(0, plain, long_dict, FrameRaw);
        end
        5: begin
          data(abz_data::DataText, 32768, long_dict);
          job = compress_dict_job(0, plain, long_dict, FrameZlib);
        end
        6: begin
          data(abz_data::DataText, 32769, long_dict);
          job = decompress_dict_job(0, plain, dict, FrameRaw);
          attach_dict(job, long_dict);
        end
        default: begin
          job = i % 2 ? decompress_dict_job(0, plain, dict, FrameRaw) : compress_dict_job(0, plain, dict, FrameZlib);
        end
      endcase
      job.expect_kind = abz_job::ExpectErr;
      job.expect_err = ErrDescField;
      env.host.build_desc(job);
      case (i)
        0: what = "compress, gzip with a dictionary";
        1: begin job.desc.flags.verify = 1'b1; what = "compress verify, gzip with a dictionary"; end
        2: what = "decompress, gzip with a dictionary";
        3: what = "dictionary flag on a no-operation job";
        4: what = "compress, dictionary of 16,385 bytes";
        5: what = "compress, dictionary of 32,768 bytes";
        6: what = "decompress, dictionary of 32,769 bytes";
        7: begin job.desc.dict_len = 0; what = "decompress, dictionary length 0"; end
        8: begin job.desc.dict_len = 0; what = "compress, dictionary length 0"; end
        9: begin job.desc.flags.dict = 1'b0; job.desc.dict_len = 0; what = "decompress, address with the flag clear"; end
        10: begin job.desc.flags.dict = 1'b0; job.desc.load_addr = 0; what = "compress, length with the flag clear"; end
        11: begin job.desc.ctx_out_addr[7:0] = 8'h01; what = "decompress, byte 52 set"; end
        12: begin job.desc.ctx_out_addr[47:40] = 8'h80; what = "compress, byte 57 set"; end
        default: begin job.desc.stream_seq[31:24] = 8'h10; what = "decompress, byte 63 set"; end
      endcase
      job.raw_desc = 1;
      job.label = what;
      jobs.push_back(job);
      if (i % 2) jobs.push_back(decompress_dict_job(0, plain, dict, FrameZlib));
      else jobs.push_back(compress_dict_job(0, plain, dict, FrameZlib));
    end

    // The longest dictionaries each direction accepts
    begin
      bytes_t long_dict;
      data(abz_data::DataText, 16384, long_dict);
      jobs.push_back(compress_dict_job(1, plain, long_dict, FrameRaw));
      data(abz_data::DataText, 32768, long_dict);
      jobs.push_back(decompress_dict_job(1, plain, long_dict, FrameRaw));
    end
    run_all(jobs, "invalid dictionary descriptors");
  endtask

  // FDICT with a wrong dictionary and with none
  task dictid();
    abz_job jobs[$];
    for (int i = 0; i < 4; i++) begin
      bytes_t plain;
      bytes_t dict;
      bytes_t wrong;
      abz_job job;
      data(abz_data::DataText, 5000, dict);
      dict_text(abz_data::DataText, 6000, dict, plain);
      job = decompress_dict_job(1, plain, dict, FrameZlib);
      case (i)
        0: begin
          wrong = dict;
          wrong[wrong.size()-1] ^= 8'h01;
          attach_dict(job, wrong);
          expect_error(job, ErrZlibDict, "FDICT, dictionary differing in its last byte");
        end
        1: begin
          data(abz_data::DataText, 32768, wrong);
          attach_dict(job, wrong);
          expect_error(job, ErrZlibDict, "FDICT, another 32 KiB dictionary");
        end
        2: begin
          slice(dict, 0, dict.size() - 1, wrong);
          attach_dict(job, wrong);
          expect_error(job, ErrZlibDict, "FDICT, dictionary one byte short");
        end
        default: begin
          job.dict_buf = null;
          expect_error(job, ErrZlibDict, "FDICT, no dictionary in the descriptor");
        end
      endcase
      jobs.push_back(job);
      data(abz_data::DataText, 2000, plain);
      jobs.push_back(decompress_dict_job(1, plain, dict, FrameZlib));
    end
    run_all(jobs, "FDICT with wrong and missing dictionaries");
  endtask

  // Header and source errors in dictionary jobs, each followed by a job with another
  // dictionary that must not see the rest of the first
  task early_failures();
    abz_job jobs[$];
    int unsigned lengths[4] = '{16384, 32768, 2000, 32768};
    foreach (lengths[i]) begin
      bytes_t dict;
      bytes_t other;
      bytes_t plain;
      bytes_t stream;
      abz_job job;
      data(abz_data::DataText, lengths[i], dict);
      case (i % 3)
        0: stream = '{8'h07, 8'h00, 8'h12, 8'h34};
        1: stream = '{8'h01, 8'h05, 8'h00, 8'h05, 8'h00, 8'h41};
        default: stream = '{8'h05, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff};
      endcase
      job = stream_dict_job(i, stream, dict, FrameRaw, 1000);
      job.expect_kind = abz_job::ExpectErr;
      job.expect_err = i % 3 == 0 ? ErrBlockType : i % 3 == 1 ? ErrStoredLen : ErrTooManySyms;
      job.label = $sformatf("header error, %0d-byte dictionary", lengths[i]);
      if (i == 3) begin
        dict_text(abz_data::DataText, 8000, dict, plain);
        job = decompress_dict_job(i, plain, dict, FrameRaw);
        env.mem.inject(0, job.src_buf.addr, 1, RespSlvErr, 1, RdIdDecompSrc);
        planned++;
        expect_error(job, ErrSrcRead, "SLVERR on the first source beat, 32 KiB dictionary");
      end
      jobs.push_back(job);

      // Next job on the same queue, with a dictionary the old one would spoil
      data(abz_data::DataText, i == 2 ? 40 : 16384, other);
      dict_text(abz_data::DataText, 6000, other, plain);
      for (int k = 0; k < plain.size() && k < other.size(); k += 2) plain[k] = other[other.size()-1-(k%other.size())];
      jobs.push_back(decompress_dict_job(i, plain, other, FrameRaw, 9));
      jobs[$].label = "raw job after a failed dictionary job";
    end
    env.mem.keep_reads = 1;
    run_all(jobs, "failed dictionary jobs followed by others");
    foreach (jobs[i]) check_dict_read(jobs[i]);
    env.mem.keep_reads = 0;
  endtask

  // Dictionary read errors: on streams with header, DICTID and source errors, on a good
  // stream, and on a compress job's dictionary
  task read_errors();
    abz_job jobs[$];
    for (int i = 0; i < 9; i++) begin
      bytes_t dict;
      bytes_t plain;
      bytes_t stream;
      abz_job job;
      longint unsigned at;
      axi_resp_e resp;
      data(abz_data::DataText, i % 2 ? 32768 : 16384, dict);
      dict_text(abz_data::DataText, 5000, dict, plain);
      resp = i % 2 ? RespDecErr : RespSlvErr;
      case (i)
        0, 1: begin
          stream = '{8'h07, 8'h00, 8'h00};
          job = stream_dict_job(2, stream, dict, FrameRaw, 1000);
          job.label = "header error";
        end
        2: begin
          job = decompress_dict_job(2, plain, dict, FrameZlib);
          dict[100] ^= 8'h20;
          attach_dict(job, dict);
          job.label = "FDICT with a wrong dictionary";
        end
        3: begin
          job = decompress_job(2, plain, FrameZlib, 6);
          attach_dict(job, dict);
          job.label = "good zlib stream without FDICT";
        end
        4: begin
          job = decompress_dict_job(2, plain, dict, FrameRaw);
          env.mem.inject(0, job.src_buf.addr + 40, 1, RespSlvErr, 1, RdIdDecompSrc);
          optional++;
          job.label = "source error too";
        end
        5: begin
          job = decompress_dict_job(2, plain, dict, FrameRaw);
          job.label = "good raw stream";
        end
        6: begin
          job = compress_dict_job(3, plain, dict, FrameZlib);
          job.label = "compress";
        end
        7: begin
          bytes_t short_dict;
          data(abz_data::DataText, 13, short_dict);
          job = compress_dict_job(3, plain, short_dict, FrameRaw, 1);
          job.label = "compress, SG source";
        end
        default: begin
          job = compress_dict_job(3, plain, dict, FrameRaw);
          env.mem.inject(0, job.src_buf.addr + 100, 1, RespSlvErr, 1, RdIdCompSrc);
          optional++;
          job.label = "compress, source error too";
        end
      endcase

      // First, middle or last beat of the dictionary
      case (i % 3)
        0: at = job.dict_buf.addr + job.dict_buf.len - 1;
        1: at = job.dict_buf.addr;
        default: at = job.dict_buf.addr + job.dict_buf.len / 2;
      endcase
      env.mem.inject(0, at, 1, resp, 1, job.opcode == OpDecompress ? RdIdDecDict : RdIdCompSrc);
      planned++;
      expect_error(job, ErrDictRead, $sformatf("%s on dictionary byte %0d, %s", resp.name(), at - job.dict_buf.addr,
                                               job.label));
      jobs.push_back(job);

      // A good dictionary job behind it
      data(abz_data::DataText, job.opcode == OpDecompress ? 20000 : 12000, dict);
      dict_text(abz_data::DataText, 3000, dict, plain);
      if (job.opcode == OpDecompress) jobs.push_back(decompress_dict_job(2, plain, dict, FrameRaw));
      else jobs.push_back(compress_dict_job(3, plain, dict, FrameZlib));
    end
    run_all(jobs, "dictionary read errors");
  endtask
endclass

// Verify jobs with dictionaries: beside decompress jobs with dictionaries and with a failed
// dictionary beat (dict_verify), or cancelled after their dictionary read started
// (dict_verify_cancel)
class abz_test_dict_verify extends abz_test_dict_base;
  function new(string name);
    super.new(name);
  endfunction

  // Long memory latency, so that dictionary reads overlap each other's jobs
  virtual function void configure();
    env.mem.latency = rng.range(300, 600);
    env.mem.set_backpressure(rng.range(70, 100));
    env.mem.interleave = 1;
    env.axil.max_delay = rng.range(0, 2);
    abz_info($sformatf("%s: memory latency %0d, ready/valid %0d%%", name, env.mem.latency, env.mem.ar_ready_pct));
  endfunction

  virtual task run();
    bring_up(8'h0f);
    env.mem.keep_reads = 1;
    if (name == "dict_verify_cancel") begin
      cancelled_streams();
    end else begin
      between_decompress_jobs();
      inflate_pass_error();
    end
    check_injected(name);
  endtask

  function abz_job verify_job(int unsigned q, int unsigned len, int unsigned dict_len, framing_e framing);
    bytes_t plain;
    bytes_t dict;
    abz_job job;
    data(abz_data::DataText, dict_len, dict);
    dict_text(abz_data::DataText, len, dict, plain);
    job = compress_dict_job(q, plain, dict, framing, rng.chance(20));
    job.verify = 1;
    job.label = $sformatf("verify, %0d-byte dictionary", dict_len);
    return job;
  endfunction

  function abz_job dict_decompress(int unsigned q, int unsigned len, int unsigned dict_len, framing_e framing);
    bytes_t plain;
    bytes_t dict;
    data(abz_data::DataText, dict_len, dict);
    dict_text(abz_data::DataText, len, dict, plain);
    return decompress_dict_job(q, plain, dict, framing, 6);
  endfunction

  // Verify jobs with dictionaries between decompress jobs with dictionaries
  task between_decompress_jobs();
    abz_job jobs[$];
    for (int i = 0; i < 12; i++) begin
      int unsigned q;
      q = i % 4;
      if ((i + q) % 2 == 0) jobs.push_back(dict_decompress(q, rng.range(2000, 10000), rng.range(4096, 32768),
                                                           rng.chance(50) ? FrameRaw : FrameZlib));
      else jobs.push_back(verify_job(q, rng.range(1000, 10000), rng.range(1, 16384), rng.chance(50) ? FrameRaw : FrameZlib));
    end

    // Empty sources
    for (int f = 0; f < 2; f++) begin
      bytes_t empty;
      bytes_t dict;
      data(abz_data::DataText, 700, dict);
      jobs.push_back(compress_dict_job(f, empty, dict, f ? FrameZlib : FrameRaw));
      jobs[$].verify = 1;
      jobs[$].label = "verify, empty source, 700-byte dictionary";
    end
    run_all(jobs, "verify and decompress jobs with dictionaries");
  endtask

  // Verify streams that fail after their dictionary read started, each followed by a raw
  // decompress job and a verify job with other dictionaries
  task cancelled_streams();
    abz_job sizing[$];
    abz_job jobs[$];
    abz_job first_beat;
    bytes_t plain;
    bytes_t dict;
    int unsigned id7_reads;

    // Destination one byte short of the output
    data(abz_data::DataText, 16384, dict);
    dict_text(abz_data::DataText, 20000, dict, plain);
    sizing.push_back(compress_dict_job(0, plain, dict, FrameRaw));
    run_all(sizing, "sizing job");
    jobs.push_back(compress_dict_job(0, plain, dict, FrameRaw, 0, 0, 6, sizing[0].cqe.bytes_produced - 1));
    jobs[$].verify = 1;
    expect_error(jobs[$], ErrDstOverflow, "verify, 16 KiB dictionary, destination one byte short");
    jobs.push_back(dict_decompress(0, 6000, 16384, FrameRaw));
    jobs.push_back(verify_job(0, 5000, 9000, FrameZlib));

    // Source error past the first block
    data(abz_data::DataText, 16384, dict);
    dict_text(abz_data::DataText, 70000, dict, plain);
    jobs.push_back(compress_dict_job(1, plain, dict, FrameZlib));
    jobs[$].verify = 1;
    env.mem.inject(0, jobs[$].src_buf.addr + 67000, 1, RespSlvErr, 1, RdIdCompSrc);
    planned++;
    expect_error(jobs[$], ErrSrcRead, "verify, 16 KiB dictionary, SLVERR at source byte 67,000");
    jobs.push_back(dict_decompress(1, 6000, 32768, FrameRaw));
    jobs.push_back(verify_job(1, 5000, 16384, FrameRaw));

    // Source error on the first beat, whose stream may skip its dictionary read
    data(abz_data::DataText, 12000, dict);
    dict_text(abz_data::DataText, 20000, dict, plain);
    first_beat = compress_dict_job(2, plain, dict, FrameZlib);
    first_beat.verify = 1;
    env.mem.inject(0, first_beat.src_buf.addr, 1, RespDecErr, 1, RdIdCompSrc);
    planned++;
    expect_error(first_beat, ErrSrcRead, "verify, 12,000-byte dictionary, DECERR on the first source beat");
    jobs.push_back(first_beat);
    jobs.push_back(dict_decompress(2, 6000, 20000, FrameRaw));
    jobs.push_back(verify_job(2, 5000, 3000, FrameRaw));
    run_all(jobs, "cancelled verify streams with dictionaries");

    // A stream that started reads its whole dictionary, whatever its end says
    check_dict_read(jobs[0]);
    check_dict_read(jobs[3]);

    id7_reads = 0;
    foreach (env.mem.read_requests[i]) begin
      longint unsigned lo;
      lo = env.mem.read_requests[i].addr;
      if (env.mem.read_requests[i].id == RdIdDecDict && lo < first_beat.dict_buf.addr + first_beat.dict_buf.len &&
          lo + 32 * (env.mem.read_requests[i].len + 1) > first_beat.dict_buf.addr) id7_reads++;
    end
    abz_info($sformatf("dict_verify: the verify job with a failed first source beat had %0d dictionary client bursts",
                       id7_reads));
  endtask

  // A failed dictionary beat in the inflate pass is the job's code
  task inflate_pass_error();
    abz_job jobs[$];
    for (int i = 0; i < 2; i++) begin
      abz_job job;
      job = verify_job(i, 8000, i ? 16384 : 500, i ? FrameZlib : FrameRaw);
      env.mem.inject(0, job.dict_buf.addr + (i ? 8000 : 0), 1, i ? RespDecErr : RespSlvErr, 1, RdIdDecDict);
      planned++;
      expect_error(job, ErrDictRead, $sformatf("verify, dictionary error in the inflate pass, %0d-byte dictionary",
                                               job.dict.size()));
      jobs.push_back(job);
      jobs.push_back(dict_decompress(i, 4000, 8000, FrameRaw));
      jobs.push_back(verify_job(i, 4000, 4000, FrameZlib));
    end

    // A failed dictionary beat on the compressor's read fails the job before its stream starts
    begin
      abz_job job;
      int unsigned reads;
      job = verify_job(2, 6000, 9000, FrameZlib);
      env.mem.inject(0, job.dict_buf.addr + 4000, 1, RespSlvErr, 1, RdIdCompSrc);
      planned++;
      expect_error(job, ErrDictRead, "verify, dictionary error on the compressor's read, 9,000-byte dictionary");
      jobs.push_back(job);
      jobs.push_back(verify_job(2, 4000, 4000, FrameRaw));
      run_all(jobs, "dictionary errors in the inflate pass and on the compressor's read");
      reads = 0;
      foreach (env.mem.read_requests[i]) begin
        if (env.mem.read_requests[i].id == RdIdDecDict && env.mem.read_requests[i].addr < job.dict_buf.addr + job.dict_buf.len &&
            env.mem.read_requests[i].addr + 32 * (env.mem.read_requests[i].len + 1) > job.dict_buf.addr) reads++;
      end
      abz_info($sformatf("dict_verify: the verify job with DICT_READ on the compressor's read had %0d dictionary client bursts",
                         reads));
    end
  endtask
endclass

// Reset in mid-traffic while dictionaries are read, with the memory model reset too
class abz_test_dict_reset extends abz_test_dict_base;
  function new();
    super.new("dict_reset");
  endfunction

  // Submit dictionary jobs and wait for a dictionary read of the given ID in flight
  task load(int unsigned round);
    abz_job jobs[$];
    int unsigned waited;
    bit hit;
    for (int i = 0; i < 8; i++) begin
      bytes_t plain;
      bytes_t dict;
      data(abz_data::DataText, i % 2 ? 32768 : 16384, dict);
      dict_text(abz_data::DataText, rng.range(2000, 12000), dict, plain);
      if (i % 2) jobs.push_back(decompress_dict_job(i % 4, plain, dict, i % 4 == 1 ? FrameRaw : FrameZlib));
      else jobs.push_back(compress_dict_job(i % 4, plain, dict, i % 4 == 0 ? FrameRaw : FrameZlib));
    end
    foreach (jobs[i]) env.host.submit(jobs[i]);
    if (round == 2) begin
      env.host.wait_all("jobs after the resets");
      return;
    end

    // Wait for a preload (round 0) or a priming read (round 1), then a little more
    hit = 0;
    waited = 0;
    while (!hit && waited < 40000) begin
      env.wait_cycles(1);
      waited++;
      foreach (jobs[i]) begin
        if ((round == 0) == (jobs[i].opcode == OpDecompress) &&
            env.mem.reading(round == 0 ? RdIdDecDict : RdIdCompSrc, jobs[i].dict_buf.addr,
                            jobs[i].dict_buf.addr + jobs[i].dict_buf.len)) hit = 1;
      end
    end
    if (!hit) abz_error($sformatf("dict_reset: no %s read in flight within %0d cycles",
                                  abz_pick(round == 0, "dictionary preload", "dictionary priming"), waited));
    env.wait_cycles(rng.range(0, 60));
    abz_info($sformatf("dict_reset: round %0d, reset during a %s with %0d jobs outstanding", round,
                       abz_pick(round == 0, "preload", "priming read"), env.host.outstanding()));
    env.host.stop();
    env.reset_dut(1, rng.range(1, 6));
    env.host.drop_pending();
    bring_up(8'h0f);
  endtask

  virtual task run();
    bring_up(8'h0f);
    for (int round = 0; round < 3; round++) load(round);
  endtask
endclass

// The compressor's 64 KiB figure beside a stream of 4 KiB decompress jobs with 32 KiB
// dictionaries
class abz_test_perf_dict_load extends abz_test_dict_base;
  function new();
    super.new("perf_dict_load");
  endfunction

  virtual function void configure();
    env.mem.latency = 150;
    env.mem.set_backpressure(100);
    env.axil.max_delay = 0;
  endfunction

  bytes_t dicts[4];
  bytes_t plains[4];
  bytes_t streams[4];
  abz_job loads[$];
  bit feeding;

  // Keep two 4 KiB dictionary jobs queued on each of queues 4 to 7
  task feed();
    int unsigned next;
    next = 0;
    while (feeding) begin
      for (int q = 4; q < NumQueues; q++) begin
        if (env.host.queues[q].pending.size() < 2) begin
          abz_job job;
          int unsigned k;
          k = next % 4;
          job = new();
          job.qid = q;
          job.opcode = OpDecompress;
          job.framing = FrameZlib;
          job.plain = plains[k];
          job.src = streams[k];
          job.src_buf = env.host.plain_buf(streams[k].size());
          job.dst_buf = env.host.plain_buf(plains[k].size());
          job.dict = dicts[k];
          job.dict_buf = env.host.plain_buf(dicts[k].size(), (next * 7) % 64);
          job.label = "4 KiB load job, 32 KiB dictionary";
          env.host.submit(job);
          loads.push_back(job);
          next++;
        end
      end
      env.wait_cycles(50);
    end
  endtask

  virtual task run();
    abz_job jobs[$];
    longint unsigned start;
    longint unsigned last;
    longint unsigned cycles;
    longint unsigned load_bytes;
    int unsigned load_jobs;
    real rate;
    int unsigned count;
    count = 32;
    void'($value$plusargs("PERF_JOBS=%d", count));
    bring_up('1);
    foreach (dicts[k]) begin
      data(abz_data::DataText, 32768, dicts[k]);
      dict_text(abz_data::DataText, 4096, dicts[k], plains[k]);
      zlib_stream_dict(plains[k], FrameZlib, 6, dicts[k], streams[k]);
    end

    // Start the decompress load, then the compress jobs on queues 0 to 3
    feeding = 1;
    fork
      feed();
    join_none
    env.wait_cycles(3000);
    for (int i = 0; i < count; i++) begin
      bytes_t plain;
      data(abz_data::DataText, 65536, plain);
      jobs.push_back(compress_job(i % 4, plain, FrameRaw));
    end
    foreach (jobs[i]) env.host.submit(jobs[i], 0);
    for (int q = 0; q < 4; q++) env.host.ring_doorbell(q);
    foreach (jobs[i]) begin
      while (!jobs[i].done) env.wait_cycles(10);
    end
    feeding = 0;
    env.host.wait_all("load jobs");

    last = 0;
    start = jobs[0].submit_cycle;
    foreach (jobs[i]) begin
      if (jobs[i].done_cycle > last) last = jobs[i].done_cycle;
      if (jobs[i].submit_cycle < start) start = jobs[i].submit_cycle;
    end
    cycles = last - start;
    rate = real'(count) * 65536.0 / real'(cycles);
    load_jobs = 0;
    load_bytes = 0;
    foreach (loads[i]) begin
      if (loads[i].done_cycle > start && loads[i].done_cycle <= last) begin
        load_jobs++;
        load_bytes += loads[i].plain.size();
      end
    end
    figure($sformatf("compress %0d x 64 KiB beside 32 KiB-dictionary decompress", count), rate, "B/cycle", ">= 7",
           rate >= 7.0, $sformatf("%0d cycles, text on queues 0-3, 150-cycle memory, no backpressure, doorbell to last record",
                                  cycles));
    figure("4 KiB decompress jobs with 32 KiB dictionaries meanwhile (reported)", real'(load_bytes) / real'(cycles),
           "B/cycle", "-", 1'b1, $sformatf("%0d jobs completed on queues 4-7 in the same %0d cycles", load_jobs, cycles));
    abz_info($sformatf("perf_dict_load: dictionary client held %0d bursts in flight at most", env.mem.dict_bursts_seen));
  endtask
endclass

// Latency and throughput of 4 KiB jobs with 4 KiB and 16 KiB dictionaries
class abz_test_perf_dict_latency extends abz_test_dict_base;
  function new();
    super.new("perf_dict_latency");
  endfunction

  virtual function void configure();
    env.mem.latency = 150;
    env.mem.set_backpressure(100);
    env.axil.max_delay = 0;
  endfunction

  function abz_job make(bit decompress, int unsigned q, int unsigned dict_len);
    bytes_t plain;
    bytes_t dict;
    data(abz_data::DataText, dict_len, dict);
    dict_text(abz_data::DataText, 4096, dict, plain);
    if (decompress) return decompress_dict_job(q, plain, dict, FrameZlib, 6);
    return compress_dict_job(q, plain, dict, FrameZlib);
  endfunction

  virtual task run();
    int unsigned lengths[2] = '{4096, 16384};
    bring_up('1);
    for (int d = 0; d < 2; d++) begin
      foreach (lengths[i]) begin
        abz_job jobs[$];
        string what;
        what = $sformatf("4 KiB %s, %0d KiB dictionary", abz_pick(d == 1, "decompress", "compress"), lengths[i] / 1024);
        jobs.push_back(make(d, 0, lengths[i]));
        env.wait_cycles(300);
        run_jobs(jobs, what);
        figure({what, " (reported)"}, real'(jobs[0].done_cycle - jobs[0].submit_cycle), "cycles", "-", 1'b1,
               "zlib text, 150-cycle memory, no backpressure, doorbell to record write");
      end
    end
    for (int d = 0; d < 2; d++) begin
      foreach (lengths[i]) begin
        abz_job jobs[$];
        longint unsigned cycles;
        for (int k = 0; k < 32; k++) jobs.push_back(make(d, k % NumQueues, lengths[i]));
        env.wait_cycles(300);
        foreach (jobs[k]) env.host.submit(jobs[k], 0);
        env.host.first_doorbell = 0;
        env.host.last_record = 0;
        for (int q = 0; q < NumQueues; q++) env.host.ring_doorbell(q);
        env.host.wait_all("throughput jobs");
        cycles = env.host.last_record - env.host.first_doorbell;
        figure($sformatf("32 x 4 KiB %s, %0d KiB dictionaries (reported)", abz_pick(d == 1, "decompress", "compress"),
                         lengths[i] / 1024), 32.0 * 4096.0 / real'(cycles), "B/cycle", "-", 1'b1,
               $sformatf("%0d cycles, zlib text over 8 queues, 150-cycle memory, doorbell to last record", cycles));
      end
    end
  endtask
endclass
