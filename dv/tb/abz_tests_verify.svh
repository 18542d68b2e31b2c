// Verify mode tests

// Verify jobs of many sizes and framings beside decompress jobs
class abz_test_verify_mix extends abz_test;
  function new();
    super.new("verify_mix");
  endfunction

  virtual task run();
    int unsigned sizes[] = '{1, 31, 300, 4096, 20000, 65536, 70000, 131072};
    abz_data::kind_e kinds[] = '{abz_data::DataText, abz_data::DataBinary, abz_data::DataRandom,
                                 abz_data::DataRuns};
    abz_job jobs[$];
    bring_up('1);

    // Place verify jobs on queues 0 to 3 and decompress jobs on queues 4 to 7
    foreach (sizes[i]) begin
      bytes_t plain;
      abz_job job;
      data(kinds[i % kinds.size()], sizes[i], plain);
      job = compress_job(i % 4, plain, framing_e'(i % 3), i % 3 == 1, i % 4 == 2);
      job.verify = 1;
      jobs.push_back(job);
      data(kinds[(i + 1) % kinds.size()], sizes[i] / 2 + 1, plain);
      jobs.push_back(decompress_job(4 + i % 4, plain, framing_e'((i + 1) % 3), 1 + i % 9));
    end

    // Add a plain compress job to show that verify and plain jobs share the compressor
    begin
      bytes_t plain;
      data(abz_data::DataText, 9000, plain);
      jobs.push_back(compress_job(3, plain, FrameGzip));
    end
    abz_info($sformatf("verify_mix: %0d jobs", jobs.size()));
    run_jobs(jobs, "verify and decompress jobs");
  endtask
endclass

// Failed verify jobs beside decompress jobs
class abz_test_verify_errors extends abz_test;
  function new();
    super.new("verify_errors");
    injects_integrity = 1;
  endfunction

  virtual task run();
    bring_up(8'h0f);
    source_error();
    short_destination();
    window_error();
  endtask

  // Queue decompress jobs on queue 2 right behind the verify job
  task add_decompress(ref abz_job jobs[$], input int unsigned count);
    for (int i = 0; i < count; i++) begin
      bytes_t plain;
      data(abz_data::DataText, 3000 + 1000 * i, plain);
      jobs.push_back(decompress_job(2, plain, framing_e'(i % 3), 6));
    end
  endtask

  // Check that the decompress jobs finished after the failed verify job
  function void check_others(abz_job target, const ref abz_job others[$]);
    foreach (others[i]) begin
      if (others[i].cqe.err != ErrNone) begin
        abz_error($sformatf("%s failed beside %s", others[i].describe(), target.label));
      end
    end
    abz_info($sformatf("verify_errors: %s completed with %s, %0d decompress jobs beside it",
                       target.label, abz_err_name(target.cqe.err), others.size()));
  endfunction

  task source_error();
    abz_job target;
    abz_job after;
    abz_job others[$];
    bytes_t plain;
    data(abz_data::DataText, 12000, plain);
    target = compress_job(1, plain, FrameZlib);
    target.verify = 1;
    target.expect_kind = abz_job::ExpectErr;
    target.expect_err = ErrSrcRead;
    target.label = "verify job, SLVERR on the first source beat";
    env.mem.inject(0, target.src_buf.addr, 1, RespSlvErr);
    data(abz_data::DataBinary, 5000, plain);
    after = compress_job(1, plain, FrameGzip);
    after.verify = 1;
    add_decompress(others, 4);
    env.host.submit(target);
    env.host.submit(after);
    foreach (others[i]) env.host.submit(others[i]);
    env.host.wait_all(target.label);
    if (env.mem.injected == 0) abz_error("the source error was never reached");
    if (after.cqe.err != ErrNone) abz_error("the verify job after the failed one did not pass");
    check_others(target, others);
  endtask

  task short_destination();
    abz_job sizing[$];
    abz_job jobs[$];
    abz_job others[$];
    bytes_t plain;
    longint unsigned size;
    data(abz_data::DataBinary, 30000, plain);
    sizing.push_back(compress_job(0, plain, FrameGzip));
    run_jobs(sizing, "sizing job");
    size = sizing[0].cqe.bytes_produced;

    jobs.push_back(compress_job(0, plain, FrameGzip, 0, 0, 6, size));
    jobs[0].verify = 1;
    jobs[0].label = "verify job, destination exactly the output";
    jobs.push_back(compress_job(0, plain, FrameGzip, 0, 0, 6, size - 1));
    jobs[1].verify = 1;
    jobs[1].expect_kind = abz_job::ExpectErr;
    jobs[1].expect_err = ErrDstOverflow;
    jobs[1].label = "verify job, destination one byte short";
    add_decompress(others, 3);
    foreach (jobs[i]) env.host.submit(jobs[i]);
    foreach (others[i]) env.host.submit(others[i]);
    env.host.wait_all(jobs[1].label);
    check_others(jobs[1], others);
  endtask

  task window_error();
    abz_job target;
    abz_job others[$];
    bytes_t plain;
    bit [31:0] count_before;
    bit [31:0] count_after;
    int unsigned uncorrectable;
    data(abz_data::DataRuns, 8000, plain);
    target = compress_job(1, plain, FrameZlib);
    target.verify = 1;
    target.expect_kind = abz_job::ExpectOkOrErr;
    target.expect_err = ErrEccUncorr;
    target.label = "verify job, double-bit window error";
    add_decompress(others, 3);

    env.axil.read(RegEccCount + 4 * MemWindow, count_before);
    foreach (others[i]) env.host.submit(others[i]);
    env.wait_cycles(50);
    env.axil.write(RegEccInject, {23'h0, 1'b1, 5'h0, 3'(MemWindow)});
    env.host.submit(target);
    env.host.wait_all(target.label);
    env.axil.read(RegEccCount + 4 * MemWindow, count_after);
    uncorrectable = count_after[31:16] - count_before[31:16];
    abz_info($sformatf("verify_errors: window injection, %0d uncorrectable", uncorrectable));
    if (target.cqe.err != ErrNone && uncorrectable == 0) begin
      abz_error("the verify job failed without an uncorrectable error counted");
    end
    if (target.cqe.err == ErrNone && uncorrectable != 0) begin
      abz_error("an uncorrectable window error was counted but the verify job passed");
    end
    check_others(target, others);
  endtask
endclass

// A wrong inflated CRC-32 fails the verify job and only that job
class abz_test_verify_compare extends abz_test;
  function new();
    super.new("verify_compare");
  endfunction

  virtual task run();
    abz_job bad[$];
    abz_job good[$];
    bring_up(8'h03);

    // Corrupt the CRC-32 while only verify jobs use the decompressor
    for (int i = 0; i < 2; i++) begin
      bytes_t plain;
      data(abz_data::DataText, 3000 + 5000 * i, plain);
      bad.push_back(compress_job(0, plain, i == 0 ? FrameRaw : FrameZlib));
      bad[i].verify = 1;
      bad[i].expect_kind = abz_job::ExpectErr;
      bad[i].expect_err = ErrVerify;
      bad[i].label = $sformatf("verify job with a corrupted CRC-32, %s", bad[i].framing.name());
    end
    env.ctl.crc_corrupt = 1'b1;
    run_jobs(bad, "verify jobs with a corrupted CRC-32");
    env.ctl.crc_corrupt = 1'b0;
    foreach (bad[i]) begin
      abz_info($sformatf("verify_compare: %s completed with %s", bad[i].label,
                         abz_err_name(bad[i].cqe.err)));
    end

    // Check that the same jobs pass once the CRC-32 is left alone
    for (int i = 0; i < 2; i++) begin
      bytes_t plain;
      data(abz_data::DataText, 3000 + 5000 * i, plain);
      good.push_back(compress_job(0, plain, i == 0 ? FrameRaw : FrameZlib));
      good[$].verify = 1;
      good.push_back(decompress_job(1, plain, FrameGzip, 6));
    end
    run_jobs(good, "verify and decompress jobs after the corruption");
  endtask
endclass

// Verified compressor throughput beside the plain figure
class abz_test_perf_verify extends abz_test;
  function new();
    super.new("perf_verify");
  endfunction

  virtual function void configure();
    env.mem.latency = 150;
    env.mem.set_backpressure(100);
    env.axil.max_delay = 0;
  endfunction

  virtual task run();
    bring_up('1);
    measure(0);
    measure(1);
  endtask

  task measure(bit verify);
    abz_job jobs[$];
    longint unsigned cycles;
    real rate;
    for (int i = 0; i < NumQueues; i++) begin
      bytes_t plain;
      data(abz_data::DataText, 65536, plain);
      jobs.push_back(compress_job(i, plain, FrameZlib));
      jobs[i].verify = verify;
    end
    env.wait_cycles(200);
    foreach (jobs[i]) env.host.submit(jobs[i], 0);
    env.host.first_doorbell = 0;
    env.host.last_record = 0;
    for (int q = 0; q < NumQueues; q++) env.host.ring_doorbell(q);
    env.host.wait_all(abz_pick(verify, "verified jobs", "plain jobs"));
    cycles = env.host.last_record - env.host.first_doorbell;
    rate = 8.0 * 65536.0 / real'(cycles);
    figure($sformatf("compress 8 x 64 KiB text, %s (reported)", abz_pick(verify, "verify", "plain")),
           rate, "B/cycle", "-", 1'b1,
           $sformatf("%0d cycles, 150-cycle memory, doorbell to last record", cycles));
  endtask
endclass
