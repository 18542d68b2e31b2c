  // ---------------------------------------------------------------------------
  // Streams across jobs
  // ---------------------------------------------------------------------------
  localparam int unsigned HistLimit = 32768;

  int stream_total;
  int stream_match;
  int stream_serial;

  // Cuts of a stream, from a flush or a block scan
  typedef struct {
    int in;
    int bits;
    int out;
  } cut_t;

  function automatic void read_cuts(output cut_t cuts[$]);
    cuts.delete();
    for (int i = 0; i < tb_dict_cuts(); i++) begin
      cuts.push_back('{in: tb_dict_cut_in(i), bits: tb_dict_cut_bits(i), out: tb_dict_cut_out(i)});
    end
  endfunction

  function automatic void slice(byte unsigned a[], int from, int to, output byte unsigned b[]);
    b = new[to - from];
    foreach (b[i]) b[i] = a[from+i];
  endfunction

  // The last len bytes of the stream's history after out_len output bytes, with the first
  // job's dictionary ahead of the output where it is in force
  function automatic void history(byte unsigned pre[], byte unsigned full[], int out_len,
                                  int len, output byte unsigned h[]);
    int total;
    total = pre.size() + out_len;
    h     = new[len];
    foreach (h[i]) begin
      int at;
      at   = total - len + i;
      h[i] = (at < pre.size()) ? pre[at] : full[at-pre.size()];
    end
  endfunction

  function automatic int min_hist(int n);
    return (n > int'(HistLimit)) ? int'(HistLimit) : n;
  endfunction

  // Add job j of a stream: source s[in0, in1), output full[out0, out1), leftover bits of the
  // cut before it and after it. The context is the model's, never the design's.
  function automatic void add_stream_job(string name, int framing, byte unsigned s[],
                                         byte unsigned dict[], bit dict_used,
                                         byte unsigned full[], bit first, bit more, int in0,
                                         int in1, int bits0, int bits1, int out0, int out1,
                                         int consumed, bit ended, int exp_err = ErrNone);
    byte unsigned src    [];
    byte unsigned pre    [];
    byte unsigned hist   [];
    byte unsigned prefix [];
    byte unsigned job_out[];
    inf_case      c;
    int           in_force;
    int           len_after;

    if (dict_used) pre = dict;
    slice(s, in0, in1, src);
    slice(full, out0, out1, job_out);
    c = new(name, framing, src, job_out.size() + 64, exp_err);
    c.is_stream = 1'b1;
    stream_serial++;

    // Load side: the dictionary of a first job, else the model's history and seeds
    slice(full, 0, out0, prefix);
    c.stream.cont      = !first;
    c.stream.more      = more;
    c.stream.save      = more;
    c.stream.ctx_addr  = 64'h0000_0040_0000_0000 + 64'(stream_serial) * 64'd32832;
    c.stream.crc32     = crc32_bytes(prefix);
    c.stream.adler32   = adler32_bytes(prefix);
    c.stream.total_len = 64'(out0);
    if (first) begin
      c.dict     = dict;
      in_force   = dict_used ? dict.size() : 0;
    end else begin
      in_force = min_hist(pre.size() + out0);
      history(pre, full, out0, in_force, hist);
      c.dict                = hist;
      c.stream.hist_adler32 = adler32_bytes(hist);
      c.stream.bit_count    = 3'(bits0);
      c.stream.bits         = (bits0 == 0) ? 7'd0 : 7'(s[in0-1] >> (8 - bits0));
    end

    // Result side
    slice(full, 0, out1, prefix);
    c.exp_out      = job_out;
    c.exp_err      = exp_err;
    c.exp_consumed = consumed;
    c.exp_crc      = crc32_bytes(prefix);
    c.exp_adler    = adler32_bytes(prefix);
    len_after      = min_hist(in_force + out1 - out0);
    history(pre, full, out1, len_after, c.exp_hist);
    c.exp_end = '{
        total_len: 64'(out1),
        hist_len: DictLenW'(len_after),
        hist_adler32: adler32_bytes(c.exp_hist),
        ended: ended,
        bit_count: 3'(bits1),
        bits: (bits1 == 0) ? 7'd0 : 7'(s[in1-1] >> (8 - bits1))
    };
    cases.push_back(c);
  endfunction

  // Split a stream at its cuts into cont and more jobs. The last job has more only when
  // last_more is set, and then meets the final block.
  function automatic void add_stream(string name, int framing, byte unsigned s[],
                                     byte unsigned dict[], bit dict_used, cut_t cuts[$],
                                     byte unsigned full[], int consumed_all, bit last_more);
    int n;
    n = cuts.size() + 1;
    for (int j = 0; j < n; j++) begin
      int  in0;
      int  in1;
      int  out0;
      int  out1;
      int  bits0;
      int  bits1;
      bit  last;
      last  = (j == n - 1);
      in0   = (j == 0) ? 0 : cuts[j-1].in;
      out0  = (j == 0) ? 0 : cuts[j-1].out;
      bits0 = (j == 0) ? 0 : cuts[j-1].bits;
      in1   = last ? s.size() : cuts[j].in;
      out1  = last ? full.size() : cuts[j].out;
      bits1 = last ? 0 : cuts[j].bits;
      add_stream_job($sformatf("%s_%0d", name, j), framing, s, dict, dict_used, full, j == 0,
                     !last || last_more, in0, in1, bits0, bits1, out0, out1,
                     last ? consumed_all - in0 : in1 - in0, last);
    end
  endfunction

  // A cont job of a raw stream that follows hist, against zlib with hist as its dictionary
  function automatic void add_cont_raw(string name, byte unsigned hist[], byte unsigned raw[]);
    byte unsigned out [];
    byte unsigned all [];
    inf_case      c;
    int           consumed;
    if (inflate_dict(0, raw, hist, 70000, out, consumed) < 0) $fatal(1, "zlib refuses %s", name);
    all = new[hist.size() + out.size()];
    foreach (hist[i]) all[i] = hist[i];
    foreach (out[i]) all[hist.size()+i] = out[i];
    c = new(name, 0, raw, out.size() + 64, ErrNone);
    stream_serial++;
    c.is_stream           = 1'b1;
    c.dict                = hist;
    c.stream.cont         = 1'b1;
    c.stream.crc32        = crc32_bytes(hist);
    c.stream.adler32      = adler32_bytes(hist);
    c.stream.total_len    = 64'(hist.size());
    c.stream.hist_adler32 = adler32_bytes(hist);
    c.exp_out             = out;
    c.exp_consumed        = consumed;
    c.exp_crc             = crc32_bytes(all);
    c.exp_adler           = adler32_bytes(all);
    c.exp_end.total_len   = 64'(all.size());
    cases.push_back(c);
  endfunction

  // Make a stream with zlib, flushing every `every` bytes, and split it at the flush points
  // (sync flush) or at every block zlib's inflate finds (block flush)
  function automatic void stream_from(string name, int framing, int level, int every, int flush,
                                      byte unsigned data[], byte unsigned dict[],
                                      bit last_more, output byte unsigned s[],
                                      output cut_t cuts[$], output byte unsigned full[]);
    int consumed;
    int state;
    if (deflate_flush(framing, level, every, flush, data, dict, s) < 0) begin
      $fatal(1, "zlib deflate with flushes failed");
    end
    if (flush == ZSyncFlush) read_cuts(cuts);
    state = scan_stream(framing, s, s.size(), dict, full, consumed);
    if (state != 1 || full.size() != data.size()) begin
      $fatal(1, "zlib does not inflate its own stream %s (%0d)", name, state);
    end
    if (flush != ZSyncFlush) read_cuts(cuts);
    add_stream(name, framing, s, dict, framing == 0 && dict.size() != 0 || framing == 1 &&
               dict.size() != 0, cuts, full, consumed, last_more);
  endfunction

  // Run the jobs added since first, and check that every save was taken whole
  task automatic run_stream_batch(int first, int pct);
    run_batch(first, cases.size(), pct);
    repeat (40) @(posedge clk_i);
    if (ctx_expect.size() != 0 || ctx_open.size() != 0) begin
      fails++;
      $display("FAIL %0d saves expected and %0d open after the batch", ctx_expect.size(),
               ctx_open.size());
      ctx_expect.delete();
      ctx_open.delete();
      ctx_lens.delete();
    end
  endtask

  // Check a stream job against the model
  function automatic void check_stream(int k, job_done_t d);
    inf_case c;
    bit      ok;
    string   why;
    c   = cases[k];
    ok  = 1'b1;
    why = "";
    stream_total++;
    if (d.tag != tag_t'(k)) begin
      ok  = 0;
      why = $sformatf(" tag %0d", d.tag);
    end
    if (c.exp_err == AnyError && !is_stream_err(d.err)) begin
      ok  = 0;
      why = {why, $sformatf(" err %s, expected a stream error", d.err.name())};
    end else if (c.exp_err != AnyError && d.err != err_e'(c.exp_err)) begin
      ok  = 0;
      why = {why, $sformatf(" err %s, expected %s", d.err.name(), err_e'(c.exp_err))};
    end
    if (d.bytes_produced != c.out.size()) begin
      ok  = 0;
      why = {why, $sformatf(" produced %0d but %0d bytes sent", d.bytes_produced, c.out.size())};
    end
    if (c.exp_err == AnyError) begin
      // zlib's output before a damaged element need not match the design's
    end else if (c.out.size() > c.exp_out.size()) begin
      ok  = 0;
      why = {why, $sformatf(" %0d bytes out, zlib %0d", c.out.size(), c.exp_out.size())};
    end else begin
      foreach (c.out[i]) begin
        if (c.out[i] != c.exp_out[i]) begin
          ok  = 0;
          why = {why, $sformatf(" byte %0d differs", i)};
          break;
        end
      end
    end

    if (c.exp_err == ErrNone) begin
      if (c.out.size() != c.exp_out.size()) begin
        ok  = 0;
        why = {why, " output short"};
      end
      if (d.bytes_consumed != c.exp_consumed) begin
        ok  = 0;
        why = {why, $sformatf(" consumed %0d, expected %0d", d.bytes_consumed, c.exp_consumed)};
      end
      if (d.crc32 != c.exp_crc || d.adler32 != c.exp_adler) begin
        ok  = 0;
        why = {why, $sformatf(" running checksums %h %h, expected %h %h", d.crc32, d.adler32,
                              c.exp_crc, c.exp_adler)};
      end
      if (d.stream.total_len != c.exp_end.total_len) begin
        ok  = 0;
        why = {why, $sformatf(" total %0d", d.stream.total_len)};
      end
      if (c.stream.more && d.stream != c.exp_end) begin
        ok  = 0;
        why = {why, $sformatf(" context: history %0d bytes %h, ended %0d, bits %0d %h; expected"
                              , d.stream.hist_len, d.stream.hist_adler32, d.stream.ended,
                              d.stream.bit_count, d.stream.bits)};
        why = {why, $sformatf(" %0d bytes %h, ended %0d, bits %0d %h", c.exp_end.hist_len,
                              c.exp_end.hist_adler32, c.exp_end.ended, c.exp_end.bit_count,
                              c.exp_end.bits)};
      end
    end else begin
      if (c.exp_err == ErrTruncated && d.bytes_consumed != c.src.size()) begin
        ok  = 0;
        why = {why, $sformatf(" truncated with consumed %0d", d.bytes_consumed)};
      end
      if (c.exp_err inside {ErrCtx, ErrDictRead} && c.out.size() != 0) begin
        ok  = 0;
        why = {why, " output before the history check"};
      end
    end
    if (ok) stream_match++;
    report(c, d, ok, why);
  endfunction

  // Bytes a save must send: none once the job has failed, except when the save itself fails.
  // A damaged stream may fail before or after the save, so its length is not known (-1).
  function automatic int save_want(int k);
    if (cases[k].exp_err == AnyError) return -1;
    if (cases[k].exp_err == ErrNone || cases[k].save_damaged) return int'(cases[k].exp_end.hist_len);
    return 0;
  endfunction

  // Saves: each request is checked against the jobs with save in order, and its bytes against
  // the model's history
  int ctx_pos;
  int ctx_lens[$];
  int ctx_requests;
  int ctx_bytes;
  longint save_cycles;
  longint save_bytes;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      ctx_req_ready <= !stall();
      ctx_ready     <= !stall();
    end
    if (rst_ni && ctx_req_valid && ctx_req_ready) begin
      int k;
      int want;
      ctx_requests++;
      if (ctx_expect.size() == 0) begin
        fails++;
        $display("FAIL save request for tag %0d with no save job", ctx_req.tag);
      end else begin
        k    = ctx_expect.pop_front();
        want = save_want(k);
        if (ctx_req.tag != tag_t'(k) || ctx_req.addr != cases[k].stream.ctx_addr ||
            (want >= 0 && int'(ctx_req.len) != want)) begin
          fails++;
          $display("FAIL save request of %s: tag %0d addr %h len %0d, expected %0d bytes",
                   cases[k].name, ctx_req.tag, ctx_req.addr, ctx_req.len, want);
        end
        ctx_open.push_back(k);
        ctx_lens.push_back(int'(ctx_req.len));
      end
    end
    if (rst_ni && ctx_valid && ctx_ready) begin
      if (ctx_open.size() == 0) begin
        fails++;
        $display("FAIL save beat with no request");
      end else begin
        int k;
        k = ctx_open[0];
        for (int i = 0; i < int'(ctx_beat.nbytes) && cases[k].exp_err == ErrNone; i++) begin
          if (ctx_pos + i >= cases[k].exp_hist.size() ||
              ctx_beat.data[8*i+:8] != cases[k].exp_hist[ctx_pos+i]) begin
            fails++;
            $display("FAIL save of %s: byte %0d differs from the model", cases[k].name,
                     ctx_pos + i);
            break;
          end
        end
        if (!ctx_beat.last && ctx_beat.nbytes != BeatCntW'(BeatBytes)) begin
          fails++;
          $display("FAIL save of %s: short beat before the last", cases[k].name);
        end
        ctx_pos = ctx_pos + int'(ctx_beat.nbytes);
        ctx_bytes += int'(ctx_beat.nbytes);
        if (ctx_beat.last) begin
          if (ctx_pos != ctx_lens[0]) begin
            fails++;
            $display("FAIL save of %s: %0d bytes, %0d requested", cases[k].name, ctx_pos,
                     ctx_lens[0]);
          end
          ctx_pos = 0;
          void'(ctx_open.pop_front());
          void'(ctx_lens.pop_front());
        end
      end
    end
    if (rst_ni && u_dut.u_copy.u_save.rd_active_o) save_cycles++;
  end

  // Streams made with sync flushes and split at them, in every framing
  task automatic run_stream_flush();
    byte unsigned d    [];
    byte unsigned none [];
    byte unsigned s    [];
    byte unsigned full [];
    cut_t         cuts [$];
    int           first;
    string        fnames[3] = '{"raw", "zlib", "gzip"};

    first = cases.size();
    for (int f = 0; f < 3; f++) begin
      text_data(40000, d);
      stream_from($sformatf("sync4k_%s_text", fnames[f]), f, 6, 4096, ZSyncFlush, d, none, 0, s,
                  cuts, full);
      binary_data(20000 + 4096 * f, d);
      stream_from($sformatf("sync4k_%s_binary", fnames[f]), f, 6, 4096, ZSyncFlush, d, none, 0, s,
                  cuts, full);
    end
    $display("streams with a sync flush every 4 KiB: %0d jobs", cases.size() - first);
    run_stream_batch(first, 0);

    // Full histories and distances up to 32 KiB, from text that repeats far back
    first = cases.size();
    for (int f = 0; f < 3; f++) begin
      far_data(200000 + 9000 * f, d);
      stream_from($sformatf("sync64k_%s", fnames[f]), f, 6, 65536, ZSyncFlush, d, none, 0, s, cuts,
                  full);
    end
    save_cycles = 0;
    save_bytes  = ctx_bytes;
    $display("streams with a sync flush every 64 KiB: %0d jobs", cases.size() - first);
    run_stream_batch(first, 0);
    save_bytes = ctx_bytes - save_bytes;
    $display("history saves: %0d bytes in %0d read cycles, %5.2f bytes/cycle (16 wanted)",
             save_bytes, save_cycles, real'(save_bytes) / real'(save_cycles));
    if (real'(save_bytes) < 15.9 * real'(save_cycles)) begin
      fails++;
      $display("FAIL history saves below 16 bytes a cycle");
    end

    // The same under backpressure on every port
    first = cases.size();
    text_data(30000, d);
    stream_from("sync4k_zlib_stalls", 1, 6, 4096, ZSyncFlush, d, none, 0, s, cuts, full);
    far_data(140000, d);
    stream_from("sync64k_gzip_stalls", 2, 6, 65536, ZSyncFlush, d, none, 0, s, cuts, full);
    $display("sync-flush streams with stalls: %0d jobs", cases.size() - first);
    dict_delay = 30;
    run_stream_batch(first, 30);
    dict_delay = 0;
  endtask

  // Text whose lines repeat at distances of up to 32 KiB
  function automatic void far_data(int n, output byte unsigned d[]);
    text_data(n, d);
    for (int at = 40000; at + 300 < n; at += 997) begin
      int back;
      back = $urandom_range(16000, 32768);
      for (int i = 0; i < 250; i++) d[at+i] = d[at+i-back];
    end
  endfunction

  // Streams split at every block end, so that the jobs end within 7 bits after a block and the
  // next job starts with those bits. The first job of a zlib or gzip stream ends right after
  // its header.
  task automatic run_stream_blocks();
    byte unsigned d    [];
    byte unsigned dict [];
    byte unsigned none [];
    byte unsigned s    [];
    byte unsigned full [];
    cut_t         cuts [$];
    int           first;
    int           unaligned;
    int           consumed;
    int           levels [6] = '{1, 3, 5, 0, 9, 6};

    unaligned = 0;
    first     = cases.size();
    for (int k = 0; k < 6; k++) begin
      text_data(6000 + 3000 * k, d);
      stream_from($sformatf("blocks_%0d", k), k % 3, levels[k], 700 + 500 * k, ZBlock, d, none, 0,
                  s, cuts, full);
      foreach (cuts[i]) if (cuts[i].bits != 0) unaligned++;
    end

    // A dictionary in force carried into the history, raw and zlib with FDICT
    text_data(20000, dict);
    dict_data(dict, 12000, d);
    stream_from("blocks_dict_raw", 0, 6, 3000, ZBlock, d, dict, 0, s, cuts, full);
    text_data(3000, dict);
    dict_data(dict, 12000, d);
    stream_from("blocks_dict_zlib", 1, 6, 2500, ZBlock, d, dict, 0, s, cuts, full);

    // Full histories that end anywhere in a history word, so that the save wraps the ring and
    // reads the first line twice
    far_data(90000, d);
    stream_from("blocks_full", 1, 6, 5003, ZBlock, d, none, 0, s, cuts, full);

    // An empty job between two cuts passes the leftover bits and the history on unchanged
    text_data(8000, d);
    void'(deflate_flush(1, 6, 1200, ZBlock, d, none, s));
    void'(scan_stream(1, s, s.size(), none, full, consumed));
    read_cuts(cuts);
    for (int i = 1; i < cuts.size(); i++) begin
      if (cuts[i].bits != 0) begin
        cuts.insert(i, cuts[i]);
        break;
      end
    end
    add_stream("empty_job", 1, s, none, 0, cuts, full, consumed, 0);

    // The last job has more and meets the final block, and a whole stream in one more job
    text_data(9000, d);
    stream_from("final_more", 1, 6, 2000, ZBlock, d, none, 1, s, cuts, full);
    text_data(5000, d);
    void'(deflate_flush(2, 6, 100000, ZSyncFlush, d, none, s));
    void'(scan_stream(2, s, s.size(), none, full, consumed));
    cuts.delete();
    add_stream("final_more_whole", 2, s, none, 0, cuts, full, consumed, 1);
    $display("streams split at block ends: %0d jobs, %0d cuts inside a byte", cases.size() - first,
             unaligned);
    run_stream_batch(first, 0);
    if (unaligned == 0) begin
      fails++;
      $display("FAIL no cut left bits for the next job");
    end

    // A final block followed by other bytes in a more job
    first = cases.size();
    text_data(7000, d);
    void'(deflate_flush(1, 6, 3000, ZSyncFlush, d, none, s));
    read_cuts(cuts);
    s = new[s.size() + 5](s);
    foreach (s[i]) if (i >= s.size() - 5) s[i] = 8'ha5;
    void'(scan_stream(1, s, s.size(), none, full, consumed));
    add_stream("final_more_trailing", 1, s, none, 0, cuts, full, consumed, 1);
    run_stream_batch(first, 20);
  endtask

  // Bit flips in one job of a sync-flushed stream, against zlib's verdict on the stream up to
  // the job's end: a clean cut, a cut inside a block, the end of the stream or a damaged one
  task automatic run_stream_flips(int count);
    byte unsigned d    [];
    byte unsigned none [];
    byte unsigned s    [];
    byte unsigned bad  [];
    byte unsigned full [];
    byte unsigned part [];
    cut_t         cuts [$];
    cut_t         after[$];
    int           first;
    int           consumed;
    int           state;
    int           verdicts[4];

    first = cases.size();
    for (int k = 0; k < count; k++) begin
      int framing;
      int j;
      int in0;
      int in1;
      int exp_err;
      framing = k % 3;
      text_data($urandom_range(6000, 14000), d);
      void'(deflate_flush(framing, $urandom_range(1, 9), 2048, ZSyncFlush, d, none, s));
      read_cuts(cuts);
      void'(scan_stream(framing, s, s.size(), none, full, consumed));
      j   = $urandom_range(1, cuts.size() - 1);
      in0 = cuts[j-1].in;
      in1 = cuts[j].in;
      bad = s;
      for (int f = 0; f < $urandom_range(1, 3); f++) begin
        int at;
        at          = $urandom_range(in0 * 8, in1 * 8 - 1);
        bad[at/8] ^= byte'(1 << (at % 8));
      end
      state = scan_stream(framing, bad, in1, none, part, consumed);
      read_cuts(after);
      for (int i = 0; i < j; i++) begin
        add_stream_job($sformatf("flip_%0d_%0d", k, i), framing, s, none, 0, full, i == 0, 1,
                       (i == 0) ? 0 : cuts[i-1].in, cuts[i].in, 0, 0, (i == 0) ? 0 : cuts[i-1].out,
                       cuts[i].out, cuts[i].in - ((i == 0) ? 0 : cuts[i-1].in), 0);
      end
      if (state == 0) begin
        verdicts[0]++;
        add_stream_job($sformatf("flip_%0d_clean", k), framing, bad, none, 0, part, 0, 1, in0, in1,
                       0, after[after.size()-1].bits, cuts[j-1].out, part.size(), in1 - in0, 0);
      end else if (state == 1) begin
        verdicts[1]++;
        add_stream_job($sformatf("flip_%0d_final", k), framing, bad, none, 0, part, 0, 1, in0, in1,
                       0, 0, cuts[j-1].out, part.size(), consumed - in0, 1);
      end else begin
        exp_err = (state == -1) ? ErrTruncated : AnyError;
        verdicts[(state == -1) ? 2 : 3]++;
        add_stream_job($sformatf("flip_%0d_bad", k), framing, bad, none, 0, part, 0, 1, in0, in1, 0,
                       0, cuts[j-1].out, part.size(), 0, 0, exp_err);
      end
    end
    $display("bit flips in stream jobs: %0d clean cuts, %0d stream ends, %0d cut in a block, %0d damaged",
             verdicts[0], verdicts[1], verdicts[2], verdicts[3]);
    run_stream_batch(first, 10);
  endtask

  // Jobs that must fail: input ending inside a block or next to a cut, a history whose
  // Adler-32 is wrong, wrong seeds, and a distance into a dictionary that was never in force
  task automatic run_stream_errors();
    byte unsigned d    [];
    byte unsigned dict [];
    byte unsigned none [];
    byte unsigned s    [];
    byte unsigned full [];
    byte unsigned part [];
    cut_t         cuts [$];
    int           first;
    int           consumed;
    int           state;

    // Cuts moved off a block end by a byte either way, against zlib's verdict on the prefix
    first = cases.size();
    for (int k = 0; k < 8; k++) begin
      int at;
      int shift;
      int n;
      text_data(9000, d);
      if (k < 4) begin
        void'(deflate_flush(k % 3, 6, 2048, ZSyncFlush, d, none, s));
        read_cuts(cuts);
      end else begin
        void'(deflate_flush(k % 3, 1 + k, 1500, ZBlock, d, none, s));
        void'(scan_stream(k % 3, s, s.size(), none, full, consumed));
        read_cuts(cuts);
      end
      void'(scan_stream(k % 3, s, s.size(), none, full, consumed));
      at    = (cuts.size() > 2) ? 2 : cuts.size() - 1;
      shift = (k % 2 == 0) ? 1 : -1;
      n     = cuts[at].in + shift;
      state = scan_stream(k % 3, s, n, none, part, consumed);
      for (int j = 0; j < at; j++) begin
        add_stream_job($sformatf("cut_%0d_%0d", k, j), k % 3, s, none, 0, full, j == 0, 1,
                       (j == 0) ? 0 : cuts[j-1].in, cuts[j].in, (j == 0) ? 0 : cuts[j-1].bits,
                       cuts[j].bits, (j == 0) ? 0 : cuts[j-1].out, cuts[j].out,
                       cuts[j].in - ((j == 0) ? 0 : cuts[j-1].in), 0);
      end
      if (state != -1) $fatal(1, "zlib ends the cut prefix %0d cleanly (%0d)", k, state);
      add_stream_job($sformatf("cut_%0d_inside", k), k % 3, s, none, 0, full, at == 0, 1,
                     (at == 0) ? 0 : cuts[at-1].in, n, (at == 0) ? 0 : cuts[at-1].bits, 0,
                     (at == 0) ? 0 : cuts[at-1].out, full.size(), 0, 0, ErrTruncated);
    end

    // A cut in the middle of a long block
    text_data(30000, d);
    void'(deflate_flush(1, 6, 100000, ZSyncFlush, d, none, s));
    state = scan_stream(1, s, s.size() / 2, none, part, consumed);
    void'(scan_stream(1, s, s.size(), none, full, consumed));
    if (state != -1) $fatal(1, "zlib ends half a stream cleanly");
    add_stream_job("cut_mid_block", 1, s, none, 0, full, 1, 1, 0, s.size() / 2, 0, 0, 0,
                   full.size(), 0, 0, ErrTruncated);
    $display("streams cut off a block end: %0d jobs", cases.size() - first);
    run_stream_batch(first, 10);

    // A history whose Adler-32 differs from the context's, with and without a read error
    first = cases.size();
    text_data(12000, d);
    void'(deflate_flush(1, 6, 4096, ZSyncFlush, d, none, s));
    read_cuts(cuts);
    void'(scan_stream(1, s, s.size(), none, full, consumed));
    add_stream_job("ctx_first", 1, s, none, 0, full, 1, 1, 0, cuts[0].in, 0, 0, 0, cuts[0].out,
                   cuts[0].in, 0);
    for (int k = 0; k < 3; k++) begin
      add_stream_job($sformatf("ctx_wrong_%0d", k), 1, s, none, 0, full, 0, k != 1, cuts[0].in,
                     cuts[1].in, 0, 0, cuts[0].out, cuts[1].out, 0, 0, ErrCtx);
      cases[$].stream.hist_adler32 ^= 32'h0001_0000 << k;
    end
    add_stream_job("ctx_wrong_read_error", 1, s, none, 0, full, 0, 1, cuts[0].in, cuts[1].in, 0, 0,
                   cuts[0].out, cuts[1].out, 0, 0, ErrDictRead);
    cases[$].stream.hist_adler32 ^= 32'h1;
    cases[$].dict_fail = 1'b1;
    add_stream_job("ctx_right_after", 1, s, none, 0, full, 0, 1, cuts[0].in, cuts[1].in, 0, 0,
                   cuts[0].out, cuts[1].out, cuts[1].in - cuts[0].in, 0);
    part = '{8'h03, 8'h00};
    add_stream_job("ctx_empty_history", 0, part, none, 0, none, 0, 0, 0, 2, 0, 0, 0, 0, 2, 0,
                   ErrCtx);
    cases[$].stream.hist_adler32 = 32'h2;

    // Wrong seeds fail the trailer of the last job
    add_stream_job("seed_wrong_adler", 1, s, none, 0, full, 0, 0, cuts[cuts.size()-1].in, s.size(),
                   0, 0, cuts[cuts.size()-1].out, full.size(), 0, 1, ErrChecksum);
    cases[$].stream.adler32 ^= 32'h4;
    text_data(12000, d);
    void'(deflate_flush(2, 6, 4096, ZSyncFlush, d, none, s));
    read_cuts(cuts);
    void'(scan_stream(2, s, s.size(), none, full, consumed));
    add_stream_job("seed_wrong_crc", 2, s, none, 0, full, 0, 0, cuts[cuts.size()-1].in, s.size(),
                   0, 0, cuts[cuts.size()-1].out, full.size(), 0, 1, ErrChecksum);
    cases[$].stream.crc32 ^= 32'h8;
    add_stream_job("seed_wrong_total", 2, s, none, 0, full, 0, 0, cuts[cuts.size()-1].in, s.size(),
                   0, 0, cuts[cuts.size()-1].out, full.size(), 0, 1, ErrIsize);
    cases[$].stream.total_len += 64'h1_0000_0000 - 64'd3;
    add_stream_job("seed_wrap_total", 2, s, none, 0, full, 0, 0, cuts[cuts.size()-1].in, s.size(),
                   0, 0, cuts[cuts.size()-1].out, full.size(), s.size() - cuts[cuts.size()-1].in,
                   1);
    cases[$].stream.total_len += 64'h3_0000_0000;
    cases[$].exp_end.total_len += 64'h3_0000_0000;
    $display("history checks and seeds: %0d jobs", cases.size() - first);
    run_stream_batch(first, 10);

    // A zlib stream without FDICT given a dictionary: the dictionary is not history, so a later
    // job may not reach into it, while a distance within the output passes
    first = cases.size();
    text_data(1024, dict);
    for (int k = 0; k < 2; k++) begin
      bit_writer    w;
      block_coder   fc;
      byte unsigned raw [];
      byte unsigned data[];
      string        name;
      name = (k == 0) ? "unused_dict_reach" : "unused_dict_within";
      fc   = fixed_coder();
      w    = new();
      w.put(0, 1);
      w.put(1, 2);
      for (int i = 0; i < 40; i++) fc.lit(w, $urandom_range(0, 255));
      fc.eob(w);
      w.put(1, 1);
      w.put(1, 2);
      for (int i = 0; i < 10; i++) fc.lit(w, $urandom_range(0, 255));
      fc.match(w, 10, (k == 0) ? 60 : 50);
      fc.eob(w);
      w.get(raw);
      state = inflate_bytes(0, raw, 100, data, consumed);
      if ((k == 0) != (state < 0)) $fatal(1, "zlib's verdict on %s is %0d", name, state);
      if (k == 0) begin
        data = new[60];
        foreach (data[i]) data[i] = 8'h00;
      end
      zlib_wrap(raw, data, 8'h78, 8'h80, s);
      state = scan_stream(1, s, s.size(), dict, full, consumed);
      read_cuts(cuts);
      if ((k == 0) != (state < -1) || cuts.size() < 2) begin
        $fatal(1, "zlib's scan of %s is %0d with %0d cuts", name, state, cuts.size());
      end
      add_stream_job({name, "_0"}, 1, s, dict, 0, full, 1, 1, 0, cuts[1].in, 0, cuts[1].bits, 0,
                     cuts[1].out, cuts[1].in, 0);
      add_stream_job({name, "_1"}, 1, s, dict, 0, full, 0, 0, cuts[1].in, s.size(), cuts[1].bits,
                     0, cuts[1].out, full.size(), s.size() - cuts[1].in, 1,
                     (k == 0) ? ErrDistTooFar : ErrNone);
    end
    $display("distances into a dictionary not in force: %0d jobs", cases.size() - first);
    run_stream_batch(first, 0);

    // Distances of exactly 32,768 into a full history
    first = cases.size();
    random_data(32768, dict);
    reach_stream(0, 258, 32768, part);
    add_cont_raw("cont_reach_first", dict, part);
    reach_stream(100, 258, 32768, part);
    add_cont_raw("cont_reach_full", dict, part);
    run_stream_batch(first, 0);

    // History errors that only the save reads: stored blocks have no matches, and the error is
    // injected into the first history word of the job, which is run alone
    for (int k = 1; k <= 2; k++) begin
      int corrected;
      int last;
      text_data(3000, d);
      void'(deflate_flush(0, 0, 1000, ZSyncFlush, d, none, s));
      read_cuts(cuts);
      void'(scan_stream(0, s, s.size(), none, full, consumed));
      last  = cuts.size() - 1;
      first = cases.size();
      add_stream_job((k == 1) ? "save_ecc_single" : "save_ecc_double", 0, s, none, 0, full, 1, 1,
                     0, cuts[last].in, 0, 0, 0, cuts[last].out, cuts[last].in, 0,
                     (k == 1) ? ErrNone : ErrEccUncorr);
      cases[first].inject       = k;
      cases[first].save_damaged = (k == 2);
      corrected                 = ecc_corrected;
      run_stream_batch(first, 0);
      if (k == 1 && ecc_corrected == corrected) begin
        fails++;
        $display("FAIL the save read a corrected word without an event");
      end
    end
  endtask
