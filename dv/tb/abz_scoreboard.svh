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

`ifndef ABZ_TB_NO_MODEL
  abz_model_pkg::abz_deflate_model model;
  abz_model_pkg::abz_stream_checker stream_check;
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
  function bit model_stream(const ref bytes_t data, input framing_e framing, ref bytes_t stream);
`ifndef ABZ_TB_NO_MODEL
    byte_q_t out;
    model.compress(data, int'(framing), out);
    stream = new[out.size()];
    foreach (out[i]) stream[i] = out[i];
    return 1;
`else
    return 0;
`endif
  endfunction

  // Expected compressed stream with a preset dictionary
  function bit model_stream_dict(const ref bytes_t data, input framing_e framing, const ref bytes_t dict,
                                 ref bytes_t stream);
`ifndef ABZ_TB_NO_MODEL
    byte_q_t out;
    model.compress(data, int'(framing), out, dict);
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
    job.passed = 1;
    check(job, cqe);
  endfunction

  function void check(abz_job job, cqe_t cqe);
    bit want_ok;
    bytes_t zlib_out;
    int zlib_rc;
    int zlib_consumed;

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
        zlib_rc = zlib_inflate_job(job, job.src, job.dst_buf.len, zlib_out, zlib_consumed);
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
    if (cqe.err == ErrDictRead && job.dict_buf == null) fail(job, "DICT_READ for a job without a dictionary");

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
    if (job.opcode == OpCompress) check_compress(job, cqe);
    else check_decompress(job, cqe, zlib_out, zlib_consumed);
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
    if (rc < 0) begin
      fail(job, $sformatf("zlib cannot inflate the output (rc %0d, %0d bytes)", rc, job.out.size()));
    end else begin
      diff = abz_first_diff(inflated, job.src);
      if (diff >= 0) fail(job, $sformatf("inflated output differs from the source at byte %0d (%0d vs %0d bytes)", diff, inflated.size(), job.src.size()));
      if (consumed != job.out.size()) fail(job, $sformatf("zlib used %0d of %0d output bytes", consumed, job.out.size()));
    end

    // Code invariants, then the exact stream from the reference model
    if (job.skip_model) return;
    void'(check_stream(job, job.out));
    if (job.dict_buf == null) begin
      if (!model_stream(job.src, job.framing, stream)) begin
        model_not_run++;
        return;
      end
    end else begin
      if (!model_stream_dict(job.src, job.framing, job.dict, stream)) begin
        model_not_run++;
        return;
      end
      dict_model_compared++;
    end
    model_compared++;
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
    if (verdict_total != 0) begin
      abz_info($sformatf("scoreboard: zlib verdict matched on %0d of %0d streams", verdict_total - verdict_miss, verdict_total));
    end
  endfunction
endclass
