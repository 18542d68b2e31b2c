// Deep match mode tests

class abz_test_deep_base extends abz_test_stream_base;
  string class_names[4] = '{"text", "source", "binary", "synthetic"};

  function new(string name);
    super.new(name);
  endfunction

  // Join the whole corpus files of one class
  function void class_data(string kind, ref bytes_t joined);
    int fd;
    string line;
    byte_q_t all;
    fd = $fopen({env.corpus_dir, "/manifest.txt"}, "r");
    if (fd == 0) abz_fatal({"no corpus manifest in ", env.corpus_dir});
    while ($fgets(line, fd)) begin
      string file_name;
      string cut;
      string file_class;
      int size;
      bytes_t part;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d %s %s", file_name, size, cut, file_class) != 4) begin
        abz_error($sformatf("cannot parse corpus manifest line '%s'", line));
        continue;
      end
      if (cut != "whole" || file_class != kind || size == 0) continue;
      load_corpus_file(file_name, part);
      foreach (part[i]) all.push_back(part[i]);
    end
    $fclose(fd);
    if (all.size() == 0) abz_fatal($sformatf("the corpus has no whole file of class %s", kind));
    joined = new[all.size()];
    foreach (all[i]) joined[i] = all[i];
  endfunction

  // Cut a piece of joined class data, wrapping at its end
  function void class_piece(const ref bytes_t joined, input longint unsigned from, input int unsigned len,
                            ref bytes_t out);
    out = new[len];
    foreach (out[i]) out[i] = joined[(from + i) % joined.size()];
  endfunction

  function abz_job deep_job(int unsigned q, const ref bytes_t plain, input framing_e framing, input int unsigned effort,
                            input string what = "");
    abz_job job;
    job = compress_job(q, plain, framing, rng.chance(20), rng.chance(20), rng.range(2, 12));
    job.effort = effort;
    job.label = what;
    return job;
  endfunction

  function abz_job deep_dict_job(int unsigned q, const ref bytes_t plain, const ref bytes_t dict,
                                 input framing_e framing, input int unsigned effort, input string what = "");
    abz_job job;
    job = compress_dict_job(q, plain, dict, framing);
    job.effort = effort;
    job.label = what == "" ? job.label : {job.label, ", ", what};
    return job;
  endfunction

  // Copy count bytes from distance back and make the byte after the copy differ
  function void plant(ref bytes_t plain, input int unsigned at, input int unsigned distance, input int unsigned count);
    for (int unsigned k = 0; k < count && at + k < plain.size(); k++) plain[at+k] = plain[at+k-distance];
    if (at + count < plain.size() && plain[at+count] == plain[at+count-distance]) plain[at+count] ^= 8'h5a;
  endfunction

  // Plant repeats at every distance from 16,360 to 16,384, each at a new lane. Some are only 4 to
  // 7 bytes long, so that a stale window word would claim more than the data holds.
  function void near_window(ref bytes_t plain, input int unsigned from, input int unsigned step = 89);
    int unsigned at;
    at = from;
    for (int unsigned distance = 16360; distance <= 16384 && at + step < plain.size(); distance++) begin
      plant(plain, at, distance, rng.chance(40) ? rng.range(4, 7) : rng.range(8, 60));
      at += step;
    end
  endfunction

  // Set the effort of each job of a stream before it is added
  function void deep_lengths(abz_stream stream, const ref bytes_t plain, const ref int unsigned lengths[$],
                             const ref int unsigned efforts[$], ref abz_job jobs[$]);
    longint unsigned from;
    from = 0;
    foreach (lengths[i]) begin
      bytes_t piece;
      slice(plain, from, lengths[i], piece);
      stream.effort = efforts[i];
      jobs.push_back(stream.add(piece, i < lengths.size() - 1));
      from += lengths[i];
    end
  endfunction

  function string efforts_text(const ref int unsigned efforts[$]);
    string text;
    text = "";
    foreach (efforts[i]) text = $sformatf("%s%s%0d", text, abz_pick(i == 0, "", " "), efforts[i]);
    return text;
  endfunction
endclass

// Deep jobs against the model in every framing, with dictionaries and streams. The cases are
// split over three tests to keep each run inside the watchdog.
class abz_test_deep_compress extends abz_test_deep_base;
  function new(string name);
    super.new(name);
  endfunction

  virtual task run();
    bring_up('1);
    case (name)
      "deep_window": begin
        window_edge();
        full_dictionary();
        streams();
      end
      "deep_wrap": begin
        back_to_back();
        past_64k();
      end
      default: begin
        corpus_classes();
        group_ends();
        same_row();
      end
    endcase
  endtask

  // Compress 4 KiB pieces of each corpus class at every effort and framing, and behind
  // dictionaries taken from the bytes before the piece
  task corpus_classes();
    abz_job jobs[$];
    foreach (class_names[c]) begin
      bytes_t joined;
      class_data(class_names[c], joined);
      for (int unsigned effort = 1; effort <= EffortMax; effort++) begin
        for (int f = 0; f < 3; f++) begin
          bytes_t plain;
          class_piece(joined, rng.range(0, joined.size() - 1), 4096, plain);
          jobs.push_back(deep_job(jobs.size() % NumQueues, plain, framing_e'(f), effort, class_names[c]));
        end
        for (int f = 0; f < 2; f++) begin
          bytes_t plain;
          bytes_t dict;
          int unsigned dict_len;
          longint unsigned from;
          dict_len = rng.chance(25) ? CompDictMax : rng.range(1, CompDictMax);
          from = rng.range(0, joined.size() - 1);
          class_piece(joined, from, dict_len, dict);
          class_piece(joined, from + dict_len, 4096, plain);
          jobs.push_back(deep_dict_job(jobs.size() % NumQueues, plain, dict, framing_e'(f), effort, class_names[c]));
        end
      end

      // Keep a fast job among them
      begin
        bytes_t plain;
        class_piece(joined, rng.range(0, joined.size() - 1), 4096, plain);
        jobs.push_back(deep_job(jobs.size() % NumQueues, plain, FrameZlib, 0, class_names[c]));
      end
    end
    run_all(jobs, "corpus classes at every effort and framing");
  endtask

  // Repeat data 16,360 to 16,384 bytes back, and with one of those distances as its period
  task window_edge();
    abz_job jobs[$];
    int unsigned periods[5] = '{16360, 16368, 16369, 16376, 16384};
    for (int unsigned effort = 0; effort <= EffortMax; effort++) begin
      bytes_t plain;
      data(abz_data::DataRandom, 16384 + 2400, plain);
      near_window(plain, 16400 + rng.range(0, 7));
      jobs.push_back(deep_job(effort, plain, framing_e'(effort % 3), effort, "repeats 16,360 to 16,384 back"));
    end
    foreach (periods[i]) begin
      bytes_t plain;
      data(abz_data::DataRandom, periods[i] + 3000, plain);
      for (int unsigned p = periods[i]; p < plain.size(); p++) plain[p] = plain[p-periods[i]];
      jobs.push_back(deep_job(5 + i % 3, plain, FrameRaw, 1 + i % EffortMax, $sformatf("period %0d", periods[i])));
    end
    run_all(jobs, "repeats at the edge of the deep window");
  endtask

  // Repeat the first bytes of 16 KiB dictionaries at the edge of the window
  task full_dictionary();
    abz_job jobs[$];
    int unsigned lengths[3] = '{16384, 16383, 16376};
    foreach (lengths[i]) begin
      for (int unsigned effort = 1; effort <= EffortMax; effort++) begin
        bytes_t dict;
        bytes_t plain;
        bytes_t both;
        int unsigned at;
        data(abz_data::DataRandom, lengths[i], dict);
        data(abz_data::DataText, 2600, plain);
        both = new[dict.size() + plain.size()];
        foreach (dict[k]) both[k] = dict[k];
        foreach (plain[k]) both[dict.size()+k] = plain[k];
        near_window(both, dict.size() + rng.range(0, 7), 97);
        foreach (plain[k]) plain[k] = both[dict.size()+k];
        jobs.push_back(deep_dict_job((i + effort) % NumQueues, plain, dict, framing_e'(effort % 2), effort,
                                     "dictionary repeated 16,360 to 16,384 back"));
      end
    end
    run_all(jobs, "full dictionaries");
  endtask

  // Change the effort from job to job in streams of each corpus class, with full histories and
  // dictionaries
  task streams();
    abz_job jobs[$];
    foreach (class_names[c]) begin
      abz_stream stream;
      int unsigned lengths[$];
      int unsigned efforts[$];
      bytes_t joined;
      bytes_t plain;
      lengths = '{17000, rng.range(2000, 6000), rng.range(1, 3000), 4096};
      efforts = '{1 + c, EffortMax - c, 0, rng.range(1, EffortMax)};
      class_data(class_names[c], joined);
      class_piece(joined, rng.range(0, joined.size() - 1), total(lengths), plain);
      near_window(plain, 17000 + rng.range(0, 7), 61);
      stream = new_stream(OpCompress, framing_e'(c % 3), c, $sformatf("%s, efforts %s", class_names[c],
                                                                     efforts_text(efforts)));
      deep_lengths(stream, plain, lengths, efforts, jobs);
    end
    for (int f = 0; f < 2; f++) begin
      abz_stream stream;
      int unsigned lengths[$];
      int unsigned efforts[$];
      bytes_t plain;
      bytes_t dict;
      bytes_t both;
      lengths = '{rng.range(3000, 9000), rng.range(3000, 9000)};
      efforts = '{3 - f, 1 + 3 * f};
      data(abz_data::DataRandom, CompDictMax, dict);
      stream_data(total(lengths), plain);
      both = new[dict.size() + plain.size()];
      foreach (dict[k]) both[k] = dict[k];
      foreach (plain[k]) both[dict.size()+k] = plain[k];
      near_window(both, dict.size() + rng.range(0, 7), 71);
      foreach (plain[k]) plain[k] = both[dict.size()+k];
      stream = new_stream(OpCompress, framing_e'(f), 4 + f, $sformatf("16 KiB dictionary, efforts %s",
                                                                     efforts_text(efforts)));
      stream.set_dict(dict);
      deep_lengths(stream, plain, lengths, efforts, jobs);
    end
    run_all(jobs, "deep streams");
  endtask

  // Run deep jobs back to back and between fast jobs on one queue, and on other queues beside a
  // fast one, each ending with repeats at the edge of the window
  task back_to_back();
    abz_job jobs[$];
    for (int i = 0; i < 8; i++) begin
      bytes_t plain;
      data(abz_data::DataText, rng.range(17500, 20000), plain);
      near_window(plain, plain.size() - 25 * 41 - 8, 41);
      jobs.push_back(deep_job(0, plain, FrameRaw, i % 2 ? 1 + i % EffortMax : 0, "deep and fast in turn"));
    end
    for (int i = 0; i < 12; i++) begin
      bytes_t plain;
      data(abz_data::kind_e'(rng.range(0, 4)), rng.range(17500, 19000), plain);
      near_window(plain, plain.size() - 25 * 43 - 8, 43);
      jobs.push_back(deep_job(1 + i % 3, plain, framing_e'(i % 3), 1 + i % EffortMax, "deep back to back"));
    end
    for (int i = 0; i < 6; i++) begin
      bytes_t plain;
      data(abz_data::kind_e'(rng.range(0, 4)), rng.range(4000, 16000), plain);
      jobs.push_back(deep_job(4, plain, framing_e'(i % 3), 0, "fast beside deep queues"));
    end
    run_all(jobs, "deep jobs back to back");
  endtask

  // Fill zeros with marker bytes that recur across multiples of 65,536, so that row entries are
  // older than 64 KiB when they are met again
  function void wrap_data(int unsigned len, ref bytes_t plain);
    int unsigned pairs[$];
    plain = new[len];
    foreach (plain[i]) plain[i] = 8'h00;
    pairs = '{1000, 70000, 5000, 5000 + 65536, 9000, 9000 + 65536 + 16000, 20000, 20000 + 65536 + 16369,
              30000, 30000 + 131072 + 100, 40000, 40000 + 65536 + 16368, 100000, 100000 + 16368};
    for (int i = 0; i + 1 < pairs.size(); i += 2) begin
      byte unsigned marker[8];
      foreach (marker[k]) marker[k] = byte'(rng.range(1, 255));
      foreach (marker[k]) begin
        if (pairs[i] + k < len) plain[pairs[i]+k] = marker[k];
        if (pairs[i+1] + k < len) plain[pairs[i+1]+k] = marker[k];
      end
    end
  endfunction

  // Compress 64 KiB plus 1 byte to 200 KiB with repeats across the 65,536-byte boundary
  task past_64k();
    abz_job jobs[$];
    int unsigned extra[3];
    extra = '{1, 70000 - 65536 + 8, rng.range(100000, 204800)};
    foreach (extra[i]) begin
      bytes_t plain;
      wrap_data(65536 + extra[i], plain);
      jobs.push_back(deep_job(i, plain, framing_e'(i % 2), 1 + i, "zeros and markers"));
    end
    begin
      bytes_t plain;
      stream_data(65536 + rng.range(20000, 30000), plain);
      for (int k = 0; k < 40; k++) plant(plain, rng.range(65536 + 16400, plain.size() - 64), 65536 + rng.range(0, 16400), 40);
      jobs.push_back(deep_job(3, plain, FrameZlib, 2, "text repeated past 64 KiB"));
    end
    run_all(jobs, "deep jobs over 64 KiB");
  endtask

  // End matches exactly at a group boundary, among them full matches whose continuation finds
  // nothing, and let the next group match elsewhere
  function void boundary_data(int unsigned len, ref bytes_t plain);
    int unsigned at;
    data(abz_data::DataRandom, len, plain);
    at = 1024;
    while (at + 120 < len) begin
      int unsigned lane;
      int unsigned count;
      int unsigned from;
      lane = at % 8;
      count = 16 - lane + 16 * rng.range(0, 2);
      from = rng.range(0, 900);
      for (int k = 0; k < count; k++) plain[at+k] = plain[from+k];
      if (plain[at+count] == plain[from+count]) plain[at+count] ^= 8'h33;

      // Start the next group with a copy of another place, whose first byte ends the match
      begin
        int unsigned other;
        do other = rng.range(0, 900); while (plain[other] == plain[from+count]);
        for (int k = 0; k < 12; k++) plain[at+count+k] = plain[other+k];
      end
      at += count + 12 + rng.range(1, 40);
    end
  endfunction

  task group_ends();
    abz_job jobs[$];
    for (int unsigned effort = 0; effort <= EffortMax; effort++) begin
      for (int f = 0; f < 2; f++) begin
        bytes_t plain;
        boundary_data(6000, plain);
        jobs.push_back(deep_job((effort + f) % NumQueues, plain, framing_e'(f), effort, "matches ending at group boundaries"));
      end
    end
    run_all(jobs, "matches ending at group boundaries");
  endtask

  // Build runs, short periods and repeated words, so that many positions of a group share a row
  function void row_data(int unsigned len, ref bytes_t plain);
    int unsigned at;
    plain = new[len];
    at = 0;
    while (at < len) begin
      int unsigned period;
      int unsigned count;
      byte unsigned unit[8];
      period = rng.range(1, 5);
      count = rng.range(12, 300);
      foreach (unit[k]) unit[k] = rng.byte_val();
      for (int k = 0; k < count && at < len; k++) begin
        plain[at] = unit[k % period];
        if (rng.chance(3)) plain[at] = rng.byte_val();
        at++;
      end
    end
  endfunction

  task same_row();
    abz_job jobs[$];
    for (int f = 0; f < 3; f++) begin
      bytes_t plain;
      row_data(8192, plain);
      jobs.push_back(deep_job(f, plain, framing_e'(f), 1, "many positions of a group in one row"));
    end
    for (int unsigned effort = 2; effort <= EffortMax; effort++) begin
      bytes_t plain;
      row_data(8192, plain);
      jobs.push_back(deep_job(effort, plain, FrameRaw, effort, "many positions of a group in one row"));
    end
    run_all(jobs, "positions sharing rows");
  endtask
endclass

// Verify on deep jobs, with dictionaries and in streams
class abz_test_deep_verify extends abz_test_deep_base;
  function new();
    super.new("deep_verify");
  endfunction

  virtual task run();
    abz_job jobs[$];
    bring_up('1);
    for (int unsigned effort = 1; effort <= EffortMax; effort++) begin
      for (int f = 0; f < 3; f++) begin
        bytes_t plain;
        data(abz_data::kind_e'(rng.range(0, 4)), rng.range(1, 40000), plain);
        jobs.push_back(deep_job(f, plain, framing_e'(f), effort, "verified"));
        jobs[$].verify = 1;
      end
      for (int f = 0; f < 2; f++) begin
        bytes_t plain;
        bytes_t dict;
        data(abz_data::DataText, rng.range(1, 20000), plain);
        related_dict(abz_data::DataText, rng, rng.chance(30) ? CompDictMax : rng.range(1, CompDictMax), plain, dict);
        jobs.push_back(deep_dict_job(3, plain, dict, framing_e'(f), effort, "verified"));
        jobs[$].verify = 1;
      end
    end

    // Add verified streams whose effort changes between jobs
    for (int f = 0; f < 3; f++) begin
      abz_stream stream;
      int unsigned lengths[$];
      int unsigned efforts[$];
      bytes_t plain;
      lengths = '{rng.range(16400, 18000), rng.range(2000, 6000), rng.range(1, 2000)};
      efforts = '{rng.range(1, EffortMax), 0, rng.range(1, EffortMax)};
      stream_data(total(lengths), plain);
      stream = new_stream(OpCompress, framing_e'(f), 4 + f, $sformatf("verified, efforts %s", efforts_text(efforts)));
      if (f < 2) begin
        bytes_t dict;
        related_dict(abz_data::DataText, rng, rng.range(1000, CompDictMax), plain, dict);
        stream.set_dict(dict);
      end
      deep_lengths(stream, plain, lengths, efforts, jobs);
      foreach (jobs[i]) if (jobs[i].stream == stream) jobs[i].verify = 1;
    end

    // Keep the inflate pass waiting with decompress jobs
    for (int i = 0; i < 6; i++) begin
      bytes_t plain;
      data(abz_data::DataText, rng.range(4000, 12000), plain);
      jobs.push_back(decompress_job(7, plain, framing_e'(i % 3), 6));
    end
    run_all(jobs, "verified deep jobs");
  endtask
endclass

// Descriptor checks of the effort, and ECC errors met by deep walks
class abz_test_deep_errors extends abz_test_deep_base;
  int unsigned latencies[3] = '{40, 150, 400};

  function new();
    super.new("deep_errors");
    injects_integrity = 1;
  endfunction

  virtual task run();
    bring_up(8'h0f);
    descriptors();

    // Inject into links and window words that walks of uncovered groups read
    hold_case("link, single-bit, read by a walk", MemLink, 0, 0, 2560 + 1152, 1);
    hold_case("link, double-bit, read by a walk", MemLink, 1, 0, 2560 + 1152, 2);
    hold_case("window word, single-bit, read by a walk", MemWindow, 0, 0, 2560 + 1152, 3);
    hold_case("window word, double-bit, read by a walk", MemWindow, 1, 0, 2560 + 1152, 4);

    // Inject where only walks of groups inside an open match read
    hold_case("window word, double-bit, read by covered walks", MemWindow, 1, 1, 2560 + 1152, 2);
    hold_case("link, double-bit, read by covered walks", MemLink, 1, 1, 2560 + 1152, 1);

    // Inject into a word that a continuation compare reads
    hold_case("window word, double-bit, read by a continuation", MemWindow, 1, 1, 1152, 3);
  endtask

  // Send every DESC_FIELD case of the effort, each followed by a good deep job on its queue
  task descriptors();
    abz_job jobs[$];
    bytes_t plain;
    data(abz_data::DataText, 3000, plain);
    for (int i = 0; i < 11; i++) begin
      abz_job job;
      err_e code;
      string what;
      code = ErrDescField;
      case (i)
        0, 1, 2: begin
          job = compress_job(0, plain, FrameZlib);
          job.effort = 5 + i;
          what = $sformatf("compress effort %0d", job.effort);
        end
        3: begin
          job = compress_job(0, plain, FrameRaw);
          job.effort = 5;
          job.verify = 1;
          what = "verify at effort 5";
        end
        4: begin
          job = compress_dict_job(0, plain, plain, FrameZlib);
          job.effort = 6;
          what = "dictionary at effort 6";
        end
        5, 6, 7: begin
          job = decompress_job(0, plain, FrameZlib, 6);
          job.effort = i == 5 ? 1 : i == 6 ? 4 : 7;
          what = $sformatf("decompress effort %0d", job.effort);
        end
        8, 9: begin
          job = new();
          job.qid = 0;
          job.opcode = OpNop;
          job.effort = i == 8 ? 1 : 7;
          what = $sformatf("no-operation effort %0d", job.effort);
        end
        default: begin
          job = compress_job(0, plain, FrameRaw);
          env.host.build_desc(job);
          job.desc.opcode = opcode_e'(8'h03);
          job.desc.effort = 3'd5;
          job.raw_desc = 1;
          code = ErrDescOpcode;
          what = "opcode 0x03 at effort 5";
        end
      endcase
      job.expect_kind = abz_job::ExpectErr;
      job.expect_err = code;
      job.label = what;
      jobs.push_back(job);
      jobs.push_back(deep_job(0, plain, framing_e'(i % 3), 1 + i % EffortMax, "after an invalid effort"));
    end
    run_all(jobs, "effort descriptor checks");
  endtask

  // Lay out R1 random, R2 a copy of R1 with lane 4 of every group changed, and R3 either R1
  // again or R1 with lane 7 of every group changed, with random gaps. In the changed form no
  // match is full, so no group is covered and every walk runs. A lane 0 position of R3 then
  // walks to R2 (4 bytes), follows R2's link to R1 (7 bytes) and stops.
  function void chain_data(bit exact, ref bytes_t plain);
    data(abz_data::DataRandom, 7680, plain);
    for (int p = 0; p < 2048; p++) begin
      plain[2560+p] = plain[p];
      plain[5120+p] = plain[p];
      if (p % 8 == 4) plain[2560+p] = plain[p] ^ 8'h81;
      if (!exact && p % 8 == 7) plain[5120+p] = plain[p] ^ 8'h42;
    end
  endfunction

  // Hold the source at a byte of the job, arm the injection while the match finder waits, so that
  // it lands in a group written after that byte, then release it. The same job runs under
  // several memory latencies and must end the same way each time.
  task hold_case(string what, mem_id_e memory, bit dual, bit exact, int unsigned hold_at, int unsigned effort);
    bytes_t plain;
    bytes_t first_out;
    bytes_t model_out;
    int unsigned counter;
    string counts_seen;
    bit continuation;
    chain_data(exact, plain);
    counter = memory == MemLink ? int'(MemHash) : int'(memory);
    continuation = hold_at < 2560;
    counts_seen = "";
    void'(env.sb.model_stream(plain, FrameRaw, model_out, effort));
    foreach (latencies[r]) begin
      abz_job job;
      bit [31:0] counts_before[NumMemIds];
      bit [31:0] counts_after[NumMemIds];
      int unsigned corrected;
      int unsigned uncorrectable;
      int unsigned waited;
      string label;
      label = $sformatf("%s, latency %0d", what, latencies[r]);
      env.mem.latency = latencies[r];
      job = new();
      job.qid = 1;
      job.opcode = OpCompress;
      job.framing = FrameRaw;
      job.effort = effort;
      job.src = plain;
      job.plain = plain;
      job.src_buf = env.host.plain_buf(plain.size(), 0);
      job.dst_buf = env.host.plain_buf(dst_bound(plain.size()), 0);
      job.label = label;
      if (continuation) begin
        job.expect_kind = abz_job::ExpectErr;
        job.expect_err = ErrEccUncorr;
      end

      // Compare a corrected job with the model. An uncorrectable word may change the stream, so
      // it is compared between the runs instead.
      job.skip_model = dual;

      read_integrity(counts_before);
      env.mem.hold_lo = job.src_buf.addr + hold_at;
      env.mem.hold_hi = job.src_buf.addr + plain.size();
      env.host.submit(job);
      waited = 0;
      while (!env.mem.hold_reached()) begin
        env.wait_cycles(10);
        if (++waited > 20000) abz_fatal($sformatf("%s: the source read never reached byte %0d", label, hold_at));
      end
      // Give the walks of a slow effort time to reach the held byte before arming
      env.wait_cycles(8000);
      env.axil.write(RegEccInject, {23'h0, dual, 5'h0, 3'(memory)});
      env.wait_cycles(100);
      env.mem.hold_lo = 0;
      env.mem.hold_hi = 0;
      env.host.wait_all(label);
      read_integrity(counts_after);

      // Check the counters
      foreach (counts_before[m]) begin
        if (m != counter && counts_after[m] != counts_before[m]) begin
          abz_error($sformatf("%s: ECC_COUNT[%0d] moved from 0x%08h to 0x%08h", label, m, counts_before[m], counts_after[m]));
        end
      end
      corrected = counts_after[counter][15:0] - counts_before[counter][15:0];
      uncorrectable = counts_after[counter][31:16] - counts_before[counter][31:16];
      counts_seen = $sformatf("%s%s%0d/%0d", counts_seen, abz_pick(r == 0, "", ", "), corrected, uncorrectable);
      abz_info($sformatf("deep_errors: %s, job %s, ECC_COUNT[%0d] %0d corrected, %0d uncorrectable", label,
                         abz_err_name(job.cqe.err), counter, corrected, uncorrectable));
      if (dual && corrected != 0) abz_error($sformatf("%s: %0d double-bit errors counted as corrected", label, corrected));
      if (!dual && uncorrectable != 0) abz_error($sformatf("%s: %0d single-bit errors counted as uncorrectable", label, uncorrectable));

      // Count every error of an uncovered walk, because such a walk always runs
      if (!exact && !dual && corrected == 0) abz_error($sformatf("%s: no corrected error counted", label));
      if (!exact && dual && uncorrectable == 0) abz_error($sformatf("%s: no uncorrectable error counted", label));
      if (continuation && uncorrectable == 0) abz_error($sformatf("%s: no uncorrectable error counted", label));

      // Expect the same stream every time
      if (!continuation && job.cqe.err == ErrNone) begin
        if (r == 0) begin
          first_out = job.out;
          abz_info($sformatf("deep_errors: %s, stream %s the model's", what,
                             abz_pick(abz_first_diff(job.out, model_out) < 0, "equals", "differs from")));
        end else if (abz_first_diff(job.out, first_out) >= 0) begin
          abz_error($sformatf("%s: stream differs from that of latency %0d at byte %0d", label, latencies[0],
                              abz_first_diff(job.out, first_out)));
        end
      end
    end
    abz_info($sformatf("deep_errors: %s, corrected/uncorrectable per run: %s", what, counts_seen));
  endtask
endclass

// Compressor input bytes per cycle on one corpus class. The regression measures the effort of
// the target alone, because 32 jobs at every effort take up to 11 million cycles a class.
class abz_test_perf_deep extends abz_test_deep_base;
  string kind;

  function new(string name, string kind);
    super.new(name);
    this.kind = kind;
  endfunction

  virtual function void configure();
    env.mem.latency = 150;
    env.mem.set_backpressure(100);
    env.axil.max_delay = 0;
  endfunction

  virtual task run();
    bytes_t joined;
    int unsigned count;
    int only;
    count = 32;
    only = 2;
    void'($value$plusargs("PERF_JOBS=%d", count));
    void'($value$plusargs("PERF_EFFORT=%d", only));
    if ($test$plusargs("PERF_ALL_EFFORTS")) only = -1;
    class_data(kind, joined);
    bring_up('1);
    for (int unsigned effort = 1; effort <= EffortMax; effort++) begin
      abz_job jobs[$];
      longint unsigned cycles;
      real rate;
      bit target;
      if (only >= 0 && effort != only) continue;
      for (int i = 0; i < count; i++) begin
        bytes_t plain;
        class_piece(joined, longint'(i) * 65536, 65536, plain);
        jobs.push_back(compress_job(i % NumQueues, plain, FrameRaw));
        jobs[$].effort = effort;
      end
      env.wait_cycles(200);
      foreach (jobs[i]) env.host.submit(jobs[i], 0);
      env.host.first_doorbell = 0;
      env.host.last_record = 0;
      for (int q = 0; q < NumQueues; q++) env.host.ring_doorbell(q);
      env.host.wait_all($sformatf("effort %0d throughput jobs", effort));
      cycles = env.host.last_record - env.host.first_doorbell;
      rate = real'(count) * 65536.0 / real'(cycles);
      target = effort == 2;
      figure($sformatf("compress %s %0d x 64 KiB, effort %0d%s", kind, count, effort, abz_pick(target, "", " (reported)")),
             rate, "B/cycle", abz_pick(target, ">= 1", "-"), !target || rate >= 1.0,
             $sformatf("%0d cycles, %s corpus files joined, 8 queues, 150-cycle memory, doorbell to last record",
                       cycles, kind));
    end
  endtask
endclass

// Latency of a 4 KiB job at each effort, and the fast figures beside deep jobs
class abz_test_perf_deep_mix extends abz_test_deep_base;
  function new();
    super.new("perf_deep");
  endfunction

  virtual function void configure();
    env.mem.latency = 150;
    env.mem.set_backpressure(100);
    env.axil.max_delay = 0;
  endfunction

  virtual task run();
    bytes_t text;
    bring_up('1);
    data(abz_data::DataText, 4096, text);
    for (int unsigned effort = 0; effort <= EffortMax; effort++) begin
      abz_job jobs[$];
      longint unsigned cycles;
      jobs.push_back(compress_job(0, text, FrameRaw));
      jobs[0].effort = effort;
      env.wait_cycles(300);
      run_jobs(jobs, $sformatf("4 KiB job at effort %0d", effort));
      cycles = jobs[0].done_cycle - jobs[0].submit_cycle;
      figure($sformatf("4 KiB text, effort %0d%s", effort, abz_pick(effort == 0, "", " (reported)")), real'(cycles),
             "cycles", abz_pick(effort == 0, "<= 3000", "-"), effort != 0 || cycles <= 3000,
             "plain buffers, 150-cycle memory, no backpressure, doorbell to record write");
    end
    beside(1);
    beside(4);
  endtask

  // Measure 32 fast 64 KiB jobs over the eight queues with effort 2 jobs of 64 KiB among them,
  // one per round of the eight queues at most
  task beside(int unsigned deep_count);
    abz_job jobs[$];
    longint unsigned cycles;
    longint unsigned fast_bytes;
    real rate;
    fast_bytes = 0;
    for (int i = 0; i < 32; i++) begin
      bytes_t plain;
      data(abz_data::DataText, 65536, plain);
      jobs.push_back(compress_job(i % NumQueues, plain, FrameRaw));
      fast_bytes += 65536;
      if (i % NumQueues == 0 && i / NumQueues < deep_count) begin
        data(abz_data::DataText, 65536, plain);
        jobs.push_back(compress_job(i % NumQueues, plain, FrameRaw));
        jobs[$].effort = 2;
      end
    end
    env.wait_cycles(300);
    foreach (jobs[i]) env.host.submit(jobs[i], 0);
    env.host.first_doorbell = 0;
    env.host.last_record = 0;
    for (int q = 0; q < NumQueues; q++) env.host.ring_doorbell(q);
    env.host.wait_all("fast jobs beside deep jobs");
    cycles = env.host.last_record - env.host.first_doorbell;
    rate = real'(fast_bytes) / real'(cycles);
    figure($sformatf("fast 32 x 64 KiB beside %0d effort 2 job%s (reported)", deep_count, abz_pick(deep_count == 1, "", "s")),
           rate, "B/cycle", "-", 1'b1,
           $sformatf("%0d cycles, fast bytes only over the whole run, text, 8 queues, 150-cycle memory", cycles));
  endtask
endclass
