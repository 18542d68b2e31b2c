// Job scoreboard

class abz_scoreboard;
  abz_mem_model mem;

  // Expected jobs by testbench ID
  abz_job expected[int unsigned];

  // Totals
  int unsigned jobs_checked = 0;
  int unsigned jobs_failed = 0;
  int unsigned stray_records = 0;
  int unsigned model_compared = 0;
  int unsigned model_not_run = 0;
  int unsigned inflate_checked = 0;
  int unsigned verdict_total = 0;
  int unsigned verdict_miss = 0;
  string verdict_misses[$];

  int unsigned streams_checked = 0;
  int unsigned dict_jobs = 0;
  int unsigned dict_inflated = 0;
  int unsigned dict_model_compared = 0;

  // Deep compress jobs
  int unsigned deep_jobs = 0;
  int unsigned deep_inflated = 0;
  int unsigned deep_model_compared = 0;
  int unsigned deep_headers = 0;

  // Stream jobs
  int unsigned stream_jobs = 0;
  int unsigned ctx_checked = 0;
  int unsigned streams_inflated = 0;

`ifndef ABZ_TB_NO_MODEL
  abz_model_pkg::abz_deflate_model model;
  abz_model_pkg::abz_stream_checker stream_check;

  // Predictions of stream jobs not yet completed, and the compress streams seen from their
  // first job, by stream number
  typedef struct {
    abz_job job;
    abz_model_pkg::abz_stream_job step;
  } stream_entry_t;
  stream_entry_t stream_pending[$];
  byte_q_t stream_out[int unsigned];
  byte_q_t stream_src[int unsigned];
  bytes_t stream_dict[int unsigned];
`endif

  function new(abz_mem_model mem);
    this.mem = mem;
`ifndef ABZ_TB_NO_MODEL
    model = new();
    stream_check = new();
`endif
  endfunction

  function void expect_job(abz_job job);
    expected[job.uid] = job;
    allow_stream(job);
  endfunction

  // The context buffers of a job that runs: a more job writes its save, and a cont job reads its
  // state block and history through the dictionary client of its direction
  function void allow_stream(abz_job job);
    longint unsigned ctx_in;
    int id_mask;
    if (job.expect_kind == abz_job::ExpectErr &&
        (job.expect_err == ErrDescField || job.expect_err == ErrDescOpcode)) return;
    if (job.desc.flags.more && job.desc.ctx_out_addr != 0) begin
      mem.allow_ctx(job.uid, job.qid, job.desc.ctx_out_addr, job.opcode,
                    $sformatf("the context of job %0d", job.uid));
    end
    if (job.desc.flags.cont && job.desc.load_addr != 0) begin
      ctx_in = job.desc.load_addr;
      if (job.opcode == OpDecompress) id_mask = 1 << RdIdDecDict;
      else if (job.verify) id_mask = (1 << RdIdCompSrc) | (1 << RdIdDecDict);
      else id_mask = 1 << RdIdCompSrc;
      mem.allow_read(ctx_in, CtxStateBytes);
      mem.allow_dict_read(ctx_in + CtxStateBytes, CtxHistBytes, id_mask,
                          $sformatf("the history loaded by job %0d", job.uid));
    end
  endfunction

`ifndef ABZ_TB_NO_MODEL
  // Check a job of a stream against the model's prediction. Call it before the job is
  // submitted. With set_expect the job's expected outcome is taken from the prediction, and
  // a test that injects an error sets it afterwards.
  function void expect_stream(abz_job job, abz_model_pkg::abz_stream_job step,
                              bit set_expect = 1);
    stream_entry_t entry;
    entry.job  = job;
    entry.step = step;
    stream_pending.push_back(entry);
    if (!set_expect) return;
    if (step.err_any) begin
      job.expect_kind = abz_job::ExpectAnyErr;
    end else if (step.err != ErrNone) begin
      job.expect_kind = abz_job::ExpectErr;
      job.expect_err  = step.err;
    end else begin
      job.expect_kind = abz_job::ExpectOk;
    end
  endfunction

  // Take the prediction of a job, null for a job outside every stream
  function abz_model_pkg::abz_stream_job take_step(abz_job job);
    foreach (stream_pending[i]) begin
      if (stream_pending[i].job == job) begin
        abz_model_pkg::abz_stream_job step = stream_pending[i].step;
        stream_pending.delete(i);
        return step;
      end
    end
    return null;
  endfunction

  // Record, output and saved context of a stream job that succeeded
  function void check_stream_job(abz_job job, cqe_t cqe, abz_model_pkg::abz_stream_job step);
    longint diff;
    bytes_t expected_out;
    if (step.err != ErrNone || step.err_any) return;
    if (cqe.bytes_consumed != step.bytes_consumed) fail(job, $sformatf("bytes_consumed %0d, expected %0d", cqe.bytes_consumed, step.bytes_consumed));
    if (cqe.bytes_produced != step.bytes_produced) fail(job, $sformatf("bytes_produced %0d, expected %0d", cqe.bytes_produced, step.bytes_produced));
    if (cqe.crc32 != step.crc32) fail(job, $sformatf("running crc32 0x%08h, expected 0x%08h", cqe.crc32, step.crc32));
    if (cqe.adler32 != step.adler32) fail(job, $sformatf("running adler32 0x%08h, expected 0x%08h", cqe.adler32, step.adler32));

    // Output bytes
    expected_out = step.out;
    diff = abz_first_diff(job.out, expected_out);
    if (diff >= 0) begin
      string dir;
      if ($value$plusargs("DUMP_DIR=%s", dir)) begin
        write_file($sformatf("%s/job%0d_out.bin", dir, job.uid), job.out);
        write_file($sformatf("%s/job%0d_model.bin", dir, job.uid), expected_out);
      end
      fail(job, $sformatf("%s differs from the model at byte %0d (engine %0d, model %0d bytes)",
                          job.opcode == OpCompress ? "stream" : "output", diff, job.out.size(), expected_out.size()));
    end
    if (job.opcode == OpCompress) begin
      model_compared++;
      if (job.effort != 0) deep_model_compared++;
      check_level(job, job.out);
    end else begin
      inflate_checked++;
    end

    if (step.saves()) check_saved_ctx(job, step);
    if (job.opcode == OpCompress) add_to_stream(job, step);
  endfunction

  // Saved context in memory against the model
  function void check_saved_ctx(abz_job job, abz_model_pkg::abz_stream_job step);
    abz_model_pkg::abz_ctx seen;
    bytes_t area;
    string difference;
    longint unsigned length;
    longint unsigned start;
    seen = new();
    mem.read_bytes(job.desc.ctx_out_addr, CtxBytes, area);
    seen.from_area(area);
    difference = seen.diff(step.ctx_out);
    if (difference != "") fail(job, {"saved context: ", difference});
    length = step.ctx_out.history.size();
    start = job.desc.ctx_out_addr + CtxBytes - length;
    if (mem.ctx_state_bytes(job.uid) != CtxStateBytes) fail(job, $sformatf("%0d state block bytes written", mem.ctx_state_bytes(job.uid)));
    if (mem.ctx_history_bytes(job.uid) != length) fail(job, $sformatf("%0d history bytes written, expected %0d", mem.ctx_history_bytes(job.uid), length));
    if (length != 0 && mem.ctx_history_low(job.uid) != start) fail(job, $sformatf("history written from 0x%0h, expected 0x%0h", mem.ctx_history_low(job.uid), start));
    ctx_checked++;
  endfunction

  // Join the jobs of a compress stream and inflate it whole after its last job
  function void add_to_stream(abz_job job, abz_model_pkg::abz_stream_job step);
    int unsigned id = step.stream_id;
    bytes_t whole;
    bytes_t source;
    bytes_t inflated;
    byte_q_t checked;
    int rc;
    int consumed;
    longint diff;
    if (!stream_out.exists(id)) begin
      if (step.cont) return;
      stream_out[id] = {};
      stream_src[id] = {};
      stream_dict[id] = step.dict;
    end
    foreach (job.out[i]) stream_out[id].push_back(job.out[i]);
    foreach (job.src[i]) stream_src[id].push_back(job.src[i]);
    if (step.more) return;

    whole = stream_out[id];
    source = stream_src[id];
    rc = abz_zlib_dpi_pkg::inflate_bytes_dict(int'(step.framing), stream_dict[id], whole, source.size() + 64, inflated, consumed);
    diff = abz_first_diff(inflated, source);
    if (rc < 0 || diff >= 0 || consumed != whole.size()) begin
      fail(job, $sformatf("zlib inflates the whole stream %0d to %0d of %0d bytes (rc %0d, first difference %0d, consumed %0d of %0d)",
                          id, inflated.size(), source.size(), rc, diff, consumed, whole.size()));
    end
    if (!stream_check.check(whole, int'(step.framing), checked, stream_dict[id])) begin
      foreach (stream_check.errors[i]) fail(job, {"whole stream check: ", stream_check.errors[i]});
    end
    streams_checked++;
    streams_inflated++;
    stream_out.delete(id);
    stream_src.delete(id);
    stream_dict.delete(id);
  endfunction
`endif

  // Whether a read beat of the job's state block drew an injected error while the job was queued
  function bit state_read_failed(abz_job job);
    longint unsigned first;
    first = job.desc.load_addr & ~64'h1f;
    for (longint unsigned beat = first; beat < first + CtxStateBytes; beat += 32) begin
      if (mem.failed_beat_cycle.exists(beat) && mem.failed_beat_cycle[beat] >= job.submit_cycle) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Context traffic of a stream job that failed or did not run
  function void check_stream_failure(abz_job job, cqe_t cqe, bit no_datapath);
    // Only a state block write that itself drew an error may leave a failed job's state block
    // written, and the job then fails with DST_WRITE
    if (mem.ctx_state_bytes(job.uid) != 0 && !(cqe.err == ErrDstWrite && mem.ctx_state_failed(job.uid))) begin
      fail(job, $sformatf("%0d state block bytes written by a job that failed with %s", mem.ctx_state_bytes(job.uid), abz_err_name(cqe.err)));
    end
    if (cqe.err == ErrCtx && mem.bytes_of(job.uid) != 0) fail(job, $sformatf("%0d output bytes written by a job that failed with CTX", mem.bytes_of(job.uid)));
    if (no_datapath || cqe.err == ErrDescField || cqe.err == ErrDescOpcode) begin
      if (mem.ctx_history_bytes(job.uid) != 0) fail(job, $sformatf("%0d history bytes written by a job that did not enter its datapath", mem.ctx_history_bytes(job.uid)));
      if (mem.bytes_of(job.uid) != 0) fail(job, $sformatf("%0d output bytes written by a job that did not enter its datapath", mem.bytes_of(job.uid)));
    end
    if (no_datapath && cqe.err == ErrCtx &&
        (cqe.bytes_consumed != 0 || cqe.bytes_produced != 0 || cqe.crc32 != 0 || cqe.adler32 != 0)) begin
      fail(job, "state block CTX record with non-zero counts or checksums");
    end
  endfunction

  function void forget(abz_job job);
    if (expected.exists(job.uid)) expected.delete(job.uid);
  endfunction

  // Write a failing job's source and expected output for a unit-level repeat
  function void dump(abz_job job);
    string dir;
    if (!$value$plusargs("DUMP_DIR=%s", dir)) return;
    write_file($sformatf("%s/job%0d_src.bin", dir, job.uid), job.src);
    write_file($sformatf("%s/job%0d_plain.bin", dir, job.uid), job.plain);
    $display("  dumped to %s/job%0d_src.bin and job%0d_plain.bin", dir, job.uid, job.uid);
    if (job.dict_buf != null) begin
      write_file($sformatf("%s/job%0d_dict.bin", dir, job.uid), job.dict);
      $display("  dictionary dumped to %s/job%0d_dict.bin", dir, job.uid);
    end
  endfunction

  function void write_file(string path, const ref bytes_t data);
    int fd;
    fd = $fopen(path, "wb");
    if (fd == 0) return;
    foreach (data[i]) $fwrite(fd, "%c", data[i]);
    $fclose(fd);
  endfunction

  function void fail(abz_job job, string msg);
    if (job.passed) begin
      dump(job);
      jobs_failed++;
      $display("  record: err %s, consumed %0d, produced %0d, crc32 0x%08h, adler32 0x%08h, sq_head %0d",
               abz_err_name(job.cqe.err), job.cqe.bytes_consumed, job.cqe.bytes_produced,
               job.cqe.crc32, job.cqe.adler32, job.cqe.sq_head);
    end
    job.passed = 0;
    abz_error($sformatf("%s: %s", job.describe(), msg));
  endfunction

  // Code and distance invariants of a compressed stream, if the model is built in
  function bit check_stream(abz_job job, const ref bytes_t stream);
`ifndef ABZ_TB_NO_MODEL
    byte_q_t out;
    bit good;
    if (job.dict_buf == null) good = stream_check.check(stream, int'(job.framing), out);
    else good = stream_check.check(stream, int'(job.framing), out, job.dict);
    if (!good) begin
      foreach (stream_check.errors[i]) fail(job, {"stream check: ", stream_check.errors[i]});
    end
    streams_checked++;
    return 1;
`else
    return 0;
`endif
  endfunction

  // Expected compressed stream, if the reference model is built in
  function bit model_stream(const ref bytes_t data, input framing_e framing, ref bytes_t stream,
                            input int unsigned effort = 0);
`ifndef ABZ_TB_NO_MODEL
    byte_q_t out;
    bytes_t none;
    model.compress(data, int'(framing), out, none, effort);
    stream = new[out.size()];
    foreach (out[i]) stream[i] = out[i];
    return 1;
`else
    return 0;
`endif
  endfunction

  // Expected compressed stream with a preset dictionary
  function bit model_stream_dict(const ref bytes_t data, input framing_e framing, const ref bytes_t dict,
                                 ref bytes_t stream, input int unsigned effort = 0);
`ifndef ABZ_TB_NO_MODEL
    byte_q_t out;
    model.compress(data, int'(framing), out, dict, effort);
    stream = new[out.size()];
    foreach (out[i]) stream[i] = out[i];
    return 1;
`else
    return 0;
`endif
  endfunction

  // Inflate with zlib, returning its length or a negative code
  function int zlib_inflate(input framing_e framing, const ref bytes_t src, input int unsigned cap,
                            ref bytes_t out, output int consumed);
    return abz_zlib_dpi_pkg::inflate_bytes(int'(framing), src, cap, out, consumed);
  endfunction

  // Inflate with the job's dictionary, if it names one
  function int zlib_inflate_job(abz_job job, const ref bytes_t src, input int unsigned cap, ref bytes_t out,
                                output int consumed);
    if (job.dict_buf == null) return zlib_inflate(job.framing, src, cap, out, consumed);
    dict_inflated++;
    return abz_zlib_dpi_pkg::inflate_bytes_dict(int'(job.framing), job.dict, src, cap, out, consumed);
  endfunction

  // One record arrived for a job
  function void complete(abz_job job, cqe_t cqe);
    job.records++;
    job.cqe = cqe;
    job.done = 1;
    if (job.records > 1) begin
      fail(job, "second completion record");
      return;
    end
    if (!expected.exists(job.uid)) begin
      fail(job, "record for a job that was not expected");
      return;
    end
    expected.delete(job.uid);
    jobs_checked++;
    if (job.dict_buf != null) dict_jobs++;
    if (job.opcode == OpCompress && job.effort != 0) deep_jobs++;
    job.passed = 1;
    check(job, cqe);
  endfunction

  function void check(abz_job job, cqe_t cqe);
    bit want_ok;
    bytes_t zlib_out;
    int zlib_rc;
    int zlib_consumed;
    bit stream_job;
    bit no_datapath;
`ifndef ABZ_TB_NO_MODEL
    abz_model_pkg::abz_stream_job step;
    step = take_step(job);
    stream_job = step != null;
    no_datapath = stream_job && !step.enters_datapath;
`else
    stream_job = 0;
    no_datapath = 0;
`endif
    if (job.desc.flags.cont || job.desc.flags.more) stream_jobs++;

    // A failed read of the state block stops a cont job before its datapath
    if (job.desc.flags.cont && cqe.err == ErrDictRead && state_read_failed(job)) no_datapath = 1;

    // Identity fields
    if (cqe.job_id != job.job_id) fail(job, $sformatf("job_id 0x%08h, expected 0x%08h", cqe.job_id, job.job_id));
    if (cqe.opcode != job.desc.opcode) fail(job, $sformatf("opcode 0x%02h, expected 0x%02h", cqe.opcode, job.desc.opcode));
    if (cqe.qid != job.qid) fail(job, $sformatf("qid %0d, expected %0d", cqe.qid, job.qid));
    if (cqe.reserved_st != 0 || cqe.reserved_mid != 0 || cqe.reserved_hi != 0) fail(job, "reserved record bits set");
    if (cqe.sq_head != job.sq_next) fail(job, $sformatf("sq_head %0d, expected %0d", cqe.sq_head, job.sq_next));

    // Verdict
    case (job.expect_kind)
      abz_job::ExpectOk: want_ok = 1;
      abz_job::ExpectErr, abz_job::ExpectAnyErr: want_ok = 0;
      abz_job::ExpectOkOrErr: want_ok = cqe.err == ErrNone;
      default: begin
        // A piece of a stream is judged by the stream model, which asks zlib from the context
`ifndef ABZ_TB_NO_MODEL
        if (stream_job) begin
          zlib_rc = (step.err == ErrNone && !step.err_any) ? step.out.size() : abz_zlib_dpi_pkg::ZlibDataError;
        end else begin
          zlib_rc = zlib_inflate_job(job, job.src, job.dst_buf.len, zlib_out, zlib_consumed);
        end
`else
        zlib_rc = zlib_inflate_job(job, job.src, job.dst_buf.len, zlib_out, zlib_consumed);
`endif
        want_ok = zlib_rc >= 0;
        verdict_total++;
        if (want_ok != (cqe.err == ErrNone)) begin
          string line;
          verdict_miss++;
          line = $sformatf("%s: zlib %s (rc %0d), engine %s", job.describe(),
                           abz_pick(want_ok, "accepts", "rejects"), zlib_rc, abz_err_name(cqe.err));
          verdict_misses.push_back(line);
          if (job.soft_verdict) begin
            $display("VERDICT MISS: %s", line);
            return;
          end
          fail(job, line);
          return;
        end
      end
    endcase

    if ((job.expect_kind == abz_job::ExpectErr || job.expect_kind == abz_job::ExpectOkOrErr) &&
        cqe.err != ErrNone && cqe.err != job.expect_err) begin
      fail(job, $sformatf("error %s, expected %s", abz_err_name(cqe.err), abz_err_name(job.expect_err)));
    end
    if (job.expect_kind == abz_job::ExpectErr && cqe.err == ErrNone) fail(job, $sformatf("succeeded, expected %s", abz_err_name(job.expect_err)));
    if (job.expect_kind == abz_job::ExpectAnyErr && cqe.err == ErrNone) fail(job, "succeeded, expected an error");
    if (job.expect_kind == abz_job::ExpectOk && cqe.err != ErrNone) fail(job, $sformatf("failed with %s", abz_err_name(cqe.err)));

    // Bytes that reached the destination
    if (cqe.err == ErrNone && job.dst_buf != null && mem.bytes_of(job.uid) != cqe.bytes_produced) begin
      fail(job, $sformatf("%0d bytes written to the destination, bytes_produced %0d", mem.bytes_of(job.uid), cqe.bytes_produced));
    end
    if (cqe.err == ErrDstOverflow && mem.bytes_of(job.uid) != job.desc.dst_len) begin
      fail(job, $sformatf("overflow with %0d bytes written, expected dst_len %0d", mem.bytes_of(job.uid), job.desc.dst_len));
    end
    if (job.opcode == OpNop || cqe.err == ErrDescOpcode || cqe.err == ErrDescField) begin
      if (mem.bytes_of(job.uid) != 0) fail(job, $sformatf("%0d bytes written by a job that does not run", mem.bytes_of(job.uid)));
    end

    // A decompress job whose dictionary failed never reaches its first output byte
    if (cqe.err == ErrDictRead && job.opcode == OpDecompress) begin
      if (mem.bytes_of(job.uid) != 0) fail(job, $sformatf("%0d bytes written by a decompress job with DICT_READ", mem.bytes_of(job.uid)));
    end
    if (cqe.err == ErrDictRead && job.dict_buf == null && !job.desc.flags.cont) fail(job, "DICT_READ for a job without a dictionary");

    // Where the output of an unexpected failure first went wrong
    if (cqe.err != ErrNone && job.expect_kind == abz_job::ExpectOk && job.opcode == OpDecompress) begin
      bytes_t written;
      longint diff;
      job.dst_buf.get(mem, cqe.bytes_produced <= job.dst_buf.len ? cqe.bytes_produced : job.dst_buf.len, written);
      diff = abz_first_diff(written, job.plain);
      if (diff >= 0 && diff < written.size()) $display("  first wrong output byte at %0d of %0d written", diff, written.size());
      else $display("  the %0d bytes written match the expected output", written.size());
    end

    // Fields of a failed job
    if (cqe.err != ErrNone) begin
      if (job.desc.flags.cont || job.desc.flags.more) check_stream_failure(job, cqe, no_datapath);
      if (cqe.bytes_produced > job.desc.dst_len) fail(job, $sformatf("bytes_produced %0d past dst_len %0d", cqe.bytes_produced, job.desc.dst_len));
      if (cqe.err == ErrDstOverflow && cqe.bytes_produced != job.desc.dst_len) begin
        fail(job, $sformatf("overflow with bytes_produced %0d, expected dst_len %0d", cqe.bytes_produced, job.desc.dst_len));
      end
      if ((cqe.err == ErrDescOpcode || cqe.err == ErrDescField) &&
          (cqe.bytes_consumed != 0 || cqe.bytes_produced != 0 || cqe.crc32 != 0 || cqe.adler32 != 0)) begin
        fail(job, "invalid descriptor record with non-zero counts or checksums");
      end
      return;
    end
    if (job.opcode == OpNop) begin
      if (cqe.bytes_consumed != 0 || cqe.bytes_produced != 0 || cqe.crc32 != 0 || cqe.adler32 != 0) begin
        fail(job, "no-operation record with non-zero counts or checksums");
      end
      return;
    end

    // Output of a good job
    if (cqe.bytes_produced > job.dst_buf.len) begin
      fail(job, $sformatf("bytes_produced %0d past dst_len %0d", cqe.bytes_produced, job.dst_buf.len));
      return;
    end
    job.dst_buf.get(mem, cqe.bytes_produced, job.out);
`ifndef ABZ_TB_NO_MODEL
    if (stream_job) begin
      check_stream_job(job, cqe, step);
      return;
    end
`endif
    if (job.desc.flags.cont || job.desc.flags.more) begin
      fail(job, "stream job without a prediction from the model");
      return;
    end
    if (job.opcode == OpCompress) check_compress(job, cqe);
    else check_decompress(job, cqe, zlib_out, zlib_consumed);
  endfunction

  // Check FLEVEL of a zlib header and XFL of a gzip header against the effort. The expected
  // bytes come from the table of the specification, not from the model.
  function void check_level(abz_job job, const ref bytes_t out);
    byte unsigned zlib_second[5] = '{8'h05, 8'h43, 8'h81, 8'hde, 8'hde};
    byte unsigned zlib_dict_second[5] = '{8'h24, 8'h62, 8'ha0, 8'hfd, 8'hfd};
    byte unsigned gzip_xfl[5] = '{8'h04, 8'h00, 8'h00, 8'h00, 8'h02};
    byte unsigned want;
    if (job.cont || job.effort > EffortMax) return;
    if (job.framing == FrameZlib && out.size() >= 2) begin
      want = job.dict_buf != null ? zlib_dict_second[job.effort] : zlib_second[job.effort];
      if (out[0] != 8'h68 || out[1] != want) begin
        fail(job, $sformatf("zlib header %02h %02h at effort %0d, expected 68 %02h", out[0], out[1], job.effort, want));
      end
      if (job.effort != 0) deep_headers++;
    end
    if (job.framing == FrameGzip && out.size() >= 10) begin
      if (out[8] != gzip_xfl[job.effort]) begin
        fail(job, $sformatf("gzip XFL %02h at effort %0d, expected %02h", out[8], job.effort, gzip_xfl[job.effort]));
      end
      if (job.effort != 0) deep_headers++;
    end
  endfunction

  function void check_compress(abz_job job, cqe_t cqe);
    bytes_t inflated;
    bytes_t stream;
    int rc;
    int consumed;
    longint diff;
    if (cqe.bytes_consumed != job.src.size()) fail(job, $sformatf("bytes_consumed %0d, expected %0d", cqe.bytes_consumed, job.src.size()));
    if (cqe.crc32 != abz_crc32(job.src)) fail(job, $sformatf("crc32 0x%08h, expected 0x%08h", cqe.crc32, abz_crc32(job.src)));
    if (cqe.adler32 != abz_adler32(job.src)) fail(job, $sformatf("adler32 0x%08h, expected 0x%08h", cqe.adler32, abz_adler32(job.src)));

    // Round trip through zlib, with the job's dictionary
    rc = zlib_inflate_job(job, job.out, job.src.size() + 64, inflated, consumed);
    inflate_checked++;
    if (job.effort != 0) deep_inflated++;
    if (rc < 0) begin
      fail(job, $sformatf("zlib cannot inflate the output (rc %0d, %0d bytes)", rc, job.out.size()));
    end else begin
      diff = abz_first_diff(inflated, job.src);
      if (diff >= 0) fail(job, $sformatf("inflated output differs from the source at byte %0d (%0d vs %0d bytes)", diff, inflated.size(), job.src.size()));
      if (consumed != job.out.size()) fail(job, $sformatf("zlib used %0d of %0d output bytes", consumed, job.out.size()));
    end

    check_level(job, job.out);

    // Code invariants, then the exact stream from the reference model
    if (job.skip_model) return;
    void'(check_stream(job, job.out));
    if (job.dict_buf == null) begin
      if (!model_stream(job.src, job.framing, stream, job.effort)) begin
        model_not_run++;
        return;
      end
    end else begin
      if (!model_stream_dict(job.src, job.framing, job.dict, stream, job.effort)) begin
        model_not_run++;
        return;
      end
      dict_model_compared++;
    end
    model_compared++;
    if (job.effort != 0) deep_model_compared++;
    diff = abz_first_diff(job.out, stream);
    if (diff >= 0) begin
      string dir;
      if ($value$plusargs("DUMP_DIR=%s", dir)) begin
        write_file($sformatf("%s/job%0d_out.bin", dir, job.uid), job.out);
        write_file($sformatf("%s/job%0d_model.bin", dir, job.uid), stream);
        $display("  engine and model streams dumped to %s/job%0d_out.bin and job%0d_model.bin", dir, job.uid, job.uid);
      end
      fail(job, $sformatf("stream differs from the reference model at byte %0d (engine %0d, model %0d bytes)", diff, job.out.size(), stream.size()));
    end
  endfunction

  function void check_decompress(abz_job job, cqe_t cqe, const ref bytes_t zlib_out, input int consumed);
    longint diff;
    if (job.expect_kind != abz_job::ExpectZlib) begin
      bytes_t expected_out;
      int rc;
      rc = zlib_inflate_job(job, job.src, job.dst_buf.len, expected_out, consumed);
      if (rc < 0) begin
        fail(job, $sformatf("engine accepts a stream that zlib rejects (rc %0d)", rc));
        return;
      end
      check_output(job, cqe, expected_out, consumed);
    end else begin
      check_output(job, cqe, zlib_out, consumed);
    end
  endfunction

  function void check_output(abz_job job, cqe_t cqe, const ref bytes_t expected_out, input int consumed);
    longint diff;
    inflate_checked++;
    diff = abz_first_diff(job.out, expected_out);
    if (diff >= 0) fail(job, $sformatf("output differs from zlib at byte %0d (%0d vs %0d bytes)", diff, job.out.size(), expected_out.size()));
    if (cqe.bytes_consumed != consumed) fail(job, $sformatf("bytes_consumed %0d, zlib consumed %0d", cqe.bytes_consumed, consumed));
    if (cqe.crc32 != abz_crc32(expected_out)) fail(job, $sformatf("crc32 0x%08h, expected 0x%08h", cqe.crc32, abz_crc32(expected_out)));
    if (cqe.adler32 != abz_adler32(expected_out)) fail(job, $sformatf("adler32 0x%08h, expected 0x%08h", cqe.adler32, abz_adler32(expected_out)));
  endfunction

  // Final counts; a job never completed is an error
  function void report();
    foreach (expected[uid]) abz_error($sformatf("%s: no completion record", expected[uid].describe()));
    abz_info($sformatf("scoreboard: %0d jobs checked, %0d failed, %0d inflated, %0d stream checks, %0d against the model, %0d stray records",
                       jobs_checked, jobs_failed, inflate_checked, streams_checked, model_compared, stray_records));
    if (model_not_run != 0) begin
      abz_info($sformatf("scoreboard: reference model comparison NOT RUN for %0d compress jobs (model not built in)", model_not_run));
    end
    if (dict_jobs != 0) begin
      abz_info($sformatf("scoreboard: %0d dictionary jobs checked, %0d zlib inflations with a dictionary, %0d streams against the model with a dictionary",
                         dict_jobs, dict_inflated, dict_model_compared));
    end
    if (deep_jobs != 0) begin
      abz_info($sformatf("scoreboard: %0d deep compress jobs checked, %0d inflated by zlib, %0d against the model, %0d framing headers checked",
                         deep_jobs, deep_inflated, deep_model_compared, deep_headers));
    end
    if (stream_jobs != 0) begin
      abz_info($sformatf("scoreboard: %0d stream jobs checked, %0d saved contexts against the model, %0d compress streams inflated whole",
                         stream_jobs, ctx_checked, streams_inflated));
    end
    if (verdict_total != 0) begin
      abz_info($sformatf("scoreboard: zlib verdict matched on %0d of %0d streams", verdict_total - verdict_miss, verdict_total));
    end
  endfunction
endclass
