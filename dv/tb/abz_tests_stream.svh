// Stream tests

class abz_test_stream_base extends abz_test_dict_base;
  function new(string name);
    super.new(name);
  endfunction

  // Text whose pieces recur at distances up to 40 KiB, so that matches cross job boundaries
  function void stream_data(int unsigned len, ref bytes_t out);
    data(abz_data::DataText, len, out);
    for (int i = 0; i < len / 2048; i++) begin
      int unsigned piece;
      int unsigned to;
      int unsigned back;
      piece = rng.range(16, 300);
      to = rng.range(0, len - 1);
      back = rng.range(1, 40000);
      if (to < back || to + piece > len) continue;
      for (int k = 0; k < piece; k++) out[to+k] = out[to-back+k];
    end
  endfunction

  function void slice(const ref bytes_t source, input longint unsigned from, input longint unsigned len,
                      ref bytes_t out);
    out = new[len];
    foreach (out[i]) out[i] = source[from+i];
  endfunction

  // Decompress stream cut at the given stream offsets, the last job without more
  function void decompress_cuts(abz_stream stream, const ref bytes_t source, const ref int unsigned cuts[$],
                                ref abz_job jobs[$], input bit last_more = 0);
    int unsigned from;
    from = 0;
    for (int i = 0; i <= cuts.size(); i++) begin
      bytes_t piece;
      int unsigned to;
      to = i < cuts.size() ? cuts[i] : source.size();
      slice(source, from, to - from, piece);
      jobs.push_back(stream.add(piece, i < cuts.size() || last_more));
      from = to;
    end
  endfunction

  // Compress stream of the given job lengths, the last job without more
  function void compress_lengths(abz_stream stream, const ref bytes_t plain, const ref int unsigned lengths[$],
                                 ref abz_job jobs[$], input bit last_more = 0);
    longint unsigned from;
    from = 0;
    foreach (lengths[i]) begin
      bytes_t piece;
      slice(plain, from, lengths[i], piece);
      jobs.push_back(stream.add(piece, i < lengths.size() - 1 || last_more));
      from += lengths[i];
    end
  endfunction

  function int unsigned total(const ref int unsigned lengths[$]);
    int unsigned sum;
    sum = 0;
    foreach (lengths[i]) sum += lengths[i];
    return sum;
  endfunction

  // Pieces of one stream: data pieces for compression, sync-flushed stream pieces for
  // decompression, each from a stream of the given piece lengths
  function void pieces(opcode_e opcode, framing_e framing, const ref int unsigned lengths[$], ref bytes_t plain,
                       ref bytes_t source, ref int unsigned cuts[$]);
    int unsigned points[$];
    bytes_t empty;
    int unsigned at;
    stream_data(total(lengths), plain);
    at = 0;
    points.delete();
    for (int i = 0; i < lengths.size() - 1; i++) begin
      at += lengths[i];
      points.push_back(at);
    end
    if (opcode == OpCompress) begin
      source = plain;
      cuts = points;
    end else begin
      empty = new[0];
      sync_stream(plain, framing, 6, points, empty, source, cuts);
    end
  endfunction

  function void piece(const ref bytes_t source, const ref int unsigned cuts[$], input int index, ref bytes_t out);
    int unsigned from;
    int unsigned to;
    from = index == 0 ? 0 : cuts[index-1];
    to = index < cuts.size() ? cuts[index] : source.size();
    slice(source, from, to - from, out);
  endfunction

  function abz_stream new_stream(opcode_e opcode, framing_e framing, int unsigned q, string what = "");
    abz_stream stream;
    stream = new(env.host, opcode, framing, q, what);
    return stream;
  endfunction

  // Run a job and wait for its own record, so that cases on other queues go on meanwhile
  task run_one(abz_job job);
    env.host.submit(job);
    wait_done(job);
  endtask

  task wait_done(abz_job job);
    while (!job.done) begin
      env.wait_cycles(20);
      if (env.ctl.cycle - env.host.last_progress > env.host.stall_limit) begin
        abz_fatal($sformatf("no record for %0d cycles while waiting for %s", env.host.stall_limit, job.describe()));
      end
    end
  endtask

  // Submit jobs of one queue together and wait for their records
  task run_lane(abz_job jobs[$]);
    foreach (jobs[i]) env.host.submit(jobs[i]);
    foreach (jobs[i]) wait_done(jobs[i]);
  endtask
endclass

// Compress streams in every framing
class abz_test_stream_compress extends abz_test_stream_base;
  function new();
    super.new("stream_compress");
  endfunction

  virtual task run();
    bring_up(8'h0f);
    lengths_per_k();
    with_dictionary();
    short_streams();
  endtask

  // A first job over the window, then jobs whose last group holds every count of bytes, each
  // with the history at its limit
  task lengths_per_k();
    framing_e framings[3] = '{FrameRaw, FrameZlib, FrameGzip};
    abz_job jobs[$];
    foreach (framings[f]) begin
      abz_stream stream;
      int unsigned lengths[$];
      bytes_t plain;
      lengths.push_back(f == 1 ? 16387 : 17000);
      for (int k = 1; k <= 7; k++) lengths.push_back(rng.range(60, 400) * 8 + k);
      lengths.push_back(0);
      lengths.push_back(4096);
      lengths.push_back(rng.range(1, 5000));
      stream_data(total(lengths), plain);
      stream = new_stream(OpCompress, framings[f], f, $sformatf("compress, framing %0d", f));
      compress_lengths(stream, plain, lengths, jobs);
    end
    run_all(jobs, "compress streams with every last-group count");
  endtask

  // Streams whose first job has a preset dictionary, in raw and zlib framing
  task with_dictionary();
    int unsigned dict_lengths[3] = '{16384, 1000, 5};
    abz_job jobs[$];
    foreach (dict_lengths[d]) begin
      for (int f = 0; f < 2; f++) begin
        abz_stream stream;
        int unsigned lengths[$];
        bytes_t dict;
        bytes_t plain;
        data(abz_data::DataText, dict_lengths[d], dict);
        lengths.push_back(d == 0 ? 0 : rng.range(1, 4000));
        lengths.push_back(rng.range(3000, 9000));
        lengths.push_back(rng.range(1, 2000));
        dict_text(abz_data::DataText, total(lengths), dict, plain);
        stream = new_stream(OpCompress, f == 0 ? FrameRaw : FrameZlib, 2 * f + d % 2,
                            $sformatf("compress %s, %0d-byte dictionary", abz_pick(f == 0, "raw", "zlib"), dict_lengths[d]));
        stream.set_dict(dict);
        compress_lengths(stream, plain, lengths, jobs);
      end
    end
    run_all(jobs, "compress streams with a first-job dictionary");
  endtask

  // One-job streams and streams of empty jobs
  task short_streams();
    abz_job jobs[$];
    for (int f = 0; f < 3; f++) begin
      abz_stream stream;
      int unsigned lengths[$];
      bytes_t plain;
      lengths = '{0, 0};
      plain = new[0];
      stream = new_stream(OpCompress, framing_e'(f), f, "empty jobs");
      compress_lengths(stream, plain, lengths, jobs);
      lengths = '{1, 7, 8, 9};
      stream_data(25, plain);
      stream = new_stream(OpCompress, framing_e'(f), 3, "short jobs");
      compress_lengths(stream, plain, lengths, jobs);
    end
    run_all(jobs, "short compress streams");
  endtask
endclass

// Decompress streams split at sync flushes and at block ends
class abz_test_stream_decompress extends abz_test_stream_base;
  function new();
    super.new("stream_decompress");
  endfunction

  virtual task run();
    bring_up(8'h0f);
    sync_points();
    block_ends();
    header_only();
    ended_streams();
    empty_jobs();
  endtask

  // Empty more jobs: the first job of a raw stream, and a cont job that carries leftover bits
  // on to the next job unchanged
  task empty_jobs();
    abz_job jobs[$];
    abz_stream stream;
    bytes_t plain;
    bytes_t literal;
    bytes_t text;
    bytes_t source;
    bytes_t part;
    bytes_t empty;
    int unsigned cut;
    data(abz_data::DataLiteral, 36000, literal);
    stream_data(12000, text);
    plain = new[48000];
    foreach (plain[i]) plain[i] = i < 36000 ? literal[i] : text[i-36000];
    zlib_stream(plain, FrameRaw, 6, source);
    parser.max_distance = CtxHistBytes;
    if (!parser.check(source, FrameRaw, ignored_out)) abz_error("the stream checker rejects a zlib stream");
    cut = 0;
    foreach (parser.marks[i]) begin
      if (parser.marks[i].what == "block end" && parser.marks[i].bit_pos % 8 != 0 && cut == 0
          && (parser.marks[i].bit_pos + 7) / 8 < source.size() - 8) begin
        cut = (parser.marks[i].bit_pos + 7) / 8;
      end
    end
    if (cut == 0) abz_error("no block end inside a byte to cut at");
    empty = new[0];
    stream = new_stream(OpDecompress, FrameRaw, 1, "decompress, empty more jobs");
    jobs.push_back(stream.add(empty, 1));
    slice(source, 0, cut, part);
    jobs.push_back(stream.add(part, 1));
    jobs.push_back(stream.add(empty, 1));
    if (stream.step_of(jobs[2]).predicted.err != ErrNone || stream.step_of(jobs[2]).predicted.ctx_out.state.bit_count == 0) begin
      abz_error("the model does not carry leftover bits over an empty more job");
    end
    slice(source, cut, source.size() - cut, part);
    jobs.push_back(stream.add(part, 0));
    run_lane(jobs);
  endtask

  // Level 6 streams with a sync flush every 4 KiB and every 64 KiB, split at the flushes
  task sync_points();
    abz_job jobs[$];
    for (int f = 0; f < 3; f++) begin
      for (int size = 0; size < 2; size++) begin
        abz_stream stream;
        int unsigned points[$];
        int unsigned ends[$];
        bytes_t plain;
        bytes_t source;
        bytes_t dict;
        int unsigned step;
        if (size == 1 && f != 1) continue;
        step = size == 0 ? 4096 : 65536;
        stream_data(size == 0 ? 6 * 4096 + rng.range(1, 4095) : 65536 + rng.range(20000, 40000), plain);
        every(plain.size(), step, points);
        if (f != 2 && size == 0) data(abz_data::DataText, 32768, dict);
        else dict = new[0];
        sync_stream(plain, framing_e'(f), 6, points, dict, source, ends);
        stream = new_stream(OpDecompress, framing_e'(f), f, $sformatf("decompress, framing %0d, flush every %0d", f, step));
        if (dict.size() != 0) stream.set_dict(dict);
        decompress_cuts(stream, source, ends, jobs);
      end
    end
    run_all(jobs, "decompress streams split at sync flushes");
  endtask

  // A stream without flushes cut within 7 bits after each block end, so that the next job
  // starts with the leftover bits
  task block_ends();
    abz_job jobs[$];
    for (int f = 0; f < 2; f++) begin
      abz_stream stream;
      bytes_t plain;
      bytes_t text;
      bytes_t literal;
      bytes_t source;
      int unsigned cuts[$];
      int unsigned unaligned;
      data(abz_data::DataLiteral, 36000, literal);
      stream_data(12000, text);
      plain = new[48000];
      foreach (plain[i]) plain[i] = i < 36000 ? literal[i] : text[i-36000];
      zlib_stream(plain, framing_e'(f), 6, source);
      parser.max_distance = CtxHistBytes;
      if (!parser.check(source, f, ignored_out)) abz_error("the stream checker rejects a zlib stream");
      unaligned = 0;
      foreach (parser.marks[i]) begin
        longint unsigned at;
        if (parser.marks[i].what != "block end") continue;
        at = parser.marks[i].bit_pos;
        if ((at + 7) / 8 >= source.size() - 8) continue;
        if (at % 8 != 0) unaligned++;
        cuts.push_back((at + 7) / 8);
      end
      abz_info($sformatf("%s: %s stream of %0d bytes, %0d block ends, %0d of them inside a byte", name,
                         abz_pick(f == 0, "raw", "zlib"), source.size(), cuts.size(), unaligned));
      if (unaligned == 0) abz_error("no block ends inside a byte to cut at");
      stream = new_stream(OpDecompress, framing_e'(f), 2 + f, "decompress, cut at block ends");
      decompress_cuts(stream, source, cuts, jobs);
    end
    run_all(jobs, "decompress streams cut after block ends");
  endtask

  byte_q_t ignored_out;
  abz_model_pkg::abz_stream_checker parser = new();

  // A more job of the zlib header alone
  task header_only();
    abz_job jobs[$];
    abz_stream stream;
    bytes_t plain;
    bytes_t source;
    int unsigned cuts[$];
    stream_data(9000, plain);
    zlib_stream(plain, FrameZlib, 6, source);
    cuts = '{2};
    stream = new_stream(OpDecompress, FrameZlib, 0, "decompress, header alone");
    decompress_cuts(stream, source, cuts, jobs);
    run_all(jobs, "a more job of the header alone");
  endtask

  // A more job that meets BFINAL saves an ended context, and a cont job behind it fails CTX
  task ended_streams();
    for (int f = 0; f < 3; f++) begin
      abz_stream stream;
      bytes_t plain;
      bytes_t source;
      bytes_t first;
      bytes_t rest;
      bytes_t empty;
      abz_job job;
      int unsigned points[$];
      int unsigned ends[$];
      stream_data(12000, plain);
      points = '{5000};
      empty = new[0];
      sync_stream(plain, framing_e'(f), 6, points, empty, source, ends);
      slice(source, 0, ends[0], first);
      slice(source, ends[0], source.size() - ends[0], rest);
      stream = new_stream(OpDecompress, framing_e'(f), f, "decompress, ended by a more job");
      run_one(stream.add(first, 1));
      job = stream.add(rest, 1);
      if (stream.step_of(job).predicted.ended != 1) abz_error("the model does not end the stream at its last block");
      run_one(job);

      // Any cont job behind an ended context fails
      job = stream.add(empty, 0);
      run_one(job);
    end
  endtask
endclass

// Context faults, read and write errors, failed jobs mid-stream and descriptor checks
class abz_test_stream_errors extends abz_test_stream_base;
  function new();
    super.new("stream_errors");
  endfunction

  // Cases of one kind run in turn on their own queue, and the eight queues run side by side
  virtual task run();
    bring_up('1);
    fork
      ctx_causes(OpCompress, 0);
      ctx_causes(OpDecompress, 1);
      begin
        read_errors(OpCompress, 2);
        write_errors(OpCompress, 2);
      end
      begin
        read_errors(OpDecompress, 3);
        write_errors(OpDecompress, 3);
      end
      begin
        failed_mid_stream(OpCompress, 0, 4);
        failed_mid_stream(OpCompress, 1, 4);
        truncated(4);
      end
      begin
        failed_mid_stream(OpDecompress, 0, 5);
        failed_mid_stream(OpDecompress, 1, 5);
        unused_dictionary(5);
      end
      begin
        descriptor_combinations(OpCompress, 6);
        descriptor_extras(OpCompress, 6);
      end
      begin
        descriptor_combinations(OpDecompress, 7);
        descriptor_extras(OpDecompress, 7);
      end
    join
    guarded_save(OpCompress);
    guarded_save(OpDecompress);
    fork
      long_total(OpCompress, FrameZlib, 0);
      long_total(OpCompress, FrameGzip, 1);
      long_total(OpDecompress, FrameRaw, 2);
      long_total(OpDecompress, FrameGzip, 3);
      output_faults(OpCompress, 4);
      output_faults(OpDecompress, 5);
    join
    fork
      ctx_over_stream_errors(4, 0);
      ctx_over_stream_errors(5, 2);
      bad_trailers(0, 6);
      bad_trailers(1, 7);
    join
    check_injected(name);
  endtask

  // A save job that overflows its destination, one whose output write fails, and one with a spoilt
  // history and a failed source beat, each of which must leave its state block unwritten, then the
  // job again
  task output_faults(opcode_e opcode, int unsigned q);
    abz_stream stream;
    int unsigned lengths[$];
    int unsigned cuts[$];
    bytes_t plain;
    bytes_t source;
    bytes_t part;
    bytes_t saved;
    abz_job job;
    int unsigned at;
    lengths = '{rng.range(2000, 6000), rng.range(1500, 3000), rng.range(1, 1500)};
    pieces(opcode, FrameGzip, lengths, plain, source, cuts);
    stream = new_stream(opcode, FrameGzip, q, "output faults of a save job");
    piece(source, cuts, 0, part);
    run_one(stream.add(part, 1));
    piece(source, cuts, 1, part);

    // Destination of 100 bytes
    job = stream.add(part, 1, ErrNone, 0, 100);
    if (stream.step_of(job).predicted.err != ErrDstOverflow) abz_error("the model does not give DST_OVERFLOW for a 100-byte destination");
    job.label = "100-byte destination";
    run_one(job);

    // SLVERR on the first output write
    job = stream.add(part, 1, ErrDstWrite);
    env.mem.inject(1, job.dst_buf.addr, 1, RespSlvErr);
    planned++;
    job.label = "SLVERR on its first output write";
    run_one(job);

    // A spoilt history takes precedence over a source read error
    env.mem.read_bytes(stream.bufs[0].addr, CtxBytes, saved);
    at = CtxBytes - 1 - rng.range(0, 99);
    stream.poke(0, at, saved[at] ^ 8'h81);
    job = stream.add(part, 1, ErrCtx);
    env.mem.inject(0, job.src_buf.addr, 1, RespSlvErr);
    optional++;
    job.label = "spoilt history and SLVERR on its first source beat";
    run_one(job);
    stream.poke(0, at, saved[at]);

    run_one(stream.add(part, 1));
    piece(source, cuts, 2, part);
    run_one(stream.add(part, 0));
  endtask

  // A cont and more job with a spoilt history whose first block is bad as well, with a reserved
  // block type or a distance past the history. The history is a few thousand bytes long, so that
  // its load is likely to be still running when the decoder meets the bad block.
  task ctx_over_stream_errors(int unsigned q, int unsigned first);
    for (int c = first; c < first + 2; c++) begin
      abz_stream stream;
      int unsigned lengths[$];
      int unsigned cuts[$];
      bytes_t plain;
      bytes_t source;
      bytes_t part;
      bytes_t bad;
      bytes_t saved;
      bytes_t out_before;
      bytes_t out_after;
      abz_job job;
      framing_e framing;
      err_e code;
      int unsigned hist_len;
      int unsigned at;
      longint diff;
      framing = framing_e'(c % 3);
      code = c % 2 == 0 ? ErrBlockType : ErrDistTooFar;
      lengths = '{rng.range(4000, 12000), rng.range(500, 2000), rng.range(1, 1500)};
      pieces(OpDecompress, framing, lengths, plain, source, cuts);
      stream = new_stream(OpDecompress, framing, q, $sformatf("CTX over %s", abz_err_name(code)));
      piece(source, cuts, 0, part);
      run_one(stream.add(part, 1));
      hist_len = stream.model.ctx.history.size();
      if (stream.model.ctx.state.bit_count != 0) abz_error("a sync flush left bits over");

      // Bad first block
      if (code == ErrBlockType) begin
        piece(source, cuts, 1, bad);
        bad[0] |= 8'h06;
      end else begin
        abz_fixed_writer writer;
        writer = new();
        writer.start_block(0);
        writer.match(rng.range(3, 40), hist_len + rng.range(1, 500));
        writer.literal(8'h41);
        writer.end_block();
        writer.get(bad);
      end

      // Spoil one history byte
      env.mem.read_bytes(stream.bufs[0].addr, CtxBytes, saved);
      at = CtxBytes - 1 - rng.range(0, hist_len - 1);
      stream.poke(0, at, saved[at] ^ 8'h24);
      env.mem.read_bytes(stream.bufs[1].addr, CtxBytes, out_before);
      job = stream.add(bad, 1, ErrCtx);
      if (!stream.step_of(job).predicted.err_any) abz_error($sformatf("zlib accepts the piece meant to fail with %s", abz_err_name(code)));
      job.label = $sformatf("spoilt history and %s in its first block", abz_err_name(code));
      run_one(job);

      // No output, no counts and nothing saved
      abz_info($sformatf("%s: %s, consumed %0d, produced %0d, %0d history bytes saved", stream.name, abz_err_name(job.cqe.err),
                         job.cqe.bytes_consumed, job.cqe.bytes_produced, env.mem.ctx_history_bytes(job.uid)));
      if (job.cqe.err == ErrCtx) begin
        if (job.cqe.bytes_consumed != 0 || job.cqe.bytes_produced != 0) begin
          abz_error($sformatf("%s: CTX on the history with bytes_consumed %0d and bytes_produced %0d", job.describe(),
                              job.cqe.bytes_consumed, job.cqe.bytes_produced));
        end
        if (env.mem.ctx_history_bytes(job.uid) != 0) abz_error($sformatf("%s: %0d history bytes saved by a job that failed its history check", job.describe(), env.mem.ctx_history_bytes(job.uid)));
      end
      env.mem.read_bytes(stream.bufs[1].addr, CtxBytes, out_after);
      diff = abz_first_diff(out_after, out_before);
      if (diff >= 0) abz_error($sformatf("%s: byte %0d of %s changed", job.describe(), diff, stream.bufs[1].describe()));

      // The same piece on the restored history fails on its own error
      stream.poke(0, at, saved[at]);
      job = stream.add(bad, 1);
      stream.step_of(job).forced = code;
      job.label = $sformatf("%s in its first block", abz_err_name(code));
      run_one(job);

      piece(source, cuts, 1, part);
      run_one(stream.add(part, 1));
      piece(source, cuts, 2, part);
      run_one(stream.add(part, 0));
    end
  endtask

  // A cont job, with more and without, that meets the final block and a trailer with a wrong
  // zlib Adler-32, gzip CRC-32 or gzip ISIZE. It writes its whole output and no state block. A
  // more job may have saved its history before the trailer was read, so its history area holds
  // either the old bytes or the new history. A job behind it from the buffer it should have
  // written fails with CTX, and the job with its right trailer then passes.
  task bad_trailers(bit more, int unsigned q);
    string what[3] = '{"zlib Adler-32", "gzip CRC-32", "gzip ISIZE"};
    for (int c = 0; c < 3; c++) begin
      abz_stream stream;
      abz_stream_step step;
      abz_job jobs[$];
      abz_job job;
      int unsigned lengths[$];
      int unsigned cuts[$];
      bytes_t plain;
      bytes_t source;
      bytes_t part;
      bytes_t good;
      bytes_t bad;
      bytes_t empty;
      bytes_t old_area[2];
      bytes_t new_area[2];
      bytes_t written;
      bytes_t expected_out;
      bytes_t kept;
      framing_e framing;
      err_e code;
      int unsigned n;
      int unsigned at;
      int out_index;
      longint diff;
      framing = c == 0 ? FrameZlib : FrameGzip;
      code = c == 2 ? ErrIsize : ErrChecksum;
      lengths = '{rng.range(1000, 3000), rng.range(500, 2000), rng.range(1, 1500)};
      pieces(OpDecompress, framing, lengths, plain, source, cuts);
      stream = new_stream(OpDecompress, framing, q, $sformatf("wrong %s, %s", what[c], abz_pick(more, "more job", "last job")));
      for (int i = 0; i < 2; i++) begin
        piece(source, cuts, i, part);
        jobs.push_back(stream.add(part, 1));
      end
      run_lane(jobs);

      // Flip one bit of the checked field
      piece(source, cuts, 2, good);
      bad = good;
      n = bad.size();
      at = c == 1 ? n - 8 + rng.range(0, 3) : n - 4 + rng.range(0, 3);
      bad[at] ^= 8'h01 << rng.range(0, 7);
      foreach (old_area[i]) env.mem.read_bytes(stream.bufs[i].addr, CtxBytes, old_area[i]);
      job = stream.add(bad, more);
      step = stream.step_of(job);
      if (step.predicted.err != code) abz_error($sformatf("the model gives %s for a wrong %s, expected %s", abz_err_name(step.predicted.err), what[c], abz_err_name(code)));
      job.label = $sformatf("wrong %s", what[c]);
      out_index = more ? stream.buf_index(job.ctx_out) : -1;
      run_one(job);

      // The whole output and the whole source
      expected_out = step.predicted.out;
      abz_info($sformatf("%s: %s, consumed %0d of %0d, produced %0d of %0d, %0d history bytes saved", stream.name,
                         abz_err_name(job.cqe.err), job.cqe.bytes_consumed, n, job.cqe.bytes_produced, expected_out.size(),
                         more ? env.mem.ctx_history_bytes(job.uid) : 0));
      if (job.cqe.err == code) begin
        if (job.cqe.bytes_produced != expected_out.size() || job.cqe.bytes_consumed != n) begin
          abz_error($sformatf("%s: bytes_consumed %0d and bytes_produced %0d, expected %0d and %0d", job.describe(),
                              job.cqe.bytes_consumed, job.cqe.bytes_produced, n, expected_out.size()));
        end
      end
      if (env.mem.bytes_of(job.uid) != expected_out.size()) begin
        abz_error($sformatf("%s: %0d bytes written to the destination, expected the whole output of %0d", job.describe(),
                            env.mem.bytes_of(job.uid), expected_out.size()));
      end
      job.dst_buf.get(env.mem, expected_out.size(), written);
      diff = abz_first_diff(written, expected_out);
      if (diff >= 0) abz_error($sformatf("%s: destination differs from the output at byte %0d", job.describe(), diff));

      // Contexts: the loaded one as it was, the state block of the other as it was
      foreach (new_area[i]) env.mem.read_bytes(stream.bufs[i].addr, CtxBytes, new_area[i]);
      foreach (new_area[i]) begin
        int unsigned history_from;
        history_from = CtxBytes;
        if (i == out_index && env.mem.ctx_history_bytes(job.uid) != 0) begin
          abz_model_pkg::abz_stream_model::tail(step.predicted.history, expected_out,
              abz_model_pkg::abz_stream_model::decompress_hist_len(step.predicted.history.size(), expected_out.size()), kept);
          history_from = CtxBytes - kept.size();
          if (env.mem.ctx_history_bytes(job.uid) != kept.size() || env.mem.ctx_history_low(job.uid) != stream.bufs[i].addr + history_from) begin
            abz_error($sformatf("%s: %0d history bytes written from 0x%0h, expected none or %0d from 0x%0h", job.describe(),
                                env.mem.ctx_history_bytes(job.uid), env.mem.ctx_history_low(job.uid), kept.size(),
                                stream.bufs[i].addr + history_from));
          end
          foreach (kept[k]) begin
            if (new_area[i][history_from+k] != kept[k]) begin
              abz_error($sformatf("%s: saved history byte %0d of %0d is 0x%02h, expected 0x%02h", job.describe(), k, kept.size(),
                                  new_area[i][history_from+k], kept[k]));
              break;
            end
          end
        end
        for (int k = 0; k < history_from; k++) begin
          if (new_area[i][k] != old_area[i][k]) begin
            abz_error($sformatf("%s: byte %0d of %s changed", job.describe(), k, stream.bufs[i].describe()));
            break;
          end
        end
      end

      // The next job from the buffer the failed job should have written
      if (more) begin
        empty = new[0];
        job = stream.add_from_memory(empty, 0, out_index, -1, 3);
        if (stream.step_of(job).predicted.err != ErrCtx) abz_error("the model does not give CTX for a job behind a wrong trailer");
        job.label = "behind a wrong trailer";
        run_one(job);
      end

      job = stream.add(good, more);
      job.label = $sformatf("right %s", what[c]);
      run_one(job);
    end
  endtask

  // A stream whose total_len goes past 32 bits in its second job. A gzip stream keeps the low 32
  // bits of its true length in the forged value, so that its trailer still holds for zlib, and
  // the other framings carry into bit 32 within the job.
  task long_total(opcode_e opcode, framing_e framing, int unsigned q);
    abz_stream stream;
    int unsigned lengths[$];
    int unsigned cuts[$];
    bytes_t plain;
    bytes_t source;
    bytes_t part;
    abz_job job;
    longint unsigned total;
    lengths = '{rng.range(1000, 3000), rng.range(800, 2000), rng.range(1, 1500)};
    pieces(opcode, framing, lengths, plain, source, cuts);
    stream = new_stream(opcode, framing, q, "total_len past 32 bits");
    piece(source, cuts, 0, part);
    run_one(stream.add(part, 1));

    // Forge the length of the first job's context
    if (framing == FrameGzip) total = 64'hffff_ffff_0000_0000 + lengths[0];
    else total = 64'h1_0000_0000 - rng.range(1, 700);
    stream.forge(0, "total_len", total);
    piece(source, cuts, 1, part);
    job = stream.add_from_memory(part, 1, 0, 1, 1);
    if (stream.step_of(job).predicted.err != ErrNone) abz_error("the model rejects a context with a long total_len");
    job.label = $sformatf("total_len 0x%0h loaded", total);
    run_one(job);
    piece(source, cuts, 2, part);
    job = stream.add(part, 0);
    job.label = "last job after a long total_len";
    run_one(job);
  endtask

  // A three-job stream whose saved context is damaged before the second job, then restored
  task ctx_causes(opcode_e opcode, int unsigned q);
    string causes[10] = '{"magic", "version", "crc", "direction", "framing", "seq", "hist_len", "ended", "bit_count",
                          "history"};
    foreach (causes[c]) begin
      abz_stream stream;
      int unsigned lengths[$];
      int unsigned cuts[$];
      bytes_t plain;
      bytes_t source;
      bytes_t part;
      bytes_t saved;
      abz_job job;
      framing_e framing;
      framing = framing_e'(c % 3);
      lengths = '{rng.range(1000, 3000), rng.range(500, 2000), rng.range(1, 1500)};
      pieces(opcode, framing, lengths, plain, source, cuts);
      stream = new_stream(opcode, framing, q, $sformatf("CTX on %s", causes[c]));
      piece(source, cuts, 0, part);
      run_one(stream.add(part, 1));
      env.mem.read_bytes(stream.bufs[0].addr, CtxBytes, saved);

      // Damage the context
      case (causes[c])
        "magic": stream.forge(0, "magic", CtxMagic ^ 32'h0100_0000);
        "version": stream.forge(0, "version", CtxVersion + 1);
        "crc": stream.forge(0, "crc", 32'h0000_8000);
        "direction": stream.forge(0, "direction", opcode == OpCompress ? OpDecompress : OpCompress);
        "framing": stream.forge(0, "framing", (c + 1) % 3);
        "seq": stream.forge(0, "seq", 2);
        "hist_len": stream.forge(0, "hist_len", opcode == OpCompress ? CompDictMax + 1 : DecompDictMax + 1);
        "ended": stream.forge(0, "ended", 1);
        "bit_count": stream.forge(0, "bit_count", opcode == OpCompress ? 1 : 8);
        default: begin
          int unsigned at;
          at = CtxBytes - 1 - rng.range(0, 99);
          stream.poke(0, at, saved[at] ^ 8'h5a);
        end
      endcase
      piece(source, cuts, 1, part);
      job = stream.add_from_memory(part, 1, 0, 1, 1);
      if (stream.step_of(job).predicted.err != ErrCtx) abz_error($sformatf("the model does not give CTX for a damaged %s", causes[c]));
      job.label = $sformatf("damaged %s", causes[c]);

      // Verify every other compress job, whose inflate pass then meets the failure in its first word
      job.verify = opcode == OpCompress && c % 2 == 1;
      run_one(job);

      // Restore the context and go on
      foreach (saved[i]) if (env.mem.read_byte(stream.bufs[0].addr + i) != saved[i]) stream.poke(0, i, saved[i]);
      job = stream.add(part, 1);
      job.verify = opcode == OpCompress && c % 2 == 1;
      run_one(job);
      piece(source, cuts, 2, part);
      run_one(stream.add(part, 0));
    end
  endtask

  // SLVERR and DECERR on the state block and on the history, each followed by the job again
  task read_errors(opcode_e opcode, int unsigned q);
    for (int k = 0; k < 4; k++) begin
      abz_stream stream;
      int unsigned lengths[$];
      int unsigned cuts[$];
      bytes_t plain;
      bytes_t source;
      bytes_t part;
      abz_job job;
      longint unsigned at;
      lengths = '{rng.range(2000, 6000), rng.range(500, 2000), rng.range(1, 1500)};
      pieces(opcode, FrameRaw, lengths, plain, source, cuts);
      stream = new_stream(opcode, FrameRaw, q, $sformatf("DICT_READ on the %s", abz_pick(k < 2, "state block", "history")));
      piece(source, cuts, 0, part);
      run_one(stream.add(part, 1));
      piece(source, cuts, 1, part);
      job = stream.add(part, 1, ErrDictRead, k < 2);
      if (k < 2) at = stream.bufs[0].addr;
      else at = stream.bufs[0].addr + CtxBytes - stream.model.ctx.history.size() + rng.range(0, 40);
      env.mem.inject(0, at, 1, k % 2 ? RespDecErr : RespSlvErr);
      planned++;
      job.label = $sformatf("%s on the %s", abz_pick(k % 2 == 1, "DECERR", "SLVERR"), abz_pick(k < 2, "state block", "history"));
      run_one(job);
      run_one(stream.add(part, 1));
      piece(source, cuts, 2, part);
      run_one(stream.add(part, 0));
    end
  endtask

  // Write errors on the history and on the state block fail the job with DST_WRITE and leave the
  // state block as it was, and the job runs again from the context before it
  task write_errors(opcode_e opcode, int unsigned q);
    for (int k = 0; k < 2; k++) begin
      abz_stream stream;
      int unsigned lengths[$];
      int unsigned cuts[$];
      bytes_t plain;
      bytes_t source;
      bytes_t part;
      abz_job job;
      lengths = '{rng.range(2000, 6000), rng.range(500, 2000), rng.range(1, 1500)};
      pieces(opcode, FrameZlib, lengths, plain, source, cuts);
      stream = new_stream(opcode, FrameZlib, q, $sformatf("DST_WRITE on the %s", abz_pick(k == 0, "history", "state block")));
      piece(source, cuts, 0, part);
      run_one(stream.add(part, 1));
      piece(source, cuts, 1, part);
      job = stream.add(part, 1, ErrDstWrite);
      if (k == 0) env.mem.inject(1, stream.bufs[1].addr + CtxStateBytes, CtxHistBytes, RespSlvErr);
      else begin
        env.mem.inject(1, stream.bufs[1].addr, CtxStateBytes, RespDecErr);
        stream.step_of(job).state_open = 1;
      end
      planned++;
      job.label = $sformatf("write error on the %s", abz_pick(k == 0, "history", "state block"));
      run_one(job);
      run_one(stream.add(part, 1));
      piece(source, cuts, 2, part);
      run_one(stream.add(part, 0));
    end
  endtask

  // A job fails before its save and the next job is given as software that missed the failure
  // would give it: from the buffer the failed job should have written, or from the one it read
  task failed_mid_stream(opcode_e opcode, bit one_buffer, int unsigned q);
    abz_stream stream;
    int unsigned lengths[$];
    int unsigned cuts[$];
    bytes_t plain;
    bytes_t source;
    bytes_t part;
    abz_job jobs[$];
    abz_job job;
    for (int i = 0; i < 5; i++) lengths.push_back(rng.range(800, 2500));
    pieces(opcode, FrameGzip, lengths, plain, source, cuts);
    stream = new_stream(opcode, FrameGzip, q, $sformatf("failed job 4, %s", abz_pick(one_buffer, "one buffer", "two buffers")));
    for (int i = 0; i < 3; i++) begin
      piece(source, cuts, i, part);
      jobs.push_back(stream.add(part, 1));
    end
    run_lane(jobs);

    // Job 4 loses a source beat
    piece(source, cuts, 3, part);
    job = stream.add(part, 1, ErrSrcRead);
    env.mem.inject(0, job.src_buf.addr, 1, RespSlvErr);
    planned++;
    job.label = "SLVERR on its first source beat";
    run_one(job);

    // Job 5 as if job 4 had passed
    piece(source, cuts, 4, part);
    if (one_buffer) job = stream.add_from_memory(part, 1, 0, 1, 4);
    else job = stream.add_from_memory(part, 1, 1, 0, 4);
    if (stream.step_of(job).predicted.err != ErrCtx) abz_error("the model does not give CTX for a job behind a failed one");
    job.label = "behind a failed job";
    run_one(job);

    // Job 4 again, then job 5
    piece(source, cuts, 3, part);
    run_one(stream.add(part, 1));
    piece(source, cuts, 4, part);
    run_one(stream.add(part, 0));
  endtask

  // Bytes 40 to 63 and the flags over every combination of dict, cont and more: the fields of
  // the combination alone pass (dict with cont never does), and each field set without its flag
  // or a needed field left zero is DESC_FIELD
  task descriptor_combinations(opcode_e opcode, int unsigned q);
    string fields[4] = '{"load_addr", "dict_len", "ctx_out_addr", "stream_seq"};
    for (int combo = 0; combo < 8; combo++) begin
      bit use_dict;
      bit use_cont;
      bit use_more;
      abz_stream stream;
      abz_job jobs[$];
      abz_job job;
      bytes_t plain;
      bytes_t dict;
      bytes_t source;
      bytes_t first;
      bytes_t rest;
      int unsigned points[$];
      int unsigned ends[$];
      bytes_t empty;
      {use_more, use_cont, use_dict} = combo;
      empty = new[0];
      stream_data(3000, plain);
      data(abz_data::DataText, 1500, dict);
      stream = new_stream(opcode, FrameRaw, q, $sformatf("descriptor, dict %0d cont %0d more %0d", use_dict, use_cont, use_more));
      if (use_dict && !use_cont) stream.set_dict(dict);

      // A cont job needs a context first
      points = '{1200};
      if (opcode == OpCompress) begin
        slice(plain, 0, 1200, first);
        slice(plain, 1200, 1800, rest);
      end else begin
        if (use_dict && !use_cont) sync_stream(plain, FrameRaw, 6, points, dict, source, ends);
        else sync_stream(plain, FrameRaw, 6, points, empty, source, ends);
        slice(source, 0, ends[0], first);
        slice(source, ends[0], source.size() - ends[0], rest);
      end
      if (use_cont) run_one(stream.add(first, 1));
      if (!use_cont) rest = opcode == OpCompress ? plain : source;

      // Each field set where its flag is clear, and each needed field left zero
      foreach (fields[f]) begin
        bit needed;
        case (f)
          0: needed = use_dict || use_cont;
          1: needed = use_dict;
          2: needed = use_more;
          default: needed = use_cont;
        endcase
        if (needed && f == 3) continue;
        if (needed && f == 0 && !use_cont) continue;
        job = stream.add(rest, use_more, ErrDescField, 1);
        env.host.build_desc(job);
        job.raw_desc = 1;
        if (use_dict && use_cont) begin
          job.desc.flags.dict = 1'b1;
          job.desc.dict_len = dict.size();
        end
        case (f)
          0: job.desc.load_addr = needed ? 0 : stream.bufs[1].addr;
          1: job.desc.dict_len = needed ? 0 : 64;
          2: job.desc.ctx_out_addr = needed ? 0 : stream.bufs[1].addr;
          default: job.desc.stream_seq = 1;
        endcase
        job.label = $sformatf("%s %s", fields[f], abz_pick(needed, "zero", "without its flag"));
        jobs.push_back(job);
      end

      // dict with cont, then the combination's own fields
      job = stream.add(rest, use_more, use_dict && use_cont ? ErrDescField : ErrNone, use_dict && use_cont);
      if (use_dict && use_cont) begin
        env.host.build_desc(job);
        job.raw_desc = 1;
        job.desc.flags.dict = 1'b1;
        job.desc.dict_len = dict.size();
        job.label = "dict with cont";
      end
      jobs.push_back(job);
      run_lane(jobs);
    end
  endtask

  // Flags on a no-operation job, context addresses zero, misaligned or overlapping
  task descriptor_extras(opcode_e opcode, int unsigned q);
    abz_stream stream;
    abz_job jobs[$];
    bytes_t plain;
    bytes_t source;
    bytes_t first;
    bytes_t rest;
    bytes_t empty;
    int unsigned points[$];
    int unsigned ends[$];
    string what[9] = '{"cont on a no-operation job", "more on a no-operation job", "ctx_in_addr + 32",
                       "ctx_out_addr + 8", "ctx_in_addr zero", "ctx_out_addr equal to ctx_in_addr",
                       "contexts overlapping by 64 bytes", "contexts overlapping by 32,768 bytes",
                       "verify on a decompress cont job"};
    empty = new[0];
    stream_data(3500, plain);
    points = '{1500};
    if (opcode == OpCompress) begin
      slice(plain, 0, 1500, first);
      slice(plain, 1500, 2000, rest);
    end else begin
      sync_stream(plain, FrameZlib, 6, points, empty, source, ends);
      slice(source, 0, ends[0], first);
      slice(source, ends[0], source.size() - ends[0], rest);
    end
    stream = new_stream(opcode, FrameZlib, q, "descriptor extras");
    run_one(stream.add(first, 1));
    foreach (what[i]) begin
      abz_job job;
      if (i == 8 && opcode == OpCompress) continue;
      job = stream.add(rest, 1, ErrDescField, 1);
      env.host.build_desc(job);
      job.raw_desc = 1;
      case (i)
        0: begin job.desc = '0; job.desc.opcode = OpNop; job.desc.flags.cont = 1'b1; job.desc.load_addr = stream.bufs[0].addr; job.desc.stream_seq = 1; end
        1: begin job.desc = '0; job.desc.opcode = OpNop; job.desc.flags.more = 1'b1; job.desc.ctx_out_addr = stream.bufs[1].addr; end
        2: job.desc.load_addr += 32;
        3: job.desc.ctx_out_addr += 8;
        4: job.desc.load_addr = 0;
        5: job.desc.ctx_out_addr = job.desc.load_addr;
        6: job.desc.ctx_out_addr = job.desc.load_addr + CtxBytes - 64;
        7: job.desc.ctx_out_addr = job.desc.load_addr - 64;
        default: job.desc.flags.verify = 1'b1;
      endcase
      job.label = what[i];
      jobs.push_back(job);
    end
    jobs.push_back(stream.add(rest, 0));
    run_lane(jobs);
  endtask

  // Contexts placed back to back, between the destinations of jobs of other queues, saved with
  // full histories
  task guarded_save(opcode_e opcode);
    abz_stream stream;
    abz_job jobs[$];
    abz_job others[$];
    longint unsigned base;
    int unsigned lengths[$];
    int unsigned cuts[$];
    bytes_t plain;
    bytes_t source;
    bytes_t part;
    bytes_t other_plain;
    abz_buf below;
    abz_buf above;
    base = env.host.alloc(2 * CtxBytes + 8192, 4096);
    stream = new_stream(opcode, FrameRaw, 0, "contexts between other destinations");
    stream.use_buffers(env.host.ctx_buf_at(base + 4096, opcode, "guarded A"),
                       env.host.ctx_buf_at(base + 4096 + CtxBytes, opcode, "guarded B"));
    for (int i = 0; i < 3; i++) lengths.push_back(opcode == OpCompress ? 16500 : 33000);
    pieces(opcode, FrameRaw, lengths, plain, source, cuts);
    for (int i = 0; i < 3; i++) begin
      piece(source, cuts, i, part);
      jobs.push_back(stream.add(part, i < 2));
    end

    // Destinations that end at the first context and start after the second
    data(abz_data::DataRandom, 4000, other_plain);
    below = placed_buf(base, 4096);
    above = placed_buf(base + 4096 + 2 * CtxBytes, 4096);
    others.push_back(compress_job(1, other_plain, FrameRaw, 0, 0, 1, 4096));
    others[0].dst_buf = below;
    others.push_back(decompress_job(2, other_plain, FrameRaw, 6, 0, 0, 1, 4096));
    others[1].dst_buf = above;
    foreach (jobs[i]) env.host.submit(jobs[i]);
    foreach (others[i]) env.host.submit(others[i]);
    env.host.wait_all("saves between guarded buffers");
  endtask

  function abz_buf placed_buf(longint unsigned addr, longint unsigned len);
    abz_buf buffer;
    abz_buf::piece_t whole;
    buffer = new();
    buffer.len = len;
    buffer.addr = addr;
    whole.addr = addr;
    whole.len = len;
    buffer.pieces.push_back(whole);
    return buffer;
  endfunction

  // A more job whose input ends inside a block, and a job without more that ends at a flush
  task truncated(int unsigned q);
    for (int k = 0; k < 2; k++) begin
      abz_stream stream;
      int unsigned lengths[$];
      int unsigned cuts[$];
      bytes_t plain;
      bytes_t source;
      bytes_t part;
      abz_job job;
      lengths = '{rng.range(2000, 5000), rng.range(1000, 3000)};
      pieces(OpDecompress, FrameZlib, lengths, plain, source, cuts);
      stream = new_stream(OpDecompress, FrameZlib, q, abz_pick(k == 0, "more job cut inside a block", "last job ending at a flush"));
      if (k == 0) begin
        slice(source, 0, cuts[0] - rng.range(10, 200), part);
        job = stream.add(part, 1);
      end else begin
        piece(source, cuts, 0, part);
        job = stream.add(part, 0);
      end
      if (stream.step_of(job).predicted.err != ErrTruncated) abz_error("the model does not give TRUNCATED");
      run_one(job);
      piece(source, cuts, 0, part);
      run_one(stream.add(part, 1));
      piece(source, cuts, 1, part);
      run_one(stream.add(part, 0));
    end
  endtask

  // A zlib stream without FDICT given a dictionary keeps it out of the history, so a distance
  // into it fails in the next job, and a distance to the first byte produced passes
  task unused_dictionary(int unsigned q);
    for (int k = 0; k < 2; k++) begin
      abz_stream stream;
      bytes_t plain;
      bytes_t dict;
      bytes_t source;
      bytes_t first;
      bytes_t empty;
      bytes_t part;
      int unsigned points[$];
      int unsigned ends[$];
      abz_fixed_writer writer;
      abz_job job;
      empty = new[0];
      data(abz_data::DataText, 1024, dict);
      data(abz_data::DataText, 3000, plain);
      points = '{plain.size()};
      sync_stream(plain, FrameZlib, 6, points, empty, source, ends);
      slice(source, 0, ends[0], first);
      stream = new_stream(OpDecompress, FrameZlib, q, "dictionary not in force");
      stream.set_dict(dict);
      run_one(stream.add(first, 1));

      // A fixed block copying from 10 bytes before the output, or from its first byte
      writer = new();
      writer.start_block(1);
      writer.literal(8'h41);
      writer.match(5, k == 0 ? plain.size() + 11 : plain.size() + 1);
      writer.end_block();
      writer.get(part);

      // Trailer over the whole output
      begin
        bytes_t whole;
        int unsigned check;
        whole = new[plain.size() + 6](plain);
        whole[plain.size()] = 8'h41;
        for (int i = 0; i < 5; i++) whole[plain.size()+1+i] = plain[i];
        check = abz_adler32(whole);
        part = new[part.size() + 4](part);
        for (int i = 0; i < 4; i++) part[part.size()-4+i] = check[31-8*i-:8];
      end
      job = stream.add(part, 0);
      if (k == 0) begin
        if (stream.step_of(job).predicted.err == ErrNone && !stream.step_of(job).predicted.err_any) begin
          abz_error("zlib accepts a distance into a dictionary that is not in force");
        end
        stream.step_of(job).forced = ErrDistTooFar;
        job.label = "distance into the unused dictionary";
      end else begin
        if (stream.step_of(job).predicted.err != ErrNone) abz_error("the model rejects a distance to the first byte produced");
        job.label = "distance to the first byte produced";
      end
      run_one(job);
    end
  endtask
endclass

// Verify on stream compress jobs, and a new stream right behind another on its buffers
class abz_test_stream_verify extends abz_test_stream_base;
  function new();
    super.new("stream_verify");
  endfunction

  virtual task run();
    bring_up('1);
    beside_decompress();
    reused_buffers();
  endtask

  // Decompress jobs on queues 4 to 7 keep the inflate pass waiting for the decompressor
  task beside_decompress();
    abz_job jobs[$];
    for (int f = 0; f < 3; f++) begin
      abz_stream stream;
      int unsigned lengths[$];
      bytes_t plain;
      lengths.push_back(rng.range(16400, 18000));
      for (int i = 0; i < 2; i++) lengths.push_back(rng.range(2000, 6000));
      lengths.push_back(rng.range(1, 2000));
      stream_data(total(lengths), plain);
      stream = new_stream(OpCompress, framing_e'(f), f, $sformatf("verified, framing %0d", f));
      compress_lengths(stream, plain, lengths, jobs);
      foreach (jobs[i]) if (jobs[i].stream == stream) jobs[i].verify = 1;
    end
    for (int i = 0; i < 8; i++) begin
      bytes_t plain;
      data(abz_data::DataText, rng.range(6000, 16000), plain);
      jobs.push_back(decompress_job(4 + i % 4, plain, framing_e'(i % 3), 6));
    end
    run_all(jobs, "verified stream jobs beside decompress jobs");
  endtask

  // Stream Y starts on the buffers of stream X right behind X's last job, which is verified and
  // loads the buffer that Y's second job saves into
  task reused_buffers();
    for (int round = 0; round < 2; round++) begin
      abz_stream first;
      abz_stream second;
      abz_job jobs[$];
      int unsigned lengths[$];
      bytes_t plain;
      lengths = '{16500, 3000, 2000};
      stream_data(total(lengths), plain);
      first = new_stream(OpCompress, FrameZlib, 3, "buffers handed on");
      compress_lengths(first, plain, lengths, jobs);
      foreach (jobs[i]) jobs[i].verify = 1;
      if (round == 0) begin
        second = new_stream(OpCompress, FrameRaw, 3, "on the buffers of the stream before");
        lengths = '{16390, 3000, 1000};
        stream_data(total(lengths), plain);
      end else begin
        bytes_t source;
        int unsigned points[$];
        int unsigned ends[$];
        bytes_t empty;
        second = new_stream(OpDecompress, FrameRaw, 3, "decompress on compress buffers");
        empty = new[0];
        stream_data(24000, plain);
        points = '{12000, 18000};
        sync_stream(plain, FrameRaw, 6, points, empty, source, ends);
        second.use_buffers(first.bufs[0], first.bufs[1]);
        decompress_cuts(second, source, ends, jobs);
        run_all(jobs, "a decompress stream behind a compress stream on its buffers");
        continue;
      end
      second.use_buffers(first.bufs[0], first.bufs[1]);
      compress_lengths(second, plain, lengths, jobs);
      run_all(jobs, "a stream behind another on its buffers");
    end
  endtask
endclass

// Reset and quiesce between the jobs of a stream
class abz_test_stream_reset extends abz_test_stream_base;
  function new();
    super.new("stream_reset");
  endfunction

  abz_stream streams[$];
  bytes_t sources[$];
  int unsigned cut_lists[$][$];

  virtual task run();
    bring_up(8'h0f);
    make_streams();
    quiesce_between(0);
    quiesce_between(1);
    reset_traffic();
    finish_all();
  endtask

  // Two streams of each direction, each of ten pieces, on queues 0 to 3
  function void make_streams();
    for (int i = 0; i < 4; i++) begin
      abz_stream stream;
      bytes_t plain;
      bytes_t source;
      int unsigned points[$];
      int unsigned ends[$];
      bytes_t empty;
      opcode_e opcode;
      opcode = i % 2 ? OpDecompress : OpCompress;
      empty = new[0];
      stream_data(10 * 2500, plain);
      every(plain.size(), 2500, points);
      if (opcode == OpCompress) begin
        source = plain;
        ends = points;
      end else begin
        sync_stream(plain, framing_e'(i % 3), 6, points, empty, source, ends);
      end
      stream = new_stream(opcode, framing_e'(i % 3), i, "across resets");
      streams.push_back(stream);
      sources.push_back(source);
      cut_lists.push_back(ends);
    end
  endfunction

  function void next_piece(int index, ref bytes_t out);
    int unsigned at;
    int unsigned from;
    int unsigned to;
    bytes_t source;
    source = sources[index];
    at = streams[index].model.next_seq;
    from = at == 0 ? 0 : cut_lists[index][at-1];
    to = at < cut_lists[index].size() ? cut_lists[index][at] : source.size();
    slice(source, from, to - from, out);
  endfunction

  function bit has_more(int index);
    return streams[index].model.next_seq < cut_lists[index].size();
  endfunction

  // Submit the next few pieces of every stream, in order
  task submit_pieces(int unsigned count);
    for (int k = 0; k < count; k++) begin
      foreach (streams[i]) begin
        bytes_t part;
        if (streams[i].model.next_seq > cut_lists[i].size() || streams[i].model.ended) continue;
        next_piece(i, part);
        env.host.submit(streams[i].add(part, has_more(i)));
      end
    end
  endtask

  // Quiesce with stream jobs queued or in flight, reset the engine alone, and resume every stream
  // from its last context
  task quiesce_between(bit in_flight);
    submit_pieces(2);
    if (!in_flight) env.host.wait_all("stream jobs before the quiesce");
    else env.wait_cycles(rng.range(1000, 6000));
    env.quiesce();
    env.wait_cycles(20);
    for (int q = 0; q < 4; q++) env.host.drain_cq(q);
    env.host.stop();
    env.reset_dut(0, rng.range(1, 4));
    env.host.drop_pending();
    resume("quiesce and engine reset");
  endtask

  // Reset the engine and the memory model in mid-traffic. Records already in the CQ are taken
  // first, because a job behind one of them may have written the other buffer.
  task reset_traffic();
    submit_pieces(3);
    env.wait_cycles(rng.range(3000, 12000));
    env.host.stop();
    env.reset_dut(1, rng.range(1, 6));
    for (int q = 0; q < 4; q++) env.host.drain_cq(q);
    env.host.drop_pending();
    resume("reset in mid-traffic");
  endtask

  task resume(string what);
    foreach (streams[i]) begin
      int unsigned seq;
      seq = streams[i].rollback();
      abz_info($sformatf("%s: %s, %s resumes at job %0d", name, what, streams[i].name, seq + 1));
    end
    bring_up(8'h0f);
  endtask

  task finish_all();
    submit_pieces(12);
    env.host.wait_all("the rest of every stream");
    foreach (streams[i]) begin
      if (!streams[i].model.ended) abz_error($sformatf("%s did not reach its end", streams[i].name));
    end
  endtask
endclass

// Save jobs of a queue that enters its error state or is disabled while they run
class abz_test_stream_queue extends abz_test_stream_base;
  function new();
    super.new("stream_queue");
  endfunction

  // Keep read requests, so that a job can be stopped on its first source read
  virtual function void configure();
    super.configure();
    env.mem.keep_reads = 1;
  endfunction

  virtual task run();
    bring_up(8'h3f);
    fork
      held(OpCompress, 0, "clear");
      held(OpDecompress, 1, "clear");
      held(OpCompress, 2, "disable");
      held(OpDecompress, 3, "disable");
      held(OpCompress, 4, "disable running");
      held(OpDecompress, 5, "disable running");
    join
  endtask

  // Wait for the first source read of a job or for its history bytes, failing after a number of
  // cycles
  task wait_for_bytes(abz_job job, bit history, longint unsigned count, string what);
    int unsigned waited;
    waited = 0;
    while (history ? env.mem.ctx_history_bytes(job.uid) < count
                   : env.mem.reads_after(job.src_buf.addr, job.src_buf.addr + job.src_buf.len, 0) == 0) begin
      env.wait_cycles(20);
      waited += 20;
      if (waited > 400000) abz_fatal($sformatf("%s: %s never came", job.describe(), what));
    end
  endtask

  // A cont and more job of 60,000 bytes of data is stopped in its queue after its first source
  // read: by an SQ doorbell error, after which the error is cleared or the queue disabled, or by
  // a disable alone. Its state block must wait with its record, and go with it when the queue is
  // disabled, after which the job runs again from the context before it.
  task held(opcode_e opcode, int unsigned q, string how);
    abz_stream stream;
    int unsigned lengths[$];
    int unsigned cuts[$];
    bytes_t plain;
    bytes_t source;
    bytes_t part;
    abz_job job;
    bit [31:0] value;
    longint unsigned history;
    string what;
    what = $sformatf("queue %0d, %s", q, how);
    lengths = '{rng.range(1000, 3000), 60000, rng.range(1, 1500)};
    pieces(opcode, FrameZlib, lengths, plain, source, cuts);
    stream = new_stream(opcode, FrameZlib, q, how);
    piece(source, cuts, 0, part);
    run_one(stream.add(part, 1));
    piece(source, cuts, 1, part);
    job = stream.add(part, 1);
    job.label = $sformatf("stopped in its queue (%s)", how);
    history = stream.step_of(job).predicted.ctx_out.history.size();
    env.host.submit(job);
    wait_for_bytes(job, 0, 0, "the first source read");

    // Stop the queue while the job runs
    if (how == "disable running") begin
      env.axil.write(qreg(q, QCtrl), 0);
    end else begin
      env.axil.write(qreg(q, QSqTail), env.host.queues[q].sq_size);
      env.axil.read(qreg(q, QErrCause), value);
      if (value[3:0] != 4) abz_error($sformatf("%s: Q_ERR_CAUSE %0d after a bad SQ doorbell, expected 4", what, value[3:0]));
    end
    if (env.mem.ctx_history_bytes(job.uid) != 0 || job.done) abz_error($sformatf("%s: case not reached, the save began before the queue stopped", what));
    abz_info($sformatf("%s: %s stopped with %0d output bytes written", name, what, env.mem.bytes_of(job.uid)));

    // The history is saved, and the state block and the record wait
    wait_for_bytes(job, 1, history, "the history save");
    env.wait_cycles(3000);
    if (env.mem.ctx_state_bytes(job.uid) != 0) abz_error($sformatf("%s: state block written while the queue is stopped", what));
    if (job.done) abz_error($sformatf("%s: record written while the queue is stopped", what));
    abz_info($sformatf("%s: %s, %0d history bytes saved, state block and record held", name, what, history));

    if (how == "clear") begin
      env.axil.write(qreg(q, QErrClear), 1);
      wait_done(job);
      env.axil.write(qreg(q, QIntStatus), 32'h1 << IntErr);
    end else begin
      int unsigned waited;
      if (how == "disable") env.axil.write(qreg(q, QCtrl), 0);
      waited = 0;
      do begin
        env.wait_cycles(100);
        env.axil.read(qreg(q, QStatus), value);
        if (++waited > 3000) abz_fatal($sformatf("%s: Q_STATUS.BUSY of the disabled queue never cleared", what));
      end while (value[QStatusBusy]);
      env.host.drain_cq(q);
      env.axil.read(qreg(q, QDiscard), value);
      if (value[15:0] != 1) abz_error($sformatf("%s: Q_DISCARD %0d, expected 1", what, value[15:0]));
      if (job.done) abz_error($sformatf("%s: record written by a disabled queue", what));
      if (env.mem.ctx_state_bytes(job.uid) != 0) abz_error($sformatf("%s: state block written by a disabled queue", what));

      // Forget the job and bring the queue back on a fresh ring
      env.mem.revoke(job.uid);
      env.sb.forget(job);
      env.host.queues[q].pending.delete();
      void'(stream.rollback());
      env.host.setup_queue(q);
      job = stream.add(part, 1);
      job.label = "the job again after the disable";
      run_one(job);
    end
    piece(source, cuts, 2, part);
    run_one(stream.add(part, 0));
  endtask
endclass

// Latency, throughput, save and load costs of streams (perf_stream), and plain jobs beside
// streams (perf_stream_load)
class abz_test_perf_stream extends abz_test_stream_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    env.mem.latency = 150;
    env.mem.set_backpressure(100);
    env.axil.max_delay = 0;
  endfunction

  virtual task run();
    bring_up('1);
    if (name == "perf_stream") begin
      for (int d = 0; d < 2; d++) latency(d ? OpDecompress : OpCompress);
      for (int d = 0; d < 2; d++) throughput(d ? OpDecompress : OpCompress);
    end else begin
      same_direction(OpCompress);
      same_direction(OpDecompress);
      compress_beside_decompress_stream();
    end
  endtask

  function string direction(opcode_e opcode);
    return opcode == OpCompress ? "compress" : "decompress";
  endfunction

  // Pieces of a text stream of the direction, cut every step bytes of data
  bytes_t plain;

  function void stream_pieces(opcode_e opcode, framing_e framing, int unsigned len, int unsigned step,
                              ref bytes_t source, ref int unsigned cuts[$]);
    int unsigned points[$];
    bytes_t empty;
    empty = new[0];
    stream_data(len, plain);
    every(len, step, points);
    if (opcode == OpCompress) begin
      source = plain;
      cuts = points;
    end else begin
      sync_stream(plain, framing, 6, points, empty, source, cuts);
    end
  endfunction

  function void cut(const ref bytes_t source, const ref int unsigned cuts[$], input int index, ref bytes_t out);
    int unsigned from;
    int unsigned to;
    from = index == 0 ? 0 : cuts[index-1];
    to = index < cuts.size() ? cuts[index] : source.size();
    slice(source, from, to - from, out);
  endfunction

  task timed(abz_job job, output longint unsigned cycles);
    abz_job jobs[$];
    jobs.push_back(job);
    env.wait_cycles(300);
    run_jobs(jobs, job.label);
    cycles = job.done_cycle - job.submit_cycle;
  endtask

  // A 4 KiB job with a full history, with and without its save and load, and a plain job
  task latency(opcode_e opcode);
    abz_stream stream;
    bytes_t source;
    bytes_t part;
    int unsigned cuts[$];
    int unsigned history;
    longint unsigned plain_cycles;
    longint unsigned load_cycles;
    longint unsigned both_cycles;
    abz_job job;
    history = opcode == OpCompress ? CompDictMax : DecompDictMax;
    stream_pieces(opcode, FrameZlib, history + 2 * 4096, 4096, source, cuts);
    stream = new_stream(opcode, FrameZlib, 0, "latency");
    for (int i = 0; i < history / 4096; i++) begin
      cut(source, cuts, i, part);
      run_one(stream.add(part, 1));
    end

    // Plain job of the same data, then cont and more, then cont alone
    cut(source, cuts, history / 4096, part);
    if (opcode == OpCompress) begin
      timed(compress_job(1, part, FrameRaw), plain_cycles);
    end else begin
      bytes_t piece_plain;
      slice(plain, history, 4096, piece_plain);
      timed(decompress_job(1, piece_plain, FrameRaw, 6), plain_cycles);
    end
    job = stream.add(part, 1);
    job.label = "4 KiB cont and more";
    timed(job, both_cycles);
    cut(source, cuts, history / 4096 + 1, part);
    job = stream.add(part, 0);
    job.label = "4 KiB cont";
    timed(job, load_cycles);
    figure($sformatf("%s 4 KiB cont and more, full history", direction(opcode)), real'(both_cycles), "cycles", "-", 1'b1,
           $sformatf("%0d-byte history, zlib text, 150-cycle memory, doorbell to record write", history));
    figure($sformatf("%s load of a full history (cont less plain)", direction(opcode)), real'(load_cycles) - real'(plain_cycles),
           "cycles", "-", 1'b1, $sformatf("4 KiB job: %0d cycles cont, %0d plain", load_cycles, plain_cycles));
    figure($sformatf("%s save of a full history (cont and more less cont)", direction(opcode)),
           real'(both_cycles) - real'(load_cycles), "cycles", "-", 1'b1,
           $sformatf("4 KiB jobs: %0d cycles cont and more, %0d cont", both_cycles, load_cycles));
  endtask

  // One stream of 16 jobs of 4 KiB and one of 4 jobs of 64 KiB, submitted at once
  task throughput(opcode_e opcode);
    int unsigned steps[2] = '{4096, 65536};
    int unsigned counts[2] = '{16, 4};
    foreach (steps[s]) begin
      abz_stream stream;
      abz_job jobs[$];
      bytes_t source;
      bytes_t part;
      int unsigned cuts[$];
      longint unsigned cycles;
      stream_pieces(opcode, FrameRaw, steps[s] * counts[s], steps[s], source, cuts);
      stream = new_stream(opcode, FrameRaw, 0, "throughput");
      for (int i = 0; i < counts[s]; i++) begin
        cut(source, cuts, i, part);
        jobs.push_back(stream.add(part, i < counts[s] - 1));
      end
      env.wait_cycles(300);
      foreach (jobs[i]) env.host.submit(jobs[i], 0);
      env.host.first_doorbell = 0;
      env.host.last_record = 0;
      env.host.ring_doorbell(0);
      env.host.wait_all("throughput stream");
      cycles = env.host.last_record - env.host.first_doorbell;
      figure($sformatf("%s stream of %0d x %0d KiB", direction(opcode), counts[s], steps[s] / 1024),
             real'(steps[s] * counts[s]) / real'(cycles), "B/cycle", "-", 1'b1,
             $sformatf("%0d cycles, one queue, text, 150-cycle memory, doorbell to last record", cycles));
    end
  endtask

  // Keep each of the given queues busy with a stream of 4 KiB jobs of a direction
  abz_stream feeders[$];
  bytes_t feed_sources[$];
  int unsigned feed_cuts[$][$];
  int unsigned feed_next[$];
  bit feeding;
  abz_job fed[$];

  function void start_feeders(opcode_e opcode, int unsigned first_queue, int unsigned count);
    feeders.delete();
    feed_sources.delete();
    feed_cuts.delete();
    feed_next.delete();
    fed.delete();
    for (int q = first_queue; q < first_queue + count; q++) begin
      bytes_t source;
      int unsigned cuts[$];
      stream_pieces(opcode, FrameRaw, 96 * 4096, 4096, source, cuts);
      feeders.push_back(new_stream(opcode, FrameRaw, q, "load"));
      feed_sources.push_back(source);
      feed_cuts.push_back(cuts);
      feed_next.push_back(0);
    end
  endfunction

  task feed();
    while (feeding) begin
      foreach (feeders[i]) begin
        if (env.host.queues[feeders[i].qid].pending.size() < 2 && feed_next[i] < feed_cuts[i].size()) begin
          bytes_t part;
          bytes_t source;
          int unsigned cuts[$];
          abz_job job;
          source = feed_sources[i];
          cuts = feed_cuts[i];
          cut(source, cuts, feed_next[i], part);
          job = feeders[i].add(part, 1);
          env.host.submit(job);
          fed.push_back(job);
          feed_next[i]++;
        end
      end
      env.wait_cycles(50);
    end
  endtask

  // Plain jobs on queues 0 to 3 with streams of their own direction on queues 4 to 7
  task same_direction(opcode_e opcode);
    abz_job jobs[$];
    longint unsigned start;
    longint unsigned last;
    longint unsigned bytes;
    start_feeders(opcode, 4, 4);
    feeding = 1;
    fork
      feed();
    join_none
    env.wait_cycles(3000);
    for (int i = 0; i < 16; i++) begin
      bytes_t plain;
      if (opcode == OpCompress && i >= 8) break;
      data(abz_data::DataText, opcode == OpCompress ? 65536 : 4096, plain);
      if (opcode == OpCompress) jobs.push_back(compress_job(i % 4, plain, FrameRaw));
      else jobs.push_back(decompress_job(i % 4, plain, FrameZlib, 6));
    end
    foreach (jobs[i]) env.host.submit(jobs[i], 0);
    for (int q = 0; q < 4; q++) env.host.ring_doorbell(q);
    foreach (jobs[i]) while (!jobs[i].done) env.wait_cycles(10);
    feeding = 0;
    env.host.wait_all("stream load jobs");
    foreach (feed_next[i]) begin
      if (feed_next[i] >= feed_cuts[i].size()) abz_error("a load stream ran out of pieces before the plain jobs ended");
    end
    start = jobs[0].submit_cycle;
    last = 0;
    bytes = 0;
    foreach (jobs[i]) begin
      if (jobs[i].done_cycle > last) last = jobs[i].done_cycle;
      if (jobs[i].submit_cycle < start) start = jobs[i].submit_cycle;
      bytes += jobs[i].plain.size();
    end
    figure($sformatf("plain %s beside %s streams", direction(opcode), direction(opcode)),
           real'(bytes) / real'(last - start), "B/cycle", "-", 1'b1,
           $sformatf("%0d jobs of %0d KiB on queues 0-3, 4 KiB stream jobs on queues 4-7, %0d cycles",
                     jobs.size(), opcode == OpCompress ? 64 : 4, last - start));
  endtask

  // The compressor's 64 KiB figure over 32 jobs beside a decompress stream of 4 KiB jobs
  task compress_beside_decompress_stream();
    abz_job jobs[$];
    longint unsigned start;
    longint unsigned last;
    real rate;
    int unsigned count;
    int unsigned stream_jobs;
    count = 32;
    void'($value$plusargs("PERF_JOBS=%d", count));
    start_feeders(OpDecompress, 4, 1);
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
    foreach (jobs[i]) while (!jobs[i].done) env.wait_cycles(10);
    feeding = 0;
    env.host.wait_all("decompress stream jobs");
    start = jobs[0].submit_cycle;
    last = 0;
    foreach (jobs[i]) begin
      if (jobs[i].done_cycle > last) last = jobs[i].done_cycle;
      if (jobs[i].submit_cycle < start) start = jobs[i].submit_cycle;
    end
    stream_jobs = 0;
    foreach (fed[i]) if (fed[i].done_cycle > start && fed[i].done_cycle <= last) stream_jobs++;
    rate = real'(count) * 65536.0 / real'(last - start);
    figure($sformatf("compress %0d x 64 KiB beside a decompress stream", count), rate, "B/cycle", ">= 7", rate >= 7.0,
           $sformatf("%0d cycles, text on queues 0-3, 4 KiB stream jobs on queue 4 (%0d completed meanwhile)",
                     last - start, stream_jobs));
  endtask
endclass
