// Test base

class abz_test;
  string  name;
  abz_env env;
  abz_rng rng;
  bit     perf_failed;
  bit     injects_integrity;

  function new(string name);
    this.name = name;
  endfunction

  function void attach(abz_env env);
    this.env = env;
    rng = new(env.seed ^ 64'h74657374);
  endfunction

  // Functional tests run with random latency and backpressure
  virtual function void configure();
    env.mem.latency = rng.range(40, 200);
    env.mem.set_backpressure(rng.range(60, 100));
    env.mem.interleave = rng.chance(70);
    env.axil.max_delay = rng.range(0, 3);
    abz_info($sformatf("%s: memory latency %0d, ready/valid %0d%%, R interleave %0d", name,
                       env.mem.latency, env.mem.ar_ready_pct, env.mem.interleave));
  endfunction

  virtual task run();
  endtask

  // Reset release, first-cycle access and queue bring-up
  task bring_up(bit [NumQueues-1:0] mask = '1, int unsigned sq_log2 = 6, int unsigned cq_log2 = 6,
                bit irq_mix = 0);
    env.first_cycle_access();
    for (int q = 0; q < NumQueues; q++) begin
      if (mask[q]) begin
        env.host.setup_queue(q, sq_log2, cq_log2, rng.range(1, 4), irq_mix && q[0],
                             irq_mix ? rng.range(1, 3) : 1, irq_mix ? 300 : 0);
      end
    end
    env.host.enable_engine();
    env.host.start();
  endtask

  function longint unsigned dst_bound(longint unsigned len);
    return len + 5 * (len / 65535 + 1) + len / 64 + 64;
  endfunction

  function abz_buf make_buf(longint unsigned len, bit sg, int unsigned entries);
    if (sg) return env.host.sg_buf(len, entries, 1, rng.range(0, 2));
    return env.host.plain_buf(len, rng.chance(50) ? rng.range(0, 63) : 0);
  endfunction

  function abz_job compress_job(int unsigned q, const ref bytes_t data, input framing_e framing,
                                bit src_sg = 0, bit dst_sg = 0, int unsigned entries = 6,
                                longint dst_len = -1);
    abz_job job;
    job = new();
    job.qid = q;
    job.opcode = OpCompress;
    job.framing = framing;
    job.src = data;
    job.plain = data;
    job.src_buf = make_buf(data.size(), src_sg, entries);
    job.dst_buf = make_buf(dst_len < 0 ? dst_bound(data.size()) : dst_len, dst_sg, entries);
    return job;
  endfunction

  // zlib stream of the data at a level
  function void zlib_stream(const ref bytes_t data, input framing_e framing, input int level,
                           ref bytes_t stream);
    int rc;
    rc = abz_zlib_dpi_pkg::deflate_bytes(int'(framing), level, data, stream);
    if (rc < 0) abz_fatal($sformatf("zlib deflate failed with %0d", rc));
  endfunction

  function abz_job decompress_job(int unsigned q, const ref bytes_t plain, input framing_e framing,
                                  int level = 6, bit src_sg = 0, bit dst_sg = 0,
                                  int unsigned entries = 6, longint dst_len = -1);
    abz_job job;
    job = new();
    job.qid = q;
    job.opcode = OpDecompress;
    job.framing = framing;
    job.plain = plain;
    zlib_stream(plain, framing, level, job.src);
    job.src_buf = make_buf(job.src.size(), src_sg, entries);
    job.dst_buf = make_buf(dst_len < 0 ? plain.size() : dst_len, dst_sg, entries);
    job.label = $sformatf("level %0d, %0d bytes", level, plain.size());
    return job;
  endfunction

  // Decompress job of a given stream, judged against zlib
  function abz_job stream_job(int unsigned q, const ref bytes_t stream, input framing_e framing,
                              longint unsigned dst_len);
    abz_job job;
    job = new();
    job.qid = q;
    job.opcode = OpDecompress;
    job.framing = framing;
    job.src = stream;
    job.expect_kind = abz_job::ExpectZlib;
    job.src_buf = make_buf(stream.size(), 0, 1);
    job.dst_buf = make_buf(dst_len, 0, 1);
    return job;
  endfunction

  // Preset dictionaries

  // Place a job's dictionary at a byte offset, random unless given
  function void attach_dict(abz_job job, const ref bytes_t dict, input int offset = -1);
    job.dict = dict;
    job.dict_buf = env.host.plain_buf(dict.size(), offset < 0 ? rng.range(0, 63) : offset);
  endfunction

  function abz_job compress_dict_job(int unsigned q, const ref bytes_t data, const ref bytes_t dict,
                                     input framing_e framing, bit src_sg = 0, bit dst_sg = 0,
                                     int unsigned entries = 6, longint dst_len = -1);
    abz_job job;
    job = compress_job(q, data, framing, src_sg, dst_sg, entries, dst_len);
    attach_dict(job, dict);
    job.label = $sformatf("%0d-byte dictionary", dict.size());
    return job;
  endfunction

  // zlib stream of the data with a preset dictionary
  function void zlib_stream_dict(const ref bytes_t data, input framing_e framing, input int level,
                                 const ref bytes_t dict, ref bytes_t stream);
    int rc;
    rc = abz_zlib_dpi_pkg::deflate_bytes_dict(int'(framing), level, dict, data, stream);
    if (rc < 0) abz_fatal($sformatf("zlib deflate with a %0d-byte dictionary failed with %0d", dict.size(), rc));
  endfunction

  function abz_job decompress_dict_job(int unsigned q, const ref bytes_t plain, const ref bytes_t dict,
                                       input framing_e framing, int level = 6, bit src_sg = 0,
                                       bit dst_sg = 0, int unsigned entries = 6, longint dst_len = -1);
    abz_job job;
    job = new();
    job.qid = q;
    job.opcode = OpDecompress;
    job.framing = framing;
    job.plain = plain;
    zlib_stream_dict(plain, framing, level, dict, job.src);
    job.src_buf = make_buf(job.src.size(), src_sg, entries);
    job.dst_buf = make_buf(dst_len < 0 ? plain.size() : dst_len, dst_sg, entries);
    attach_dict(job, dict);
    job.label = $sformatf("level %0d, %0d bytes, %0d-byte dictionary", level, plain.size(), dict.size());
    return job;
  endfunction

  // Decompress job of a given stream and dictionary, judged against zlib with that dictionary
  function abz_job stream_dict_job(int unsigned q, const ref bytes_t stream, const ref bytes_t dict,
                                   input framing_e framing, longint unsigned dst_len);
    abz_job job;
    job = stream_job(q, stream, framing, dst_len);
    attach_dict(job, dict);
    return job;
  endfunction

  // Dictionary of a data class with slices of the job's data copied in, so that the job's
  // matches reach into it
  function void related_dict(abz_data::kind_e kind, abz_rng source, int unsigned len, const ref bytes_t plain,
                             ref bytes_t dict);
    abz_data::make(kind, source, len, dict);
    if (plain.size() < 8 || len < 8) return;
    for (int i = 0; i < 1 + len / 2048; i++) begin
      int unsigned piece;
      int unsigned from;
      int unsigned to;
      piece = source.range(8, plain.size() < 200 ? plain.size() : 200);
      if (piece > len) piece = len;
      from = source.range(0, plain.size() - piece);
      to = source.range(0, len - piece);
      for (int k = 0; k < piece; k++) dict[to+k] = plain[from+k];
    end
  endfunction

  // Turn a share of the jobs into dictionary jobs. The choice and the dictionaries come from a
  // generator of their own, so that the jobs' data stays that of the seed.
  abz_rng dict_rng;

  function void maybe_dict(abz_job job, int unsigned pct = 37);
    bytes_t dict;
    int unsigned len;
    if (dict_rng == null) dict_rng = new(env.seed ^ 64'h6469_6374);
    if (job.opcode == OpNop || job.framing == FrameGzip || !dict_rng.chance(pct)) return;
    if (job.opcode == OpCompress) len = dict_rng.chance(15) ? CompDictMax : dict_rng.range(1, 1 << dict_rng.range(0, 14));
    else len = dict_rng.chance(15) ? DecompDictMax : dict_rng.range(1, 1 << dict_rng.range(0, 15));
    related_dict(abz_data::kind_e'(dict_rng.range(0, 5)), dict_rng, len, job.plain, dict);

    // A decompress job gets a new stream made with the dictionary
    if (job.opcode == OpDecompress) begin
      int level;
      level = dict_rng.range(1, 9);
      zlib_stream_dict(job.plain, job.framing, level, dict, job.src);
      if (job.src_buf.sg) job.src_buf = env.host.sg_buf(job.src.size(), job.src_buf.sg_count, 1, 0);
      else job.src_buf = env.host.plain_buf(job.src.size(), dict_rng.range(0, 63));
      job.label = $sformatf("level %0d, %0d bytes", level, job.plain.size());
    end
    job.dict = dict;
    job.dict_buf = env.host.plain_buf(len, dict_rng.range(0, 63));
    job.label = $sformatf("%s%s%0d-byte dictionary", job.label, abz_pick(job.label == "", "", ", "), len);
  endfunction

  // Give a share of the compress jobs a deep effort. The draw comes from a generator of its own,
  // so the rest of a seed's jobs stay as they were.
  abz_rng deep_rng;

  function int unsigned deep_effort(int unsigned pct);
    if (deep_rng == null) deep_rng = new(env.seed ^ 64'h6465_6570);
    return deep_rng.chance(pct) ? deep_rng.range(1, EffortMax) : 0;
  endfunction

  function void maybe_deep(abz_job job, int unsigned pct = 30);
    if (job.opcode == OpCompress) job.effort = deep_effort(pct);
  endfunction

  // Spread deep compress jobs among the given ones, wholly from a fixed generator
  function void mix_deep(longint unsigned seed, int unsigned count, ref abz_job jobs[$]);
    abz_rng fixed;
    fixed = new(seed);
    for (int i = 0; i < count; i++) begin
      abz_job job;
      bytes_t plain;
      job = new();
      job.qid = fixed.range(0, 3);
      job.opcode = OpCompress;
      job.framing = framing_e'(fixed.range(0, 2));
      job.effort = fixed.range(1, EffortMax);
      abz_data::make(abz_data::kind_e'(fixed.range(0, 4)), fixed, fixed.range(1, 6000), plain);
      job.src = plain;
      job.plain = plain;
      job.src_buf = env.host.plain_buf(job.src.size(), fixed.range(0, 63));
      job.dst_buf = env.host.plain_buf(dst_bound(job.src.size()), fixed.range(0, 63));
      job.label = "deep job among the damaged streams";
      jobs.insert(fixed.range(0, jobs.size()), job);
    end
  endfunction

  // zlib stream of the data with a sync flush after every given input offset. ends gets the
  // stream offset just after each flush.
  function void sync_stream(const ref bytes_t plain, input framing_e framing, input int level,
                            const ref int unsigned points[$], const ref bytes_t dict, ref bytes_t stream,
                            ref int unsigned ends[$]);
    int unsigned point_array[];
    int unsigned end_array[];
    int rc;
    point_array = new[points.size()];
    foreach (points[i]) point_array[i] = points[i];
    rc = abz_zlib_dpi_pkg::deflate_sync(int'(framing), level, plain, point_array, stream, end_array, dict);
    if (rc < 0) abz_fatal($sformatf("zlib deflate with sync flushes failed with %0d", rc));
    ends.delete();
    foreach (end_array[i]) ends.push_back(end_array[i]);
  endfunction

  // Offsets every step bytes, short of the end
  function void every(int unsigned len, int unsigned step, ref int unsigned points[$]);
    points.delete();
    for (int unsigned at = step; at < len; at += step) points.push_back(at);
  endfunction

  // Streams of a few jobs of random direction, framing and queue, their jobs spread among the
  // given ones in order. The choices come from a generator of their own, so the other jobs stay
  // those of the seed.
  abz_rng stream_rng;

  function void mix_streams(ref abz_job jobs[$], input int unsigned count);
    void'($value$plusargs("STREAM_MIX=%d", count));
    if (stream_rng == null) stream_rng = new(env.seed ^ 64'h7374_726d);
    for (int s = 0; s < count; s++) begin
      abz_stream stream;
      opcode_e opcode;
      framing_e framing;
      bytes_t plain;
      bytes_t source;
      bytes_t empty;
      int unsigned points[$];
      int unsigned ends[$];
      int unsigned at;
      int unsigned pieces;
      int last;
      opcode = stream_rng.chance(50) ? OpCompress : OpDecompress;
      framing = framing_e'(stream_rng.range(0, 2));
      pieces = stream_rng.range(2, 5);
      at = 0;
      for (int i = 0; i < pieces - 1; i++) begin
        at += stream_rng.range(0, 1 << stream_rng.range(4, 14));
        points.push_back(at);
      end
      abz_data::make(abz_data::kind_e'(stream_rng.range(0, 4)), stream_rng, at + stream_rng.range(1, 9000), plain);
      if (opcode == OpCompress) begin
        source = plain;
        ends = points;
      end else begin
        empty = new[0];
        sync_stream(plain, framing, int'(stream_rng.range(1, 9)), points, empty, source, ends);
      end
      stream = new(env.host, opcode, framing, stream_rng.range(0, NumQueues - 1), "mixed");
      last = -1;
      for (int i = 0; i < pieces; i++) begin
        bytes_t piece;
        int unsigned from;
        int unsigned to;
        int position;
        stream.effort = deep_effort(40);
        from = i == 0 ? 0 : ends[i-1];
        to = i < pieces - 1 ? ends[i] : source.size();
        piece = new[to - from];
        foreach (piece[k]) piece[k] = source[from+k];
        position = stream_rng.range(last + 1, jobs.size());
        jobs.insert(position, stream.add(piece, i < pieces - 1));
        last = position;
      end
    end
  endfunction

  // A stream with sync flushes, split at them, then damaged: bits flipped in one piece, a piece
  // cut short, or one boundary moved a byte before or after its flush
  function void split_stream(abz_rng fixed, int unsigned index, ref abz_job jobs[$]);
    bytes_t plain;
    bytes_t source;
    bytes_t empty;
    int unsigned points[$];
    int unsigned cuts[$];
    framing_e framing;
    abz_stream stream;
    int unsigned pieces;
    int unsigned k;
    int unsigned from;
    int unsigned to;
    string how;
    framing = framing_e'(fixed.range(0, 2));
    abz_data::make(abz_data::kind_e'(fixed.range(0, 4)), fixed, fixed.range(64, 12000), plain);
    pieces = fixed.range(2, 4);
    for (int i = 1; i < pieces; i++) points.push_back(plain.size() * i / pieces);
    empty = new[0];
    sync_stream(plain, framing, int'(fixed.range(1, 9)), points, empty, source, cuts);
    k = fixed.range(0, pieces - 1);
    from = k == 0 ? 0 : cuts[k-1];
    to = k < pieces - 1 ? cuts[k] : source.size();
    case (index % 4)
      0: begin
        int unsigned flips;
        flips = fixed.range(1, 3);
        how = $sformatf("piece %0d flipped", k);
        for (int f = 0; f < flips; f++) begin
          int unsigned bit_index;
          bit_index = fixed.range(from * 8, to * 8 - 1);
          source[bit_index/8] ^= 8'(1 << (bit_index % 8));
          how = $sformatf("%s %0d", how, bit_index);
        end
      end
      1: begin
        int unsigned keep;
        bytes_t shorter;
        keep = fixed.range(from, to - 1);
        shorter = new[source.size() - (to - keep)];
        foreach (shorter[i]) shorter[i] = i < keep ? source[i] : source[i+to-keep];
        source = shorter;
        for (int i = k; i < cuts.size(); i++) cuts[i] -= to - keep;
        how = $sformatf("piece %0d cut to %0d bytes", k, keep - from);
      end
      default: begin
        if (k == pieces - 1) k--;
        if (index % 4 == 2) cuts[k]--;
        else cuts[k]++;
        how = $sformatf("boundary %0d a byte %s its flush", k, abz_pick(index % 4 == 2, "before", "after"));
      end
    endcase
    stream = new(env.host, OpDecompress, framing, index % 4, $sformatf("fuzz %0d", index));
    for (int i = 0; i < pieces; i++) begin
      bytes_t piece;
      abz_job job;
      from = i == 0 ? 0 : cuts[i-1];
      to = i < pieces - 1 ? cuts[i] : source.size();
      if (to < from) to = from;
      piece = new[to - from];
      foreach (piece[b]) piece[b] = source[from+b];
      job = stream.add(piece, i < pieces - 1);
      stream.step_of(job).zlib_verdict = 1;
      job.label = $sformatf("fuzz %0d piece %0d, %s", index, i, how);
      jobs.push_back(job);
    end
  endfunction

  function void data(abz_data::kind_e kind, int unsigned len, ref bytes_t out);
    abz_data::make(kind, rng, len, out);
  endfunction

  task run_jobs(abz_job jobs[$], string what = "jobs");
    foreach (jobs[i]) env.host.submit(jobs[i]);
    env.host.wait_all(what);
  endtask

  // Corpus manifest: name, size, cut, class
  function int load_manifest(ref string names[$], ref string cuts[$]);
    int fd;
    string line;
    fd = $fopen({env.corpus_dir, "/manifest.txt"}, "r");
    if (fd == 0) return 0;
    while ($fgets(line, fd)) begin
      string file_name;
      string cut;
      string kind;
      int size;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d %s %s", file_name, size, cut, kind) != 4) begin
        abz_error($sformatf("cannot parse corpus manifest line '%s'", line));
        continue;
      end
      names.push_back(file_name);
      cuts.push_back(cut);
    end
    $fclose(fd);
    return names.size();
  endfunction

  function void load_corpus_file(string file_name, ref bytes_t out);
    if (!abz_data::load_file({env.corpus_dir, "/", file_name}, out)) begin
      abz_fatal($sformatf("cannot read corpus file %s/%s", env.corpus_dir, file_name));
    end
  endfunction

  // Literal/length symbols and distance codes that the model's stream of the data uses
  function bit model_symbols(const ref bytes_t plain, output int unsigned ll_count, output int unsigned dist_count);
`ifndef ABZ_TB_NO_MODEL
    bytes_t stream;
    bit ll_used[286];
    bit dist_used[30];
    void'(env.sb.model_stream(plain, FrameRaw, stream));
    foreach (ll_used[i]) ll_used[i] = 0;
    foreach (dist_used[i]) dist_used[i] = 0;
    ll_used[256] = 1;
    foreach (env.sb.model.toks[i]) begin
      if (env.sb.model.toks[i].len == 0) begin
        ll_used[plain[env.sb.model.toks[i].pos]] = 1;
      end else begin
        ll_used[257+abz_model_pkg::abz_len_index(env.sb.model.toks[i].len)] = 1;
        dist_used[abz_model_pkg::abz_dist_code(env.sb.model.toks[i].distance)] = 1;
      end
    end
    ll_count = 0;
    dist_count = 0;
    foreach (ll_used[i]) ll_count += ll_used[i];
    foreach (dist_used[i]) dist_count += dist_used[i];
    return 1;
`else
    ll_count = 0;
    dist_count = 0;
    return 0;
`endif
  endfunction

  // Print one measured figure with its conditions
  function void figure(string what, real value, string unit, string target, bit met, string conditions);
    string verdict;
    verdict = target == "-" ? "reported" : met ? "met" : "MISSED";
    $display("PERF %-48s %10.3f %-8s target %-8s %-8s [%s]", what, value, unit, target, verdict,
             conditions);
    if (!met) perf_failed = 1;
  endfunction

  // ECC and parity event counters of every memory
  task read_integrity(output bit [31:0] counts[NumMemIds]);
    for (int m = 0; m < NumMemIds; m++) env.axil.read(RegEccCount + 4 * m, counts[m]);
  endtask

  // Check that a test without injections saw no ECC or parity event
  task check_integrity_zero();
    bit [31:0] counts[NumMemIds];
    read_integrity(counts);
    foreach (counts[m]) begin
      if (counts[m] != 0) begin
        abz_error($sformatf("ECC_COUNT[%0d] (%s) reads 0x%08h with no error injected", m,
                            mem_id_e'(m), counts[m]));
      end
    end
    abz_info("integrity: every ECC and parity counter reads 0");
  endtask

  task finish();
    bit failed;
    if (!injects_integrity) check_integrity_zero();
    env.host.stop();
    abz_stream::report();
    env.sb.report();
    abz_info($sformatf("memory: %0d read beats, %0d write beats (%0d bytes), %0d reads in flight at most, %0d errors injected",
                       env.mem.read_beats, env.mem.write_beats, env.mem.bytes_written, env.mem.max_reads_seen,
                       env.mem.injected));
    failed = abz_error_count != 0 || perf_failed;
    if (env.sb.model_not_run != 0) begin
      $display("TEST FAILED: %s, reference model comparison not run", name);
    end else if (failed) begin
      $display("TEST FAILED: %s, %0d errors%s", name, abz_error_count, abz_pick(perf_failed, ", target missed", ""));
    end else begin
      $display("TEST PASSED: %s", name);
    end
    $finish;
  endtask
endclass
