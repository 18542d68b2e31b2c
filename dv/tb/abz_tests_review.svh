// Design review cases

// A record write fails after later jobs of its queue have completed
class abz_test_record_parked extends abz_test;
  function new();
    super.new("record_parked");
  endfunction

  // A fixed latency keeps the failed response well behind the no-operation jobs
  virtual function void configure();
    env.mem.latency = 150;
    env.mem.set_backpressure(100);
    env.axil.max_delay = 0;
  endfunction

  function abz_job nop_job(int unsigned q);
    abz_job job;
    job = new();
    job.qid = q;
    job.opcode = OpNop;
    job.label = "no-operation behind the failed record";
    return job;
  endfunction

  virtual task run();
    abz_job jobs[$];
    abz_job others[$];
    abz_job late[$];
    bytes_t plain;
    bit [31:0] value;
    longint unsigned dispatched_at;
    longint unsigned failed_at;
    int unsigned waited;
    bring_up(8'h03);

    // Slot 0 is written, slot 1 fails, slots 2 to 4 complete behind it
    data(abz_data::DataText, 2000, plain);
    jobs.push_back(compress_job(0, plain, FrameZlib));
    data(abz_data::DataText, 16000, plain);
    jobs.push_back(compress_job(0, plain, FrameRaw));
    jobs[1].label = "its record write fails";
    jobs.push_back(nop_job(0));
    jobs.push_back(nop_job(0));
    data(abz_data::DataBinary, 1500, plain);
    jobs.push_back(compress_job(0, plain, FrameGzip));
    for (int i = 0; i < 4; i++) begin
      data(abz_data::DataText, 3000 + 700 * i, plain);
      others.push_back(i % 2 ? compress_job(1, plain, FrameZlib) : decompress_job(1, plain, FrameZlib, 6));
    end
    env.mem.inject(1, env.host.queues[0].cq_base + 32, 32, RespSlvErr);
    foreach (jobs[i]) env.host.submit(jobs[i], 0);
    foreach (others[i]) env.host.submit(others[i], 0);
    env.host.ring_doorbell(0);
    env.host.ring_doorbell(1);

    // A no-operation job completes when it is dispatched
    waited = 0;
    do begin
      env.axil.read(qreg(0, QSqHead), value);
      if (++waited > 20000) abz_fatal("queue 0 never dispatched its no-operation jobs");
    end while (value[15:0] < 4);
    dispatched_at = env.ctl.cycle;

    // Wait for the failed response, the other queue and the compress job still running
    waited = 0;
    while (env.mem.failed_resp_cycle.size() == 0) begin
      env.wait_cycles(10);
      if (++waited > 40000) abz_fatal("the record write of slot 1 never drew its error");
    end
    failed_at = env.mem.failed_resp_cycle[0];
    while (env.host.queues[1].pending.size() != 0) env.wait_cycles(100);
    env.wait_cycles(4000);
    abz_info($sformatf("record_parked: no-operation jobs done by cycle %0d, record of slot 1 failed at cycle %0d",
                       dispatched_at, failed_at));
    if (dispatched_at >= failed_at) begin
      abz_error("case not reached: the record write failed before the later jobs of its queue completed");
    end

    // Error state with slot 0 written and the later records held back
    env.axil.read(qreg(0, QErrCause), value);
    if (value[3:0] != QerrCqeWrite) abz_error($sformatf("Q_ERR_CAUSE %0d, expected %0d", value[3:0], QerrCqeWrite));
    env.axil.read(qreg(0, QErrInfo), value);
    if (value != 1) abz_error($sformatf("Q_ERR_INFO %0d, expected slot 1", value));
    env.axil.read(qreg(0, QStatus), value);
    if (!value[QStatusError]) abz_error("Q_STATUS.ERROR clear in the error state");
    if (!value[QStatusBusy]) abz_error("Q_STATUS.BUSY clear with parked records");
    env.axil.read(qreg(0, QIntStatus), value);
    if (!value[IntErr]) abz_error("Q_INT_STATUS.ERR clear in the error state");
    if (env.host.queues[0].records != 1) begin
      abz_error($sformatf("%0d records taken from queue 0 before the clear, expected 1", env.host.queues[0].records));
    end
    for (int slot = 1; slot < jobs.size(); slot++) begin
      byte unsigned top;
      top = env.mem.read_byte(env.host.queues[0].cq_base + 32 * slot + 31);
      if (top[7]) abz_error($sformatf("CQ slot %0d of queue 0 written while the queue is in its error state", slot));
    end
    abz_info("record_parked: queue 0 in its error state with records 1 to 4 parked");

    // Clearing writes the failed record again, then the parked ones in order
    env.axil.write(qreg(0, QErrClear), 1);
    env.host.wait_all("parked records");
    env.axil.read(qreg(0, QErrCause), value);
    if (value[3:0] != 0) abz_error($sformatf("Q_ERR_CAUSE %0d after Q_ERR_CLEAR", value[3:0]));
    env.axil.write(qreg(0, QIntStatus), 32'h1 << IntErr);
    env.axil.read(qreg(0, QStatus), value);
    if (value[QStatusError]) abz_error("Q_STATUS.ERROR set after Q_ERR_CLEAR");
    foreach (jobs[i]) begin
      if (jobs[i].records != 1) abz_error($sformatf("%s: %0d records", jobs[i].describe(), jobs[i].records));
    end
    abz_info("record_parked: records 1 to 4 written in order after the clear");

    // The queue keeps working
    data(abz_data::DataBinary, 3000, plain);
    late.push_back(compress_job(0, plain, FrameZlib));
    late.push_back(decompress_job(0, plain, FrameGzip, 6));
    run_jobs(late, "jobs after the clear");
  endtask
endclass

// Engine enable cleared between a compress job's last source beat and its first output write
class abz_test_quiesce_mid_job extends abz_test;
  function new();
    super.new("quiesce_mid_job");
  endfunction

  virtual function void configure();
    env.mem.latency = 150;
    env.mem.set_backpressure(100);
    env.axil.max_delay = 0;
  endfunction

  virtual task run();
    bring_up(8'h03);
    env.mem.keep_reads = 1;
    for (int round = 0; round < 2; round++) begin
      abz_job job;
      bytes_t plain;
      bit [31:0] value;
      longint unsigned last_beat;
      longint unsigned cleared_at;
      longint unsigned read_beats;
      longint unsigned write_beats;
      int unsigned waited;
      data(abz_data::DataText, 24000, plain);
      job = compress_job(0, plain, FrameZlib);
      job.verify = round == 1;
      job.label = "engine disabled before its first output write";
      env.host.submit(job);

      // Wait for the last source beat
      last_beat = (job.src_buf.addr + job.src_buf.len - 1) & ~64'h1f;
      waited = 0;
      while (!env.mem.read_beat_cycle.exists(last_beat)) begin
        env.wait_cycles(1);
        if (++waited > 100000) abz_fatal("the last source beat was never read");
      end
      env.axil.write(RegCtrl, 0);
      cleared_at = env.ctl.cycle;
      abz_info($sformatf("quiesce_mid_job: round %0d, CTRL.ENABLE cleared %0d cycles after the last source beat, %0d output bytes written",
                         round, cleared_at - env.mem.read_beat_cycle[last_beat], env.mem.bytes_of(job.uid)));
      if (env.mem.bytes_of(job.uid) != 0) abz_error("case not reached: output written before the enable was cleared");

      // QUIESCENT waits for the record of the dispatched job
      waited = 0;
      do begin
        env.axil.read(RegStatus, value);
        if (++waited > 50000) abz_fatal("STATUS.QUIESCENT never read 1");
      end while (!value[StatusQuiescent]);
      read_beats = env.mem.read_beats;
      write_beats = env.mem.write_beats;
      if (!value[StatusAxiIdle]) abz_error("QUIESCENT with AXI_IDLE clear");
      if (!env.mem.idle()) abz_error("QUIESCENT while the memory model holds traffic");
      env.host.drain_cq(0);
      if (!job.done) abz_error("QUIESCENT read 1 before the record of a dispatched job was written");
      abz_info($sformatf("quiesce_mid_job: QUIESCENT %0d cycles after the clear, record %s", env.ctl.cycle - cleared_at,
                         abz_pick(job.done, "written", "missing")));

      // Nothing moves on the port while the engine stays quiescent
      env.wait_cycles(3000);
      env.axil.read(RegStatus, value);
      if (!value[StatusQuiescent]) abz_error("QUIESCENT dropped without CTRL.ENABLE set");
      if (env.mem.read_beats != read_beats || env.mem.write_beats != write_beats) begin
        abz_error($sformatf("%0d read and %0d write beats after QUIESCENT read 1", env.mem.read_beats - read_beats,
                            env.mem.write_beats - write_beats));
      end

      // Reset the engine alone and bring it up again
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
      jobs.push_back(decompress_job(1, plain, FrameRaw, 6));
      run_jobs(jobs, "jobs after the engine reset");
    end
  endtask
endclass

// A compress job whose first group arrives while the literal counters are still being cleared
class abz_test_reset_first_group extends abz_test;
  function new();
    super.new("reset_first_group");
  endfunction

  // The counters clear for 256 cycles after reset, so the source must be read well before that
  localparam int unsigned FirstReadLimit = 150;

  // A short memory latency brings the first source beat in early
  virtual function void configure();
    env.mem.latency = 4;
    env.mem.set_backpressure(100);
    env.axil.max_delay = 0;
  endfunction

  virtual task run();
    env.mem.keep_reads = 1;
    for (int round = 0; round < 3; round++) begin
      abz_job jobs[$];
      bytes_t plain;
      longint unsigned released;
      longint unsigned first_read;
      released = env.ctl.cycle;
      env.mem.read_requests.delete();

      // Shortest bring-up, with the descriptor in place before the engine is enabled
      env.first_cycle_access();
      env.host.setup_queue(0, 2, 2);
      data(round % 2 ? abz_data::DataLiteral : abz_data::DataText, 4096, plain);
      jobs.push_back(compress_job(0, plain, FrameZlib));
      env.host.submit(jobs[0], 0);
      env.host.ring_doorbell(0);
      env.host.enable_engine();
      env.host.start();
      env.host.wait_all("job right after reset");

      // Time of the first source read after the release
      first_read = 0;
      foreach (env.mem.read_requests[i]) begin
        longint unsigned lo;
        lo = env.mem.read_requests[i].addr;
        if (lo < jobs[0].src_buf.addr + jobs[0].src_buf.len && lo + 32 * (env.mem.read_requests[i].len + 1) > jobs[0].src_buf.addr) begin
          first_read = env.mem.read_requests[i].cycle;
          break;
        end
      end
      abz_info($sformatf("reset_first_group: round %0d, first source read %0d cycles after reset release", round,
                         first_read - released));
      if (first_read == 0 || first_read - released > FirstReadLimit) begin
        abz_error($sformatf("case not reached: first source read %0d cycles after reset, limit %0d", first_read - released,
                            FirstReadLimit));
      end

      // Reset with the memory model, at a random phase
      if (round < 2) begin
        env.host.stop();
        env.reset_dut(1, rng.range(1, 6));
        env.host.drop_pending();
      end
    end
  endtask
endclass

// A job over 64 KiB that repeats its start exactly 65,536 bytes later
class abz_test_match_wrap extends abz_test;
  function new();
    super.new("match_wrap");
  endfunction

  virtual task run();
    bytes_t plain;
    abz_job jobs[$];
    framing_e framings[2] = '{FrameRaw, FrameZlib};
    bring_up(8'h03);
    plain = new[65536 + 40000];
    for (int i = 0; i < 65536; i++) plain[i] = rng.byte_val();
    for (int i = 65536; i < plain.size(); i++) plain[i] = plain[i-65536];

    // Count the hash rows whose entry has a 16-bit position difference of 0
`ifndef ABZ_TB_NO_MODEL
    begin
      bytes_t stream;
      string key;
      int unsigned earlier;
      int unsigned stale;
      key = "row entry 64 KiB old";
      earlier = env.sb.model.lz.events.exists(key) ? env.sb.model.lz.events[key] : 0;
      void'(env.sb.model_stream(plain, FrameRaw, stream));
      stale = env.sb.model.lz.events.exists(key) ? env.sb.model.lz.events[key] - earlier : 0;
      abz_info($sformatf("match_wrap: the model meets %0d row entries exactly 65,536 bytes back", stale));
      if (stale == 0) abz_error("case not reached: no row entry 65,536 bytes back in the model");
    end
`else
    abz_error("match_wrap needs the reference model");
`endif

    // The scoreboard checks the distances and compares with the model bit for bit
    foreach (framings[f]) begin
      jobs.push_back(compress_job(f, plain, framings[f]));
      jobs[$].label = "repeat 65,536 bytes back";
    end
    run_jobs(jobs, "wrap jobs");
  endtask
endclass

// The tree of a short block waits for a code bank while a long block is still being encoded
class abz_test_bank_wait extends abz_test;
  function new();
    super.new("bank_wait");
  endfunction

  // Two tree builds of at most 1,500 cycles each fit in this margin
  localparam int unsigned BuildMargin = 3000;

  virtual task run();
    abz_job jobs[$];
    bytes_t plain;
    longint unsigned encode_end;
    longint unsigned short_read;
    longint unsigned last_beat;
    bring_up(8'h03);
    env.mem.keep_reads = 1;

    // A 64 KiB block and a 4 KiB block in one job, then short jobs on another queue. The short
    // block of the long job takes the second code bank, so the next job's tree finds both full.
    data(abz_data::DataLiteral, 65536 + 4096, plain);
    jobs.push_back(compress_job(0, plain, FrameZlib));
    jobs[0].label = "long job";
    env.mem.watch(jobs[0].dst_buf.addr, jobs[0].dst_buf.len);
    for (int i = 0; i < 6; i++) begin
      data(abz_data::kind_e'(i % 4), 4096, plain);
      jobs.push_back(compress_job(1, plain, framing_e'(i % 3)));
      jobs[$].label = $sformatf("short job %0d", i);
    end
    run_jobs(jobs, "long and short jobs");

    // The long job writes its last output well after the first short job was read in whole
    encode_end = 0;
    for (longint unsigned line = jobs[0].dst_buf.addr >> 5; line <= (jobs[0].dst_buf.addr + jobs[0].cqe.bytes_produced - 1) >> 5;
         line++) begin
      if (env.mem.write_cycle.exists(line) && env.mem.write_cycle[line] > encode_end) encode_end = env.mem.write_cycle[line];
    end
    last_beat = (jobs[1].src_buf.addr + jobs[1].src_buf.len - 1) & ~64'h1f;
    short_read = env.mem.read_beat_cycle.exists(last_beat) ? env.mem.read_beat_cycle[last_beat] : 0;
    abz_info($sformatf("bank_wait: long job output until cycle %0d, first short job read by cycle %0d (%0d cycles apart)",
                       encode_end, short_read, longint'(encode_end) - longint'(short_read)));
    if (short_read == 0 || encode_end < short_read + BuildMargin) begin
      abz_error($sformatf("case not reached: the long job's output ended less than %0d cycles after the first short job was read",
                          BuildMargin));
    end
  endtask
endclass
