// Stream driver and checker

typedef abz_model_pkg::abz_stream_job abz_model_job;
typedef abz_model_pkg::abz_ctx abz_model_ctx;

// One job of a stream and what the reference model expects of it
class abz_stream_step;
  abz_job       job;
  abz_model_job predicted;

  // A code the test forces (descriptor, read and write faults), ErrNone to follow the model
  err_e         forced = ErrNone;
  bit           forced_no_datapath;

  // Judged by zlib's verdict in a test that damages streams on purpose
  bit           zlib_verdict;

  // Expected state block of ctx_out when the job does not save. A write error on the state
  // block itself leaves it open, because its content then depends on the memory.
  bytes_t       kept_state;
  bit           state_open;

  // The model's plan moves on only when the job is expected to succeed
  bit           advances;

  // The plan after the job, to go back to after a reset
  abz_model_ctx ctx_after;
  int unsigned  seq_after;
  int           current_after;
endclass

class abz_stream;
  abz_host          host;
  abz_mem_model     mem;
  abz_scoreboard    sb;
  abz_rng           rng;
  string            name;
  opcode_e          opcode;
  framing_e         framing;
  int unsigned      qid;
  bytes_t           dict;
  bytes_t           none;
  abz_ctx_buf       bufs[2];
  abz_model_pkg::abz_stream_model model;

  // Match effort of the compress jobs added from now on
  int unsigned      effort;

  // Buffer that holds the context of the last job planned to succeed, -1 before the first
  int               current = -1;
  bytes_t           buf_state[2];
  abz_stream_step   steps[int unsigned];
  abz_stream_step   order[$];

  // Compressed stream so far, in record order
  byte_q_t          stream_out;
  byte_q_t          data;

  // Set once a job ends otherwise than planned, after which the plan of the buffers is void
  bit               diverged;

  int unsigned      jobs_done;
  int unsigned      jobs_failed;
  int unsigned      contexts_checked;
  int unsigned      prefixes_inflated;

  localparam int unsigned WholeCheckBytes = 200000;

  static int unsigned streams_made;
  static abz_stream all[$];

  abz_model_pkg::abz_stream_checker parser;

  function new(abz_host host, opcode_e opcode, framing_e framing, int unsigned qid, string name = "");
    this.host = host;
    this.mem = host.mem;
    this.sb = host.sb;
    this.opcode = opcode;
    this.framing = framing;
    this.qid = qid;
    streams_made++;
    this.name = name == "" ? $sformatf("stream %0d", streams_made) : $sformatf("stream %0d (%s)", streams_made, name);
    rng = new(64'h7374_7265 + streams_made);
    foreach (bufs[i]) begin
      bufs[i] = host.ctx_buf(opcode, $sformatf("%0d%s", streams_made, abz_pick(i == 0, "A", "B")));
      mem.read_bytes(bufs[i].addr, CtxStateBytes, buf_state[i]);
    end
    model = new(opcode, framing);
    parser = new();
    all.push_back(this);
    abz_info($sformatf("%s: %s, framing %0d, queue %0d, contexts at 0x%0h and 0x%0h", this.name,
                       abz_pick(opcode == OpCompress, "compress", "decompress"), framing, qid, bufs[0].addr,
                       bufs[1].addr));
  endfunction

  // Use buffers that the test placed itself
  function void use_buffers(abz_ctx_buf first, abz_ctx_buf second);
    bufs[0] = first;
    bufs[1] = second;
    foreach (bufs[i]) mem.read_bytes(bufs[i].addr, CtxStateBytes, buf_state[i]);
    abz_info($sformatf("%s: contexts moved to 0x%0h and 0x%0h", name, first.addr, second.addr));
  endfunction

  // Preset dictionary of the first job
  function void set_dict(const ref bytes_t dict);
    this.dict = dict;
    model.start(dict);
  endfunction

  // Software's view: the next job loads the last saved context and saves into the other buffer
  function abz_job new_job(bit more);
    abz_job job;
    job = new();
    job.qid = qid;
    job.opcode = opcode;
    job.framing = framing;
    job.stream = this;
    job.uid = host.next_uid++;
    job.more = more;
    job.cont = current >= 0;
    job.stream_seq = model.next_seq;
    job.effort = opcode == OpCompress ? effort : 0;
    if (job.cont) job.ctx_in = bufs[current];
    if (more) job.ctx_out = bufs[current == 0 ? 1 : 0];
    if (!job.cont && dict.size() != 0) begin
      job.dict = dict;
      job.dict_buf = host.plain_buf(dict.size(), rng.range(0, 63));
    end
    return job;
  endfunction

  function int buf_index(abz_ctx_buf buffer);
    foreach (bufs[i]) if (bufs[i] == buffer) return i;
    return -1;
  endfunction

  // Next job of the stream, predicted by the model from the stream so far. A forced code makes
  // the job one that fails, which leaves the plan where it was.
  function abz_job add(const ref bytes_t src, input bit more, input err_e forced = ErrNone,
                       input bit forced_no_datapath = 0, input longint dst_len = -1);
    abz_job job;
    abz_stream_step step;
    longint unsigned cap;
    job = new_job(more);
    job.src = src;
    model.effort = job.effort;
    job.src_buf = host.plain_buf(src.size(), rng.chance(50) ? rng.range(0, 63) : 0);
    step = new();
    step.job = job;
    step.forced = forced;
    step.forced_no_datapath = forced_no_datapath;
    if (job.ctx_out != null) step.kept_state = buf_state[buf_index(job.ctx_out)];

    // Predict, and move the plan on for a job that must succeed
    if (opcode == OpCompress) cap = dst_len >= 0 ? dst_len : src.size() + src.size() / 64 + 5 * (src.size() / 65535 + 1) + 96;
    else cap = dst_len >= 0 ? dst_len : 4 * 1024 * 1024;
    if (forced == ErrNone) begin
      step.predicted = model.next(src, more, cap);
      step.advances = step.predicted.err == ErrNone && !step.predicted.err_any;
    end else begin
      step.predicted = model.predict(model.ctx, model.next_seq, src, more, model.ctx == null ? dict : none, cap);
    end
    if (opcode == OpDecompress && dst_len < 0) cap = step.predicted.out.size() + (step.advances ? 0 : 64);
    job.plain = opcode == OpCompress ? src : step.predicted.out;
    job.dst_buf = host.plain_buf(cap == 0 ? 16 : cap, rng.range(0, 63));
    job.label = $sformatf("%s, %0d source bytes", name, src.size());
    if (step.advances && job.more) begin
      current = buf_index(job.ctx_out);
      abz_model_ctx::state_bytes(step.predicted.ctx_out.state, buf_state[current]);
    end
    keep(step);
    return job;
  endfunction

  function void keep(abz_stream_step step);
    step.ctx_after = model.ctx;
    step.seq_after = model.next_seq;
    step.current_after = current;
    steps[step.job.uid] = step;
    order.push_back(step);
  endfunction

  // Go back to the last job with a record, as software does after a reset. Jobs without one are
  // forgotten, and the buffers hold whatever the engine left in them.
  function int unsigned rollback();
    int last;
    last = -1;
    foreach (order[i]) if (order[i].job.done && order[i].advances) last = i;
    if (last < 0) begin
      model.start(dict);
      current = -1;
    end else begin
      model.ctx = order[last].ctx_after;
      model.next_seq = order[last].seq_after;
      current = order[last].current_after;
    end
    foreach (order[i]) if (!order[i].job.done) forget(order[i].job);

    // Keep the job gone back to, so that a later rollback with no new record returns to it
    // rather than to the start of the stream
    if (last < 0) order.delete();
    else order = '{order[last]};
    foreach (bufs[i]) mem.read_bytes(bufs[i].addr, CtxStateBytes, buf_state[i]);
    return model.next_seq;
  endfunction

  // A job predicted from what its context buffer holds now, for tests that change memory or
  // point a job at another buffer. It must be submitted before anything else changes memory.
  function abz_job add_from_memory(const ref bytes_t src, input bit more, input int in_index, input int out_index,
                                   input int unsigned stream_seq);
    abz_job job;
    abz_stream_step step;
    abz_model_ctx loaded;
    longint unsigned cap;
    job = add(src, more, ErrCtx);
    step = steps[job.uid];
    job.cont = in_index >= 0;
    job.ctx_in = in_index >= 0 ? bufs[in_index] : null;
    job.more = out_index >= 0;
    job.ctx_out = out_index >= 0 ? bufs[out_index] : null;
    job.stream_seq = stream_seq;
    if (job.ctx_out != null) step.kept_state = buf_state[out_index];
    if (job.cont) begin
      bytes_t area;
      loaded = new(opcode, framing);
      mem.read_bytes(job.ctx_in.addr, CtxBytes, area);
      loaded.from_area(area);
    end
    step.forced = ErrNone;
    cap = opcode == OpCompress ? job.dst_buf.len : 4 * 1024 * 1024;
    step.predicted = model.predict(loaded, stream_seq, src, job.more, job.cont ? none : dict, cap);
    step.advances = step.predicted.err == ErrNone && !step.predicted.err_any;
    if (opcode == OpDecompress) begin
      job.plain = step.predicted.out;
      job.dst_buf = host.plain_buf(job.plain.size() + (step.advances ? 0 : 64), rng.range(0, 63));
    end
    if (step.advances) begin
      model.ctx = step.predicted.ctx_out;
      model.next_seq = stream_seq + 1;
      if (job.more) begin
        current = out_index;
        abz_model_ctx::state_bytes(step.predicted.ctx_out.state, buf_state[current]);
      end
    end
    step.ctx_after = model.ctx;
    step.seq_after = model.next_seq;
    step.current_after = current;
    return job;
  endfunction

  function abz_stream_step step_of(abz_job job);
    return steps[job.uid];
  endfunction

  // Change a byte of a context as a fault would, keeping the expected copy of the state block
  function void poke(int index, int unsigned offset, byte unsigned value);
    mem.write_byte(bufs[index].addr + offset, value);
    if (offset < CtxStateBytes) buf_state[index][offset] = value;
  endfunction

  // Rewrite a state block with one field changed and a good CRC. For the CRC itself the value is
  // a mask of the bits to flip.
  function void forge(int index, string field, longint unsigned value);
    ctx_state_t state;
    bytes_t block;
    bytes_t head;
    int unsigned crc;
    mem.read_bytes(bufs[index].addr, CtxStateBytes, block);
    foreach (block[i]) state[i*8+:8] = block[i];
    case (field)
      "magic": state.magic = value;
      "version": state.version = value;
      "direction": state.direction = value;
      "framing": state.framing = value;
      "seq": state.seq = value;
      "hist_len": state.hist_len = value;
      "ended": state.flags[CtxFlagEnded] = value;
      "bit_count": state.bit_count = value;
      "total_len": state.total_len = value;
      "crc": state.crc ^= value;
      default: abz_fatal($sformatf("%s: no state block field %s", name, field));
    endcase
    foreach (block[i]) block[i] = state[i*8+:8];
    if (field != "crc") begin
      head = new[60](block);
      crc = abz_crc32(head);
      for (int i = 0; i < 4; i++) block[60+i] = crc[8*i+:8];
    end
    foreach (block[i]) poke(index, i, block[i]);
  endfunction

  // Record checks

  // Hand a job to the scoreboard with the model's prediction
  function void register(abz_job job);
    abz_stream_step step;
    step = steps[job.uid];
    if (step.zlib_verdict) begin
      job.expect_kind = abz_job::ExpectZlib;
      job.soft_verdict = 1;
    end else if (step.forced != ErrNone) begin
      job.expect_kind = abz_job::ExpectErr;
      job.expect_err = step.forced;
      if (step.forced_no_datapath) step.predicted.enters_datapath = 0;
    end else if (step.predicted.err_any) begin
      job.expect_kind = abz_job::ExpectAnyErr;
    end else if (step.predicted.err != ErrNone) begin
      job.expect_kind = abz_job::ExpectErr;
      job.expect_err = step.predicted.err;
    end else begin
      job.expect_kind = abz_job::ExpectOk;
    end
    sb.expect_stream(job, step.predicted, 0);
    sb.expect_job(job);
  endfunction

  function void forget(abz_job job);
    if (steps.exists(job.uid)) steps.delete(job.uid);
  endfunction

  function void fail(abz_job job, string msg);
    if (job.passed) begin
      jobs_failed++;
      sb.jobs_failed++;
      $display("  record: err %s, consumed %0d, produced %0d, crc32 0x%08h, adler32 0x%08h, sq_head %0d",
               abz_err_name(job.cqe.err), job.cqe.bytes_consumed, job.cqe.bytes_produced, job.cqe.crc32,
               job.cqe.adler32, job.cqe.sq_head);
    end
    job.passed = 0;
    abz_error($sformatf("%s, %s: %s", name, job.describe(), msg));
  endfunction

  function void complete(abz_job job, cqe_t cqe);
    abz_stream_step step;
    sb.complete(job, cqe);
    if (!steps.exists(job.uid)) return;
    step = steps[job.uid];
    steps.delete(job.uid);
    jobs_done++;
    after_record(step, cqe);
  endfunction

  // What the scoreboard leaves to the stream: the buffer a failed job must not touch, and the
  // compressed stream so far
  function void after_record(abz_stream_step step, cqe_t cqe);
    bit want_ok;
    want_ok = step.forced == ErrNone && step.predicted.err == ErrNone && !step.predicted.err_any;
    if (want_ok != (cqe.err == ErrNone)) begin
      diverged = 1;
      jobs_failed++;
    end
    if (cqe.err != ErrNone) begin
      if (step.job.more) check_kept_state(step);
      return;
    end
    if (want_ok && opcode == OpCompress) check_prefix(step);
    if (want_ok && step.job.more) contexts_checked++;
  endfunction

  function void check_kept_state(abz_stream_step step);
    bytes_t block;
    longint diff;
    if (step.job.ctx_out == null || diverged || step.state_open) return;
    mem.read_bytes(step.job.ctx_out.addr, CtxStateBytes, block);
    diff = abz_first_diff(block, step.kept_state);
    if (diff >= 0) fail(step.job, $sformatf("state block of %s changed at byte %0d by a failed job", step.job.ctx_out.describe(), diff));
  endfunction

  // The compressed stream up to a more job, closed with an empty final block and the trailer,
  // must inflate with zlib to the data so far and pass the stream checker. The scoreboard
  // inflates the whole stream after its last job.
  function void check_prefix(abz_stream_step step);
    abz_job job;
    bytes_t whole;
    bytes_t plain;
    bytes_t inflated;
    byte_q_t checked;
    int rc;
    int consumed;
    int unsigned n;
    longint diff;
    job = step.job;
    foreach (job.out[i]) stream_out.push_back(job.out[i]);
    foreach (job.src[i]) data.push_back(job.src[i]);
    if (!job.more) return;
    n = job.out.size();
    if (n < 4 || job.out[n-4] != 8'h00 || job.out[n-3] != 8'h00 || job.out[n-2] != 8'hff || job.out[n-1] != 8'hff) begin
      fail(job, "the output of a more job does not end with an empty stored block");
    end

    // Skip long streams, because inflating after every job costs the square of the length
    if (data.size() > WholeCheckBytes) return;
    plain = new[data.size()];
    foreach (plain[i]) plain[i] = data[i];
    close_stream(plain, whole);
    if (dict.size() != 0) rc = abz_zlib_dpi_pkg::inflate_bytes_dict(int'(framing), dict, whole, plain.size() + 64, inflated, consumed);
    else rc = abz_zlib_dpi_pkg::inflate_bytes(int'(framing), whole, plain.size() + 64, inflated, consumed);
    prefixes_inflated++;
    sb.inflate_checked++;
    if (rc < 0) begin
      fail(job, $sformatf("zlib cannot inflate the stream up to this job (rc %0d, %0d bytes)", rc, whole.size()));
    end else begin
      diff = abz_first_diff(inflated, plain);
      if (diff >= 0) fail(job, $sformatf("the stream up to this job inflates to other data at byte %0d (%0d vs %0d bytes)", diff, inflated.size(), plain.size()));
      if (consumed != whole.size()) fail(job, $sformatf("zlib used %0d of %0d stream bytes", consumed, whole.size()));
    end
    if (!(dict.size() != 0 ? parser.check(whole, int'(framing), checked, dict) : parser.check(whole, int'(framing), checked))) begin
      foreach (parser.errors[i]) fail(job, {"stream check: ", parser.errors[i]});
    end
    sb.streams_checked++;
  endfunction

  // Output so far with an empty final fixed block and the trailer
  function void close_stream(const ref bytes_t plain, ref bytes_t whole);
    byte_q_t bytes;
    int unsigned check;
    bytes = stream_out;
    bytes.push_back(8'h03);
    bytes.push_back(8'h00);
    if (framing == FrameZlib) begin
      check = abz_adler32(plain);
      for (int i = 3; i >= 0; i--) bytes.push_back(check[8*i+:8]);
    end else if (framing == FrameGzip) begin
      check = abz_crc32(plain);
      for (int i = 0; i < 4; i++) bytes.push_back(check[8*i+:8]);
      check = plain.size();
      for (int i = 0; i < 4; i++) bytes.push_back(check[8*i+:8]);
    end
    whole = new[bytes.size()];
    foreach (whole[i]) whole[i] = bytes[i];
  endfunction

  static function void report();
    int unsigned jobs;
    int unsigned contexts;
    int unsigned prefixes;
    if (all.size() == 0) return;
    jobs = 0;
    contexts = 0;
    prefixes = 0;
    foreach (all[i]) begin
      jobs += all[i].jobs_done;
      contexts += all[i].contexts_checked;
      prefixes += all[i].prefixes_inflated;
    end
    abz_info($sformatf("streams: %0d streams, %0d jobs checked, %0d contexts compared, %0d compressed prefixes inflated",
                       all.size(), jobs, contexts, prefixes));
  endfunction
endclass
