// Top-level tests

// Compress and decompress in every framing
class abz_test_smoke extends abz_test;
  function new();
    super.new("smoke");
  endfunction

  virtual task run();
    abz_job jobs[$];
    framing_e framings[3] = '{FrameRaw, FrameZlib, FrameGzip};
    bring_up(8'h03);
    foreach (framings[f]) begin
      bytes_t text;
      data(abz_data::DataText, 3000 + f * 500, text);
      jobs.push_back(compress_job(0, text, framings[f]));
      jobs.push_back(decompress_job(1, text, framings[f], 6));
    end
    begin
      abz_job nop;
      nop = new();
      nop.qid = 0;
      nop.opcode = OpNop;
      jobs.push_back(nop);
    end
    run_jobs(jobs, "smoke jobs");
  endtask
endclass

// Job sizes from empty to 100 KiB in both directions
class abz_test_sizes extends abz_test;
  function new();
    super.new("sizes");
  endfunction

  virtual task run();
    int unsigned sizes[6] = '{0, 1, 7, 4096, 65536, 102400};
    abz_data::kind_e kinds[3] = '{abz_data::DataText, abz_data::DataBinary, abz_data::DataRandom};
    abz_job jobs[$];
    bring_up(8'h0f);
    foreach (sizes[i]) begin
      bytes_t plain;
      framing_e framing;
      framing = framing_e'(i % 3);
      data(kinds[i%3], sizes[i], plain);
      jobs.push_back(compress_job(i % 2, plain, framing));
      jobs.push_back(decompress_job(2 + i % 2, plain, framing, 6));
    end
    run_jobs(jobs, "size jobs");
  endtask
endclass

// All eight queues with mixed jobs, weights and completion modes
class abz_test_queues extends abz_test;
  function new();
    super.new("queues");
  endfunction

  virtual task run();
    abz_job jobs[$];
    bring_up('1, 5, 5, 1);
    for (int i = 0; i < 48; i++) begin
      bytes_t plain;
      int unsigned q;
      q = rng.range(0, NumQueues - 1);
      data(abz_data::kind_e'(rng.range(0, 3)), rng.range(100, 8192), plain);
      if (rng.chance(50)) begin
        jobs.push_back(compress_job(q, plain, framing_e'(rng.range(0, 2))));
        jobs[$].verify = rng.chance(25);
      end else jobs.push_back(decompress_job(q, plain, framing_e'(rng.range(0, 2)), rng.range(1, 9)));
    end
    run_jobs(jobs, "mixed queue jobs");
  endtask
endclass

// Small rings wrapping many times, checking the phase bit
class abz_test_ring_wrap extends abz_test;
  function new();
    super.new("ring_wrap");
  endfunction

  virtual task run();
    abz_job jobs[$];
    bit [31:0] value;
    env.first_cycle_access();
    env.host.setup_queue(0, 2, 2);
    env.host.setup_queue(1, 1, 1);
    env.host.setup_queue(2, 3, 1, 1, 1);
    env.host.enable_engine();
    env.host.start();
    for (int i = 0; i < 45; i++) begin
      bytes_t plain;
      data(abz_data::DataText, rng.range(16, 600), plain);
      if (i % 3 == 1) jobs.push_back(decompress_job(i % 3, plain, FrameRaw, 6));
      else jobs.push_back(compress_job(i % 3, plain, FrameRaw));
    end
    run_jobs(jobs, "ring jobs");

    // Tail register and phase agree with the host
    env.wait_cycles(200);
    for (int q = 0; q < 3; q++) begin
      env.axil.read(qreg(q, QCqTail), value);
      if (value[15:0] != env.host.queues[q].cq_head || value[31] != env.host.queues[q].cq_phase) begin
        abz_error($sformatf("queue %0d: Q_CQ_TAIL 0x%08h, host at slot %0d phase %0d", q, value,
                            env.host.queues[q].cq_head, env.host.queues[q].cq_phase));
      end
      env.axil.read(qreg(q, QSqHead), value);
      if (value[15:0] != env.host.queues[q].sq_tail) begin
        abz_error($sformatf("queue %0d: Q_SQ_HEAD %0d, expected %0d", q, value[15:0], env.host.queues[q].sq_tail));
      end
    end
  endtask
endclass

// A full CQ holds back its queue and no other
class abz_test_cq_full extends abz_test;
  function new();
    super.new("cq_full");
  endfunction

  virtual task run();
    abz_job held[$];
    abz_job others[$];
    bit [31:0] value;
    env.first_cycle_access();
    env.host.setup_queue(0, 4, 1);
    env.host.setup_queue(1, 4, 4);
    env.host.enable_engine();
    env.host.hold_cq[0] = 1;
    env.host.start();
    for (int i = 0; i < 5; i++) begin
      bytes_t plain;
      data(abz_data::DataBinary, rng.range(200, 3000), plain);
      held.push_back(compress_job(0, plain, FrameZlib));
      others.push_back(i % 2 ? compress_job(1, plain, FrameRaw) : decompress_job(1, plain, FrameRaw, 6));
    end
    foreach (held[i]) env.host.submit(held[i]);
    foreach (others[i]) env.host.submit(others[i]);

    // Queue 1 completes while queue 0 has one record and no free slot
    while (env.host.queues[1].pending.size() != 0) env.wait_cycles(50);
    env.wait_cycles(2000);
    if (env.host.queues[0].records != 1) begin
      abz_error($sformatf("queue 0 wrote %0d records into a CQ with one usable slot", env.host.queues[0].records));
    end
    env.axil.read(qreg(0, QSqHead), value);
    if (value[15:0] != 1) abz_error($sformatf("queue 0 dispatched %0d jobs with its CQ full", value[15:0]));
    env.axil.read(qreg(0, QStatus), value);
    if (!value[3]) abz_error("queue 0 holds no prefetched descriptor while its CQ is full");
    abz_info("cq_full: queue 0 held at one record while queue 1 finished");

    // Releasing the slot lets the rest through
    env.host.hold_cq[0] = 0;
    env.host.wait_all("jobs behind the full CQ");
  endtask
endclass

// Long SG lists with unaligned pieces on both sides, both datapaths at once
class abz_test_sg extends abz_test;
  function new();
    super.new("sg");
  endfunction

  virtual task run();
    abz_job jobs[$];
    bring_up(8'h0f);
    for (int i = 0; i < 16; i++) begin
      bytes_t plain;
      int unsigned entries;
      entries = rng.range(8, 40);
      data(abz_data::kind_e'(rng.range(0, 3)), rng.range(1000, 20000), plain);
      if (i % 2 == 0) begin
        jobs.push_back(compress_job(i % 4, plain, framing_e'(rng.range(0, 2)), i % 4 != 2, i % 4 != 0, entries));
        jobs[$].verify = i % 8 == 4;
      end else begin
        jobs.push_back(decompress_job(i % 4, plain, framing_e'(rng.range(0, 2)), 6, i % 4 != 3, 1, entries));
      end
    end
    run_jobs(jobs, "SG jobs");
  endtask
endclass

// Error responses on source, SG and output traffic fail only their own job
class abz_test_axi_errors extends abz_test;
  function new();
    super.new("axi_errors");
  endfunction

  localparam int unsigned ReadsAfterError = 20;

  abz_job read_failed[$];
  longint unsigned read_failed_at[$];

  virtual task run();
    abz_job good[$];
    abz_job bad[$];
    abz_job job;
    bytes_t plain;
    bytes_t long_plain;
    longint unsigned mid_burst;
    longint unsigned fail_at;
    bring_up(8'h07);
    env.mem.keep_reads = 1;

    // Background work on queue 0
    for (int i = 0; i < 6; i++) begin
      data(abz_data::DataText, 8192, plain);
      good.push_back(i % 2 ? decompress_job(0, plain, FrameZlib, 6) : compress_job(0, plain, FrameZlib));
    end

    // Source beat, the third beat of a 128-byte block so that it falls inside a burst
    data(abz_data::DataText, 6000, plain);
    job = compress_job(1, plain, FrameRaw);
    mid_burst = ((job.src_buf.addr + 2500) & ~64'h7f) + 64;
    env.mem.inject(0, mid_burst, 1, RespSlvErr);
    expect_error(job, ErrSrcRead, "SLVERR mid-burst on a source beat");
    bad.push_back(job);
    watch_source(job, mid_burst);
    job = decompress_job(2, plain, FrameGzip, 6);
    env.mem.inject(0, job.src_buf.addr + job.src.size() / 2, 1, RespDecErr);
    expect_error(job, ErrSrcRead, "DECERR on a source beat");
    bad.push_back(job);
    watch_source(job, job.src_buf.addr + job.src.size() / 2);

    // Fail an early beat of a long source, plain and SG
    data(abz_data::DataText, 40960, long_plain);
    job = compress_job(1, long_plain, FrameRaw);
    fail_at = job.src_buf.addr + 256;
    env.mem.inject(0, fail_at, 1, RespSlvErr);
    expect_error(job, ErrSrcRead, "SLVERR on an early beat of a 40 KiB source");
    bad.push_back(job);
    watch_source(job, fail_at);
    job = compress_job(2, long_plain, FrameRaw, 1, 0, 12);
    fail_at = early_source_byte(job.src_buf);
    env.mem.inject(0, fail_at, 1, RespDecErr);
    expect_error(job, ErrSrcRead, "DECERR on an early beat of a 40 KiB SG source");
    bad.push_back(job);
    watch_source(job, fail_at);

    // SG list beat
    job = compress_job(1, plain, FrameRaw, 1, 0, 10);
    env.mem.inject(0, job.src_buf.addr, 1, RespSlvErr);
    expect_error(job, ErrSgRead, "SLVERR on a source SG beat");
    bad.push_back(job);
    job = decompress_job(2, plain, FrameRaw, 6, 0, 1, 10);
    env.mem.inject(0, job.dst_buf.addr, 1, RespDecErr);
    expect_error(job, ErrSgRead, "DECERR on a destination SG beat");
    bad.push_back(job);

    // Output write response
    job = compress_job(1, plain, FrameZlib);
    env.mem.inject(1, job.dst_buf.addr, 64, RespSlvErr);
    expect_error(job, ErrDstWrite, "SLVERR on an output response");
    bad.push_back(job);
    job = decompress_job(2, plain, FrameRaw, 6);
    env.mem.inject(1, job.dst_buf.addr + 2048, 1, RespDecErr);
    expect_error(job, ErrDstWrite, "DECERR on an output response");
    bad.push_back(job);

    foreach (good[i]) env.host.submit(good[i], 0);
    env.host.ring_doorbell(0);
    foreach (bad[i]) env.host.submit(bad[i]);
    env.host.wait_all("error jobs");
    if (env.mem.injected != bad.size()) begin
      abz_error($sformatf("%0d of %0d injected errors were reached", env.mem.injected, bad.size()));
    end
    if (!env.mem.inject_beat_at.exists(mid_burst) || env.mem.inject_beat_at[mid_burst] == 0) begin
      abz_error("the SLVERR on the compress source did not fall inside a burst");
    end
    foreach (read_failed[i]) check_reads_after(read_failed[i], read_failed_at[i]);

    // The failing queues keep working
    good.delete();
    data(abz_data::DataBinary, 5000, plain);
    good.push_back(compress_job(1, plain, FrameGzip));
    good.push_back(decompress_job(2, plain, FrameZlib, 9));
    run_jobs(good, "jobs after the errors");
  endtask

  function void expect_error(abz_job job, err_e code, string what);
    job.expect_kind = abz_job::ExpectErr;
    job.expect_err = code;
    job.label = what;
  endfunction

  function void watch_source(abz_job job, longint unsigned addr);
    read_failed.push_back(job);
    read_failed_at.push_back(addr);
  endfunction

  // Pick a byte about 300 bytes into the stream of a source
  function longint unsigned early_source_byte(abz_buf buffer);
    longint unsigned skip;
    skip = 300;
    foreach (buffer.pieces[i]) begin
      if (buffer.pieces[i].len > skip) return buffer.pieces[i].addr + skip;
      skip -= buffer.pieces[i].len;
    end
    abz_fatal("source too short for an early failed beat");
    return 0;
  endfunction

  // Count source bursts requested after the failed beat was transferred
  function void check_reads_after(abz_job job, longint unsigned addr);
    longint unsigned beat;
    longint unsigned cycle;
    longint unsigned left;
    int unsigned count;
    int unsigned total;
    beat = addr & ~64'h1f;
    if (!env.mem.failed_beat_cycle.exists(beat)) begin
      abz_error($sformatf("job %0d: the failed source beat 0x%0h was never transferred", job.uid, beat));
      return;
    end
    cycle = env.mem.failed_beat_cycle[beat];

    count = 0;
    total = 0;
    left = job.src_buf.len;
    foreach (job.src_buf.pieces[i]) begin
      longint unsigned lo;
      longint unsigned used;
      lo = job.src_buf.pieces[i].addr;
      used = job.src_buf.pieces[i].len < left ? job.src_buf.pieces[i].len : left;
      if (used != 0) begin
        count += env.mem.reads_after(lo, lo + used, cycle);
        total += env.mem.reads_after(lo, lo + used, 0);
      end
      left -= used;
    end

    abz_info($sformatf("job %0d: %0d of %0d source bursts requested after the failed beat 0x%0h (cycle %0d), at most %0d",
                       job.uid, count, total, beat, cycle, ReadsAfterError));
    if (count > ReadsAfterError) begin
      abz_error($sformatf("job %0d (%s): %0d source bursts requested after the failed beat, at most %0d allowed",
                          job.uid, job.label, count, ReadsAfterError));
    end
  endfunction
endclass

// Invalid descriptors complete with an error and leave the queue working
class abz_test_bad_desc extends abz_test;
  function new();
    super.new("bad_desc");
  endfunction

  virtual task run();
    abz_job jobs[$];
    bytes_t plain;
    bring_up(8'h01);
    data(abz_data::DataText, 1000, plain);
    for (int i = 0; i < 16; i++) begin
      abz_job job;
      err_e code;
      string what;
      job = i inside {6, 11} ? decompress_job(0, plain, FrameRaw, 6) : compress_job(0, plain, FrameRaw, i == 5);
      env.host.build_desc(job);
      code = ErrDescField;
      case (i)
        0: begin job.desc.opcode = opcode_e'(8'h07); code = ErrDescOpcode; what = "opcode 0x07"; end
        1: begin job.desc.framing = FrameRsvd; what = "framing 3"; end
        2: begin job.desc.stream_seq[31] = 1'b1; what = "reserved byte set"; end
        3: begin job.desc.flags.reserved = 2'h1; what = "reserved flag set"; end
        4: begin job.desc.reserved_ctl = 14'h1; what = "reserved control bits"; end
        5: begin job.desc.src_sg_count = 0; what = "SG flag with count 0"; end
        6: begin job.desc.flags.verify = 1'b1; what = "verify on a decompress job"; end
        8: begin job.desc.opcode = OpNop; job.desc.flags.dict = 1'b1; job.desc.load_addr = 64'h1000; job.desc.dict_len = 64; what = "dictionary on a no-operation job"; end
        9: begin job.desc.flags.dict = 1'b1; job.desc.load_addr = 64'h1000; what = "dictionary of length 0"; end
        10: begin job.desc.flags.dict = 1'b1; job.desc.load_addr = 64'h1000; job.desc.dict_len = CompDictMax + 1; what = "compress dictionary over 16 KiB"; end
        11: begin job.desc.flags.dict = 1'b1; job.desc.load_addr = 64'h1000; job.desc.dict_len = DecompDictMax + 1; what = "decompress dictionary over 32 KiB"; end
        12: begin job.desc.load_addr = 64'h1000; what = "dictionary address without the flag"; end
        13: begin job.desc.dict_len = 64; what = "dictionary length without the flag"; end
        14: begin job.desc.framing = FrameGzip; job.desc.flags.dict = 1'b1; job.desc.load_addr = 64'h1000; job.desc.dict_len = 64; what = "dictionary with gzip framing"; end
        15: begin job.desc.opcode = opcode_e'(8'h03); job.desc.flags.dict = 1'b1; code = ErrDescOpcode; what = "opcode 0x03 and dictionary of length 0"; end
        default: begin job.desc.opcode = opcode_e'(8'hff); job.desc.framing = FrameRsvd; code = ErrDescOpcode; what = "opcode 0xff and framing 3"; end
      endcase
      job.raw_desc = 1;
      job.expect_kind = abz_job::ExpectErr;
      job.expect_err = code;
      job.label = what;
      jobs.push_back(job);
      jobs.push_back(compress_job(0, plain, FrameGzip));
    end
    run_jobs(jobs, "descriptor jobs");
  endtask
endclass

// Destination exactly the output size and one byte short
class abz_test_dst_exact extends abz_test;
  function new();
    super.new("dst_exact");
  endfunction

  virtual task run();
    abz_job first[$];
    abz_job jobs[$];
    bytes_t plain[3];
    bring_up(8'h03);
    data(abz_data::DataText, 5000, plain[0]);
    data(abz_data::DataBinary, 70000, plain[1]);
    data(abz_data::DataRandom, 300, plain[2]);

    // Learn each compressed size with room to spare
    foreach (plain[i]) first.push_back(compress_job(0, plain[i], framing_e'(i)));
    run_jobs(first, "sizing jobs");

    foreach (plain[i]) begin
      abz_job job;
      longint unsigned size;
      size = first[i].cqe.bytes_produced;
      jobs.push_back(compress_job(0, plain[i], framing_e'(i), 0, i == 1, 5, size));
      job = compress_job(0, plain[i], framing_e'(i), 0, i == 1, 5, size - 1);
      job.expect_kind = abz_job::ExpectErr;
      job.expect_err = ErrDstOverflow;
      job.label = "compress, destination one byte short";
      jobs.push_back(job);
      jobs.push_back(decompress_job(1, plain[i], framing_e'(i), 6, 0, i == 2, 5, plain[i].size()));
      job = decompress_job(1, plain[i], framing_e'(i), 6, 0, i == 2, 5, plain[i].size() - 1);
      job.expect_kind = abz_job::ExpectErr;
      job.expect_err = ErrDstOverflow;
      job.label = "decompress, destination one byte short";
      jobs.push_back(job);
    end
    run_jobs(jobs, "exact and short destinations");

    // Every byte that fits is written
    foreach (jobs[i]) begin
      bytes_t written;
      bytes_t expected_bytes;
      if (jobs[i].expect_err != ErrDstOverflow) continue;
      expected_bytes = jobs[i].opcode == OpCompress ? jobs[i - 1].out : jobs[i].plain;
      jobs[i].dst_buf.get(env.mem, jobs[i].dst_buf.len, written);
      for (int b = 0; b < written.size(); b++) begin
        if (b >= expected_bytes.size() || written[b] != expected_bytes[b]) begin
          abz_error($sformatf("%s: byte %0d of the short destination is wrong", jobs[i].describe(), b));
          break;
        end
      end
    end
  endtask
endclass

// A long compress job followed by short ones
class abz_test_long_short extends abz_test;
  function new();
    super.new("long_short");
  endfunction

  virtual task run();
    abz_job jobs[$];
    bytes_t plain;
    bring_up(8'h03);
    data(abz_data::DataText, 65536, plain);
    jobs.push_back(compress_job(0, plain, FrameZlib));
    for (int i = 0; i < 6; i++) begin
      data(abz_data::kind_e'(i % 4), 4096, plain);
      jobs.push_back(compress_job(i % 2, plain, framing_e'(i % 3)));
    end
    run_jobs(jobs, "long and short jobs");
  endtask
endclass

// Corpus files through both datapaths
class abz_test_corpus extends abz_test;
  function new();
    super.new("corpus");
  endfunction

  virtual task run();
    string names[$];
    string cuts[$];
    int levels[3] = '{1, 6, 9};
    int limit;
    string only;
    abz_job jobs[$];
    if (load_manifest(names, cuts) == 0) abz_fatal({"no corpus manifest in ", env.corpus_dir});
    limit = 0;
    only = "";
    void'($value$plusargs("CORPUS_MAX=%d", limit));
    void'($value$plusargs("CORPUS_FILE=%s", only));
    bring_up('1);
    foreach (names[i]) begin
      bytes_t plain;
      if (cuts[i] == "piece4k" && i % 2 == 1) continue;
      if (only != "" && names[i] != only) continue;
      if (limit > 0 && jobs.size() >= limit) break;
      load_corpus_file(names[i], plain);
      foreach (levels[l]) begin
        abz_job job;
        job = decompress_job((i + l) % NumQueues, plain, FrameZlib, levels[l]);
        job.label = {names[i], " ", job.label};
        jobs.push_back(job);
      end
      jobs.push_back(compress_job((i + 3) % NumQueues, plain, FrameZlib));
      jobs[$].label = names[i];
    end
    abz_info($sformatf("corpus: %0d jobs", jobs.size()));
    run_jobs(jobs, "corpus jobs");
  endtask
endclass

// Bit-flipped and truncated streams against zlib's verdict
class abz_test_fuzz extends abz_test;
  function new();
    super.new("fuzz");
  endfunction

  virtual task run();
    abz_rng fixed;
    abz_job jobs[$];
    int unsigned count;
    real rate;
    int only;
    int first;
    int unsigned split_count;
    count = 240;
    only = -1;
    first = 0;
    void'($value$plusargs("FUZZ_COUNT=%d", count));
    void'($value$plusargs("FUZZ_ONLY=%d", only));
    void'($value$plusargs("FUZZ_FROM=%d", first));
    bring_up(8'h0f);

    // Streams come from fixed seeds, whatever the run's seed
    fixed = new(64'h5eed_f022);
    for (int i = 0; i < count; i++) begin
      bytes_t plain;
      bytes_t stream;
      framing_e framing;
      abz_job job;
      string how;
      framing = framing_e'(fixed.range(0, 2));
      abz_data::make(abz_data::kind_e'(fixed.range(0, 4)), fixed, fixed.range(1, 3000), plain);
      zlib_stream(plain, framing, int'(fixed.range(1, 9)), stream);
      if (fixed.chance(30)) begin
        int unsigned keep;
        keep = fixed.range(0, stream.size() - 1);
        stream = new[keep](stream);
        how = $sformatf("truncated to %0d", keep);
      end else begin
        int unsigned flips;
        flips = fixed.range(1, 3);
        how = "flipped";
        for (int f = 0; f < flips; f++) begin
          int unsigned bit_index;
          bit_index = fixed.range(0, stream.size() * 8 - 1);
          stream[bit_index/8] ^= 8'(1 << (bit_index % 8));
          how = $sformatf("%s %0d", how, bit_index);
        end
      end
      job = stream_job(i % 4, stream, framing, plain.size() + fixed.range(0, 64));
      job.soft_verdict = 1;
      job.label = $sformatf("fuzz %0d, %s", i, how);
      if ((only < 0 && i >= first) || i == only) jobs.push_back(job);
      if (i == only) print_stream(stream);
    end

    // Streams with dictionaries follow, from a generator of their own, so the streams above stay
    // those of earlier runs
    fixed = new(64'h5eed_d1c7);
    for (int i = count; i < count + count / 4; i++) begin
      abz_job job;
      job = dict_stream(fixed, i);
      if ((only < 0 && i >= first) || i == only) jobs.push_back(job);
      if (i == only) print_stream(job.src);
    end
    // Streams split at their sync flushes follow, from a generator of their own
    fixed = new(64'h5eed_5743);
    split_count = count / 20;
    void'($value$plusargs("STREAM_MIX=%d", split_count));
    for (int i = count + count / 4; i < count + count / 4 + split_count; i++) begin
      abz_job split[$];
      split_stream(fixed, i, split);
      if ((only < 0 && i >= first) || i == only) foreach (split[k]) jobs.push_back(split[k]);
    end

    // Run deep compress jobs among them, from a generator of their own again
    if (only < 0) mix_deep(64'h5eed_dee9, 12, jobs);

    // One stream at a time when a failure has to be pinned to its stream
    if ($test$plusargs("FUZZ_SERIAL")) begin
      foreach (jobs[i]) begin
        abz_info({"fuzz: running ", jobs[i].label});
        env.host.submit(jobs[i]);
        env.host.wait_all(jobs[i].label);
      end
    end else begin
      run_jobs(jobs, "fuzz streams");
    end

    if (only >= 0) return;
    rate = env.sb.verdict_total == 0 ? 0.0 :
           100.0 * (env.sb.verdict_total - env.sb.verdict_miss) / env.sb.verdict_total;
    figure("zlib verdict agreement", rate, "%", ">= 99", rate >= 99.0,
           $sformatf("%0d streams, %0d misses", env.sb.verdict_total, env.sb.verdict_miss));
  endtask

  // A damaged stream made with a dictionary, or an undamaged one given a wrong dictionary
  function abz_job dict_stream(abz_rng fixed, int unsigned index);
    bytes_t plain;
    bytes_t dict;
    bytes_t stream;
    framing_e framing;
    abz_job job;
    string how;
    int unsigned pick;
    framing = fixed.chance(50) ? FrameRaw : FrameZlib;
    abz_data::make(abz_data::kind_e'(fixed.range(0, 4)), fixed, fixed.range(1, 3000), plain);
    related_dict(abz_data::kind_e'(fixed.range(0, 4)), fixed, fixed.chance(20) ? 32768 : fixed.range(1, 20000), plain, dict);
    zlib_stream_dict(plain, framing, int'(fixed.range(1, 9)), dict, stream);
    pick = fixed.range(0, 99);
    if (pick < 30) begin
      int unsigned keep;
      keep = fixed.range(0, stream.size() - 1);
      stream = new[keep](stream);
      how = $sformatf("truncated to %0d", keep);
    end else if (pick < 75) begin
      int unsigned flips;
      flips = fixed.range(1, 3);
      how = "flipped";
      for (int f = 0; f < flips; f++) begin
        int unsigned bit_index;
        bit_index = fixed.range(0, stream.size() * 8 - 1);
        stream[bit_index/8] ^= 8'(1 << (bit_index % 8));
        how = $sformatf("%s %0d", how, bit_index);
      end
    end else if (pick < 90 || dict.size() < 2) begin
      int unsigned at;
      at = fixed.range(0, dict.size() - 1);
      dict[at] ^= 8'(1 << fixed.range(0, 7));
      how = $sformatf("dictionary byte %0d changed", at);
    end else begin
      int unsigned cut;
      cut = fixed.range(1, dict.size() - 1);
      dict = new[dict.size() - cut](dict);
      how = $sformatf("dictionary cut to %0d bytes", dict.size());
    end
    job = stream_dict_job(index % 4, stream, dict, framing, plain.size() + fixed.range(0, 64));
    job.soft_verdict = 1;
    job.label = $sformatf("fuzz %0d, %s, %s", index, how, job.dict_buf.describe());
    return job;
  endfunction

  // Hex dump of one stream for a failure report
  function void print_stream(const ref bytes_t stream);
    string line;
    line = "";
    foreach (stream[i]) begin
      line = {line, $sformatf("%02h", stream[i])};
      if (i % 32 == 31 || i == stream.size() - 1) begin
        $display("fuzz stream %04h: %s", i & ~31, line);
        line = "";
      end
    end
  endfunction
endclass

// Reset in mid-traffic with the memory model reset too
class abz_test_reset_traffic extends abz_test;
  function new();
    super.new("reset_traffic");
  endfunction

  virtual task run();
    for (int round = 0; round < 3; round++) begin
      abz_job jobs[$];
      if (round == 0) bring_up(8'h0f);
      for (int i = 0; i < 12; i++) begin
        bytes_t plain;
        data(abz_data::kind_e'(rng.range(0, 3)), rng.range(500, 20000), plain);
        jobs.push_back(i % 2 ? compress_job(i % 4, plain, FrameRaw) : decompress_job(i % 4, plain, FrameZlib, 6));
      end
      foreach (jobs[i]) env.host.submit(jobs[i]);
      if (round == 2) begin
        env.host.wait_all("jobs of the last round");
        break;
      end
      env.wait_cycles(rng.range(1500, 8000));
      abz_info($sformatf("reset_traffic: round %0d, reset with %0d jobs outstanding", round, env.host.outstanding()));
      env.host.stop();
      env.reset_dut(1, rng.range(1, 6));
      env.host.drop_pending();
      bring_up(8'h0f);
    end
  endtask
endclass

// Quiesce, then reset the engine alone while memory keeps running
class abz_test_reset_quiesce extends abz_test;
  function new();
    super.new("reset_quiesce");
  endfunction

  virtual task run();
    for (int round = 0; round < 2; round++) begin
      abz_job jobs[$];
      int unsigned dispatched;
      if (round == 0) bring_up(8'h03);
      for (int i = 0; i < 8; i++) begin
        bytes_t plain;
        data(abz_data::DataText, rng.range(500, 12000), plain);
        jobs.push_back(i % 2 ? compress_job(i % 2, plain, FrameGzip) : decompress_job(i % 2, plain, FrameRaw, 6));
      end
      foreach (jobs[i]) env.host.submit(jobs[i]);
      env.wait_cycles(rng.range(500, 3000));
      env.quiesce();

      // Records of dispatched jobs are all in memory by now
      env.wait_cycles(20);
      for (int q = 0; q < 2; q++) env.host.drain_cq(q);
      dispatched = 0;
      foreach (jobs[i]) dispatched += jobs[i].done;
      abz_info($sformatf("reset_quiesce: %0d of %0d jobs completed before quiescence", dispatched, jobs.size()));
      env.host.stop();
      env.reset_dut(0, rng.range(1, 4));
      env.host.drop_pending();
      bring_up(8'h03);
    end
    begin
      abz_job jobs[$];
      bytes_t plain;
      data(abz_data::DataBinary, 9000, plain);
      jobs.push_back(compress_job(0, plain, FrameZlib));
      jobs.push_back(decompress_job(1, plain, FrameGzip, 6));
      run_jobs(jobs, "jobs after the engine reset");
    end
  endtask
endclass

// Disable a queue with a job in flight
class abz_test_queue_disable extends abz_test;
  function new();
    super.new("queue_disable");
  endfunction

  virtual task run();
    abz_job victims[$];
    abz_job others[$];
    bit [31:0] value;
    int unsigned dispatched;
    int unsigned discarded;
    int unsigned waited;
    bring_up(8'h03);
    for (int i = 0; i < 4; i++) begin
      bytes_t plain;
      data(abz_data::DataText, i == 0 ? 65536 : 4096, plain);
      victims.push_back(compress_job(0, plain, FrameRaw));
      others.push_back(decompress_job(1, plain, FrameRaw, 6));
    end
    foreach (victims[i]) env.host.submit(victims[i]);
    foreach (others[i]) env.host.submit(others[i]);

    // Wait until the long job is dispatched, then disable
    waited = 0;
    do begin
      env.axil.read(qreg(0, QSqHead), value);
      waited++;
    end while (value[15:0] == 0 && waited < 2000);
    env.axil.write(qreg(0, QCtrl), 0);
    env.axil.read(qreg(0, QSqHead), value);
    dispatched = value[15:0];
    abz_info($sformatf("queue_disable: queue 0 disabled with %0d jobs dispatched", dispatched));

    // BUSY clears once the dispatched jobs finish
    waited = 0;
    do begin
      env.wait_cycles(100);
      env.axil.read(qreg(0, QStatus), value);
      if (++waited > 3000) abz_fatal("Q_STATUS.BUSY of the disabled queue never cleared");
    end while (value[QStatusBusy]);
    env.host.drain_cq(0);
    env.axil.read(qreg(0, QDiscard), value);
    discarded = value[15:0];
    abz_info($sformatf("queue_disable: %0d records written, %0d discarded", env.host.queues[0].records, discarded));
    if (env.host.queues[0].records + discarded != dispatched) begin
      abz_error($sformatf("queue 0: %0d records and %0d discarded for %0d dispatched jobs",
                          env.host.queues[0].records, discarded, dispatched));
    end
    if (discarded == 0) abz_error("disabling queue 0 with a job in flight discarded no record");

    // Jobs of the disabled queue never complete; queue 1 does
    while (env.host.queues[1].pending.size() != 0) env.wait_cycles(100);
    foreach (env.host.queues[0].pending[i]) begin
      env.mem.revoke(env.host.queues[0].pending[i].uid);
      env.sb.forget(env.host.queues[0].pending[i]);
    end
    env.host.queues[0].pending.delete();

    // A fresh ring brings the queue back
    begin
      abz_job jobs[$];
      bytes_t plain;
      env.host.setup_queue(0, 3, 3);
      data(abz_data::DataText, 2000, plain);
      jobs.push_back(compress_job(0, plain, FrameZlib));
      run_jobs(jobs, "job on the re-enabled queue");
    end
  endtask
endclass

// Injected ECC and parity errors while the other datapath is busy
class abz_test_ecc extends abz_test;
  function new();
    super.new("ecc");
    injects_integrity = 1;
  endfunction

  virtual task run();
    bring_up(8'h03);
    inject_case(MemHistory, 1, OpDecompress);
    inject_case(MemHistory, 0, OpDecompress);
    inject_case(MemDecTab, 0, OpDecompress);
    inject_case(MemWindow, 1, OpCompress);
    inject_case(MemWindow, 0, OpCompress);
    inject_case(MemHash, 1, OpCompress);
    inject_case(MemHash, 0, OpCompress);
    inject_case(MemRaw, 1, OpCompress);
    inject_case(MemMatch, 1, OpCompress);
    inject_case(MemHistory, 1, OpCompress, 1);
    exact_case(MemRaw, 0);
    exact_case(MemRaw, 1);
    exact_case(MemMatch, 0);
    exact_case(MemMatch, 1);
    history_case(1);
    history_case(0);
    save_case(1);
    save_case(0);
  endtask

  // A compress more job of one group, so that only its history save reads the window word that
  // takes the injection, while queue 0 decompresses. A double-bit error must fail the job with
  // ECC_UNCORR and leave its state block alone. The job then runs again and the stream ends.
  task save_case(bit dual);
    abz_job background[$];
    abz_stream stream;
    abz_job target;
    abz_job job;
    bytes_t plain;
    bytes_t part;
    bit [31:0] counts_before[NumMemIds];
    bit [31:0] counts_after[NumMemIds];
    int unsigned corrected;
    int unsigned uncorrectable;
    string label;
    for (int i = 0; i < 3; i++) begin
      data(abz_data::DataText, 6000, plain);
      background.push_back(decompress_job(0, plain, FrameZlib, 6));
    end
    data(abz_data::DataRandom, 8, part);
    stream = new(env.host, OpCompress, FrameZlib, 1, "saved window word");
    target = stream.add(part, 1, dual ? ErrEccUncorr : ErrNone);
    label = $sformatf("MemWindow %s injection in a saved word", abz_pick(dual, "double-bit", "single-bit"));
    target.label = label;

    read_integrity(counts_before);
    foreach (background[i]) env.host.submit(background[i]);
    env.wait_cycles(50);
    env.axil.write(RegEccInject, {23'h0, dual, 5'h0, 3'(MemWindow)});
    env.host.submit(target);
    env.host.wait_all(label);
    read_integrity(counts_after);
    check_deltas(label, MemWindow, dual, counts_before, counts_after, corrected, uncorrectable);
    abz_info($sformatf("ecc: %s, job %s, %0d corrected, %0d uncorrectable", label, abz_err_name(target.cqe.err),
                       corrected, uncorrectable));
    if (dual && target.cqe.err != ErrEccUncorr) begin
      abz_error($sformatf("%s: job ended with %s, expected ECC_UNCORR", label, abz_err_name(target.cqe.err)));
    end
    if (dual && uncorrectable == 0) abz_error($sformatf("%s: no uncorrectable error counted", label));
    if (!dual && (corrected == 0 || uncorrectable != 0)) begin
      abz_error($sformatf("%s: %0d corrected and %0d uncorrectable, expected at least one corrected and none uncorrectable",
                          label, corrected, uncorrectable));
    end

    // Run the failed job again and end the stream
    if (dual) begin
      job = stream.add(part, 1);
      env.host.submit(job);
      env.host.wait_all("the failed save job again");
    end
    data(abz_data::DataText, 500, plain);
    job = stream.add(plain, 0);
    env.host.submit(job);
    env.host.wait_all("the last job of the stream");
  endtask

  // A decompress job that copies its first bytes again 3,200 bytes later, so the first history
  // word it writes is read back by a match, while queue 0 compresses
  task history_case(bit dual);
    abz_job background[$];
    abz_job target;
    bytes_t head;
    bytes_t middle;
    bytes_t plain;
    bit [31:0] counts_before[NumMemIds];
    bit [31:0] counts_after[NumMemIds];
    int unsigned corrected;
    int unsigned uncorrectable;
    string label;
    for (int i = 0; i < 3; i++) begin
      data(abz_data::DataText, 6000, plain);
      background.push_back(compress_job(0, plain, FrameRaw));
    end
    data(abz_data::DataRandom, 200, head);
    data(abz_data::DataText, 3000, middle);
    plain = new[3400];
    foreach (head[i]) plain[i] = head[i];
    foreach (middle[i]) plain[200+i] = middle[i];
    foreach (head[i]) plain[3200+i] = head[i];
    target = decompress_job(1, plain, FrameZlib, 6);
    label = $sformatf("MemHistory %s injection in a word read back", abz_pick(dual, "double-bit", "single-bit"));
    target.label = label;
    if (dual) begin
      target.expect_kind = abz_job::ExpectErr;
      target.expect_err = ErrEccUncorr;
    end

    read_integrity(counts_before);
    foreach (background[i]) env.host.submit(background[i]);
    env.wait_cycles(50);
    env.axil.write(RegEccInject, {23'h0, dual, 5'h0, 3'(MemHistory)});
    env.host.submit(target);
    env.host.wait_all(label);
    read_integrity(counts_after);
    check_deltas(label, MemHistory, dual, counts_before, counts_after, corrected, uncorrectable);
    abz_info($sformatf("ecc: %s, job %s, %0d corrected, %0d uncorrectable", label, abz_err_name(target.cqe.err),
                       corrected, uncorrectable));
    if (dual && uncorrectable == 0) abz_error($sformatf("%s: no uncorrectable error counted", label));
    if (!dual && (corrected == 0 || uncorrectable != 0)) begin
      abz_error($sformatf("%s: %0d corrected and %0d uncorrectable, expected at least one corrected and none uncorrectable",
                          label, corrected, uncorrectable));
    end
  endtask

  // Counter changes of one case; memories other than the target must not move
  function void check_deltas(string label, mem_id_e memory, bit dual, const ref bit [31:0] counts_before[NumMemIds],
                             const ref bit [31:0] counts_after[NumMemIds], output int unsigned corrected,
                             output int unsigned uncorrectable);
    foreach (counts_before[m]) begin
      if (m != memory && counts_after[m] != counts_before[m]) begin
        abz_error($sformatf("%s: ECC_COUNT[%0d] (%s) moved from 0x%08h to 0x%08h", label, m,
                            mem_id_e'(m), counts_before[m], counts_after[m]));
      end
    end
    corrected = counts_after[memory][15:0] - counts_before[memory][15:0];
    uncorrectable = counts_after[memory][31:16] - counts_before[memory][31:16];
    if (memory == MemDecTab && counts_after[memory][15:0] != 0) begin
      abz_error($sformatf("%s: CORRECTED of the decode table reads %0d", label, counts_after[memory][15:0]));
    end
    if (dual && corrected != 0) abz_error($sformatf("%s: %0d double-bit errors counted as corrected", label, corrected));
  endfunction

  // One armed injection, one job that may use the word, background on queue 0
  // A verify job's inflate pass is the only user of the history, so it runs alone
  task inject_case(mem_id_e memory, bit dual, opcode_e opcode, bit verify = 0);
    abz_job background[$];
    abz_job target[$];
    bytes_t plain;
    bit [31:0] counts_before[NumMemIds];
    bit [31:0] counts_after[NumMemIds];
    int unsigned corrected;
    int unsigned uncorrectable;
    for (int i = 0; i < 3 && !verify; i++) begin
      data(abz_data::DataText, 6000, plain);
      background.push_back(opcode == OpCompress ? decompress_job(0, plain, FrameZlib, 6) : compress_job(0, plain, FrameRaw));
    end
    // A fixed-code block writes no decode table, so the parity case needs dynamic blocks
    if (memory == MemHash) hash_source(plain);
    else data(memory == MemDecTab ? abz_data::DataText : abz_data::DataRuns, 8000, plain);
    if (opcode == OpCompress) begin
      target.push_back(compress_job(1, plain, FrameZlib));
      target[0].verify = verify;
    end
    else target.push_back(decompress_job(1, plain, FrameGzip, 6));
    target[0].label = $sformatf("%s %s injection%s", memory.name(), abz_pick(dual, "double-bit", "single-bit"),
                                abz_pick(verify, " under a verify job", ""));

    // Single-bit errors are corrected; a double-bit error fails the job when its word is used
    if ((!dual && memory != MemDecTab) || memory == MemHash) begin
      target[0].expect_kind = abz_job::ExpectOk;
      target[0].skip_model = memory == MemHash && dual;
    end else begin
      target[0].expect_kind = abz_job::ExpectOkOrErr;
      target[0].expect_err = memory == MemDecTab ? ErrParity : ErrEccUncorr;
    end

    read_integrity(counts_before);
    foreach (background[i]) env.host.submit(background[i]);
    env.wait_cycles(50);
    env.axil.write(RegEccInject, {23'h0, dual, 5'h0, 3'(memory)});
    env.host.submit(target[0]);
    env.host.wait_all(target[0].label);
    read_integrity(counts_after);
    check_deltas(target[0].label, memory, dual, counts_before, counts_after, corrected, uncorrectable);
    abz_info($sformatf("ecc: %s, job %s, %0d corrected, %0d uncorrectable", target[0].label,
                       abz_err_name(target[0].cqe.err), corrected, uncorrectable));
    if (target[0].cqe.err != ErrNone && uncorrectable == 0) begin
      abz_error($sformatf("%s failed the job without counting an uncorrectable error", target[0].label));
    end
    if (target[0].cqe.err == ErrNone && dual && memory != MemHash && uncorrectable != 0) begin
      abz_error($sformatf("%s counted %0d uncorrectable errors but the job succeeded", target[0].label, uncorrectable));
    end
    if (!dual && memory != MemDecTab && (uncorrectable != 0 || target[0].cqe.err != ErrNone)) begin
      abz_error($sformatf("%s counted as uncorrectable", target[0].label));
    end
    if (memory == MemHash && (dual ? uncorrectable : corrected) == 0) begin
      abz_error($sformatf("%s: the injected row is looked up again but no %s error was counted", target[0].label,
                          abz_pick(dual, "uncorrectable", "corrected")));
    end
  endtask

  // Text behind a random first group. The injection lands in the row of the lowest bank that
  // group 0 writes, claimed by its lane L. Four bytes from L recur at 4000 + L, amid random bytes,
  // so group 500 reads that row from the RAM and only its lane L finds a match, which the row's
  // contents decide. The source is drawn again when group 1 or 2 hashes to a row of group 0,
  // because its insert would overwrite the row through the forwarding path before any read, or
  // when a lower lane of group 500 takes the bank from lane L.
  function void hash_source(ref bytes_t plain);
    bytes_t head;
    bytes_t middle;
    bit [13:0] slots[8];
    int lane;
    bit clash;
    do begin
      data(abz_data::DataRandom, 24, head);
      data(abz_data::DataRandom, 24, middle);
      data(abz_data::DataText, 8000, plain);
      foreach (head[i]) plain[i] = head[i];
      foreach (middle[i]) plain[3992+i] = middle[i];

      // Find the lane that claims the lowest bank in group 0
      lane = 0;
      foreach (slots[p]) begin
        slots[p] = hash_slot(plain, p);
        if (slots[p][13:10] < slots[lane][13:10]) lane = p;
      end

      // Repeat its four bytes, and end the repeat at the fifth
      for (int k = 0; k < 4; k++) plain[4000+lane+k] = plain[lane+k];
      if (plain[4000+lane+4] == plain[lane+4]) plain[4000+lane+4] ^= 8'h01;

      clash = 0;
      for (int p = 8; p < 24; p++) begin
        foreach (slots[q]) if (hash_slot(plain, p) == slots[q]) clash = 1;
      end
      for (int p = 4000; p < 4000 + lane; p++) begin
        bit [13:0] slot = hash_slot(plain, p);
        if (slot[13:10] == slots[lane][13:10]) clash = 1;
      end
    end while (clash);
  endfunction

  // Bank and row of a position, from the hash rule
  function bit [13:0] hash_slot(const ref bytes_t plain, input int p);
    bit [31:0] word;
    bit [31:0] product;
    word = {plain[p+3], plain[p+2], plain[p+1], plain[p]};
    product = word * 32'h9E3779B1;
    return product[31:18];
  endfunction

  // A ring row that the encoder reads exactly once: the first raw row of a stored block
  // below 65,535 bytes, or the first match row of a Huffman block. Each gives one event.
  task exact_case(mem_id_e memory, bit dual);
    abz_job background[$];
    abz_job target;
    bytes_t plain;
    bit [31:0] counts_before[NumMemIds];
    bit [31:0] counts_after[NumMemIds];
    int unsigned corrected;
    int unsigned uncorrectable;
    int unsigned match_count;
    bit ready;
    string label;
    for (int i = 0; i < 3; i++) begin
      data(abz_data::DataText, 6000, plain);
      background.push_back(decompress_job(0, plain, FrameZlib, 6));
    end
    data(memory == MemRaw ? abz_data::DataRandom : abz_data::DataText, 6000, plain);
    target = compress_job(1, plain, FrameZlib);
    label = $sformatf("%s %s injection, exact count", memory.name(), abz_pick(dual, "double-bit", "single-bit"));
    target.label = label;

    // Confirm the block shape with the reference model
`ifndef ABZ_TB_NO_MODEL
    void'(env.sb.model_stream(plain, FrameZlib, target.out));
    target.out.delete();
    match_count = 0;
    foreach (env.sb.model.toks[i]) if (env.sb.model.toks[i].len != 0) match_count++;
    if (memory == MemRaw) begin
      ready = env.sb.model.blocks.size() == 1 && env.sb.model.blocks[0].kind == abz_model_pkg::BlockStored;
    end else begin
      ready = env.sb.model.blocks.size() == 1 && env.sb.model.blocks[0].kind != abz_model_pkg::BlockStored &&
              match_count != 0;
    end
`else
    ready = 0;
`endif
    if (!ready) abz_error($sformatf("%s: the model does not give the block this case needs", label));

    if (dual) begin
      target.expect_kind = abz_job::ExpectErr;
      target.expect_err = ErrEccUncorr;
    end
    read_integrity(counts_before);
    foreach (background[i]) env.host.submit(background[i]);
    env.wait_cycles(50);
    env.axil.write(RegEccInject, {23'h0, dual, 5'h0, 3'(memory)});
    env.host.submit(target);
    env.host.wait_all(label);
    read_integrity(counts_after);
    check_deltas(label, memory, dual, counts_before, counts_after, corrected, uncorrectable);
    abz_info($sformatf("ecc: %s, job %s, %0d corrected, %0d uncorrectable (expected %0d and %0d)", label,
                       abz_err_name(target.cqe.err), corrected, uncorrectable, !dual, dual));
    if (corrected != 32'(!dual) || uncorrectable != 32'(dual)) begin
      abz_error($sformatf("%s: %0d corrected and %0d uncorrectable, expected exactly %0d and %0d", label,
                          corrected, uncorrectable, !dual, dual));
    end
  endtask
endclass

// Queue error states: descriptor read, record write and doorbell faults, each cleared
class abz_test_queue_errors extends abz_test;
  function new();
    super.new("queue_errors");
  endfunction

  virtual task run();
    abz_job sqe_jobs[$];
    abz_job cqe_jobs[$];
    abz_job others[$];
    abz_job late[$];
    bytes_t plain;
    bring_up(8'h0f);

    // Jobs on queues 0 and 2 with one fault each, steady work on queue 1
    for (int i = 0; i < 4; i++) begin
      data(abz_data::DataText, 3000 + 500 * i, plain);
      sqe_jobs.push_back(compress_job(0, plain, FrameRaw));
      cqe_jobs.push_back(decompress_job(2, plain, FrameZlib, 6));
      others.push_back(compress_job(1, plain, FrameGzip));
    end
    env.mem.inject(0, env.host.queues[0].sq_base + 64 * 1, 64, RespDecErr);
    env.mem.inject(1, env.host.queues[2].cq_base + 32 * 1, 32, RespSlvErr);
    foreach (sqe_jobs[i]) env.host.submit(sqe_jobs[i], 0);
    foreach (cqe_jobs[i]) env.host.submit(cqe_jobs[i], 0);
    foreach (others[i]) env.host.submit(others[i], 0);
    for (int q = 0; q < 3; q++) env.host.ring_doorbell(q);

    // Queue 1 finishes while queues 0 and 2 stop at their faults. Job 0 of queue 0 is still
    // running when the next descriptor read fails, so its record is parked as well.
    while (env.host.queues[1].pending.size() != 0) env.wait_cycles(100);
    env.wait_cycles(3000);
    expect_error(0, QerrSqeRead, 1, 0);
    expect_error(2, QerrCqeWrite, 1, 1);

    // Doorbell beyond the SQ size
    env.axil.write(qreg(3, QSqTail), env.host.queues[3].sq_size + 3);
    env.wait_cycles(20);
    expect_error(3, QerrSqDoorbell, env.host.queues[3].sq_size + 3, 0);

    // Clearing resumes each queue in order
    for (int q = 0; q < 4; q += 1) begin
      if (q == 1) continue;
      env.axil.write(qreg(q, QErrClear), 1);
      check_cleared(q);
    end
    data(abz_data::DataBinary, 2000, plain);
    late.push_back(compress_job(3, plain, FrameZlib));
    late.push_back(decompress_job(3, plain, FrameRaw, 1));
    foreach (late[i]) env.host.submit(late[i]);
    env.host.wait_all("jobs after the queue errors");
  endtask

  // Cause, info, status and interrupt status of a queue in its error state
  task expect_error(int unsigned q, qerr_e cause, int unsigned info, int unsigned records);
    bit [31:0] value;
    env.axil.read(qreg(q, QErrCause), value);
    if (value[3:0] != cause) abz_error($sformatf("queue %0d: Q_ERR_CAUSE %0d, expected %0d", q, value[3:0], cause));
    env.axil.read(qreg(q, QErrInfo), value);
    if (value != info) abz_error($sformatf("queue %0d: Q_ERR_INFO %0d, expected %0d", q, value, info));
    env.axil.read(qreg(q, QStatus), value);
    if (!value[QStatusError]) abz_error($sformatf("queue %0d: Q_STATUS.ERROR clear in the error state", q));
    env.axil.read(qreg(q, QIntStatus), value);
    if (!value[IntErr]) abz_error($sformatf("queue %0d: Q_INT_STATUS.ERR clear in the error state", q));
    env.axil.read(RegStatus, value);
    if (!value[16+q]) abz_error($sformatf("queue %0d: STATUS.Q_ERROR bit clear", q));
    if (env.host.queues[q].records != records) begin
      abz_error($sformatf("queue %0d: %0d records before the error was cleared, expected %0d", q,
                          env.host.queues[q].records, records));
    end
    abz_info($sformatf("queue_errors: queue %0d in its error state, cause %s", q, cause.name()));
  endtask

  task check_cleared(int unsigned q);
    bit [31:0] value;
    env.axil.read(qreg(q, QErrCause), value);
    if (value[3:0] != 0) abz_error($sformatf("queue %0d: Q_ERR_CAUSE %0d after Q_ERR_CLEAR", q, value[3:0]));
    env.axil.write(qreg(q, QIntStatus), 32'h1 << IntErr);
    env.axil.read(qreg(q, QStatus), value);
    if (value[QStatusError]) abz_error($sformatf("queue %0d: Q_STATUS.ERROR set after Q_ERR_CLEAR", q));
  endtask
endclass

// Constrained-random mix of every job shape
class abz_test_random extends abz_test;
  function new();
    super.new("random");
  endfunction

  virtual task run();
    abz_job jobs[$];
    int unsigned count;
    count = 40;
    void'($value$plusargs("RANDOM_JOBS=%d", count));
    bring_up('1, 4, 4, 1);
    for (int i = 0; i < count; i++) begin
      bytes_t plain;
      int unsigned size;
      int unsigned q;
      bit src_sg;
      bit dst_sg;

      // Sizes spread evenly over the powers of two up to 100 KiB
      size = rng.range(0, 1 << rng.range(0, 16));
      if (rng.chance(5)) size = 102400;
      q = rng.range(0, NumQueues - 1);
      src_sg = rng.chance(30);
      dst_sg = rng.chance(30);
      data(abz_data::kind_e'(rng.range(0, 5)), size, plain);
      if (rng.chance(50)) begin
        jobs.push_back(compress_job(q, plain, framing_e'(rng.range(0, 2)), src_sg, dst_sg, rng.range(1, 24)));
        jobs[$].verify = rng.chance(20);
      end else begin
        jobs.push_back(decompress_job(q, plain, framing_e'(rng.range(0, 2)), rng.range(1, 9), src_sg, dst_sg,
                                      rng.range(1, 24)));
      end
      maybe_dict(jobs[$]);
      maybe_deep(jobs[$]);
    end
    mix_streams(jobs, 3);
    run_jobs(jobs, "random jobs");
  endtask
endclass
