// Corner-case tests

// Repeats exactly 16,384 and 16,385 bytes back
class abz_test_match_distance extends abz_test;
  function new();
    super.new("match_distance");
  endfunction

  // Random bytes without zero, so every repeat ends at the zero filler around it
  function void pattern(int unsigned len, ref bytes_t out);
    out = new[len];
    foreach (out[i]) out[i] = byte'(rng.range(1, 255));
  endfunction

  function void place(ref bytes_t data, input int unsigned pos, const ref bytes_t part);
    foreach (part[i]) data[pos+i] = part[i];
  endfunction

  virtual task run();
    bytes_t plain;
    bytes_t first;
    bytes_t second;
    bytes_t third;
    abz_job jobs[$];
    int unsigned at_window;
    int unsigned past_window;
    framing_e framings[2] = '{FrameRaw, FrameZlib};
    bring_up(8'h03);

    // Two repeats at 16,384 (one aligned, one at lane 5) and one at 16,385, zero filler between
    pattern(64, first);
    pattern(64, second);
    pattern(48, third);
    plain = new[16685 + 48 + 100];
    foreach (plain[i]) plain[i] = 0;
    place(plain, 0, first);
    place(plain, 64, second);
    place(plain, 301, third);
    place(plain, 16384, first);
    place(plain, 16449, second);
    place(plain, 16685, third);

    // The model must take a match at 16,384 and none further back
`ifndef ABZ_TB_NO_MODEL
    begin
      bytes_t stream;
      void'(env.sb.model_stream(plain, FrameRaw, stream));
      at_window = 0;
      past_window = 0;
      foreach (env.sb.model.toks[i]) begin
        if (env.sb.model.toks[i].len == 0) continue;
        if (env.sb.model.toks[i].distance == 16384) begin
          at_window++;
          abz_info($sformatf("match_distance: model match at %0d, length %0d, distance 16384",
                             env.sb.model.toks[i].pos, env.sb.model.toks[i].len));
        end
        if (env.sb.model.toks[i].distance > 16384) past_window++;
        if (env.sb.model.toks[i].pos >= 16449 && env.sb.model.toks[i].pos < 16449 + 64) begin
          abz_error($sformatf("match_distance: model match inside the 16,385 repeat at %0d (distance %0d)",
                              env.sb.model.toks[i].pos, env.sb.model.toks[i].distance));
        end
      end
      abz_info($sformatf("match_distance: model gives %0d matches at 16,384 and %0d beyond", at_window, past_window));
      if (at_window < 2) abz_error("match_distance: the model does not match both repeats at 16,384");
      if (past_window != 0) abz_error("match_distance: the model matches beyond 16,384");
    end
`else
    abz_error("match_distance needs the reference model");
`endif

    // The scoreboard compares the engine's stream with the model bit for bit
    foreach (framings[f]) begin
      jobs.push_back(compress_job(f, plain, framings[f]));
      jobs[$].label = "repeats at 16,384 and 16,385";
    end
    run_jobs(jobs, "window-edge jobs");

    // Name the distances the engine used
`ifndef ABZ_TB_NO_MODEL
    foreach (jobs[i]) begin
      byte_q_t out;
      int unsigned limit;
      if (jobs[i].cqe.err != ErrNone) continue;
      limit = env.sb.stream_check.max_distance;
      env.sb.stream_check.max_distance = 32768;
      void'(env.sb.stream_check.check(jobs[i].out, int'(jobs[i].framing), out));
      env.sb.stream_check.max_distance = limit;
      abz_info($sformatf("match_distance: %s engine output uses distance 16384 %0d times, 16385 %0d times",
                         jobs[i].framing.name(), env.sb.stream_check.distance_count(16384),
                         env.sb.stream_check.distance_count(16385)));
      if (env.sb.stream_check.distance_count(16384) != at_window) begin
        abz_error($sformatf("match_distance: %s engine output has %0d matches at 16,384, the model %0d",
                            jobs[i].framing.name(), env.sb.stream_check.distance_count(16384), at_window));
      end
    end
`endif
  endtask
endclass

// SG list walks cut short: failed jobs, consumers that stop early, lists shorter than the buffer
class abz_test_sg_walk extends abz_test;
  function new();
    super.new("sg_walk");
  endfunction

  // SG buffer with the given piece lengths; len may exceed their sum
  function abz_buf list_buf(longint unsigned len, const ref int unsigned lens[$]);
    abz_buf buffer;
    bytes_t list;
    buffer = new();
    buffer.sg = 1;
    buffer.len = len;
    foreach (lens[i]) begin
      abz_buf::piece_t piece;
      piece.len = lens[i];
      piece.addr = env.host.alloc(piece.len, 64, rng.range(0, 63));
      buffer.pieces.push_back(piece);
    end
    buffer.sg_count = buffer.pieces.size();
    buffer.addr = env.host.alloc(16 * buffer.sg_count, 64, rng.range(0, 63));
    list = new[16 * buffer.sg_count];
    foreach (buffer.pieces[i]) begin
      sg_entry_t entry;
      entry.addr = buffer.pieces[i].addr;
      entry.len = buffer.pieces[i].len;
      entry.reserved = 0;
      for (int b = 0; b < 16; b++) list[16*i+b] = entry[b*8+:8];
    end
    env.mem.write_bytes(buffer.addr, list);
    return buffer;
  endfunction

  // Piece lengths that cover total bytes in the given number of entries, or fall short by short_by
  function void split(longint unsigned total, int unsigned entries, int unsigned leading_zero,
                      longint unsigned short_by, ref int unsigned lens[$]);
    longint unsigned left;
    lens.delete();
    repeat (leading_zero) lens.push_back(0);
    left = total - short_by;
    for (int i = 0; i < entries; i++) begin
      int unsigned piece;
      piece = i == entries - 1 ? left : rng.range(1, 2 * left / (entries - i) + 1);
      if (piece > left) piece = left;
      lens.push_back(piece);
      left -= piece;
    end
  endfunction

  function void expect_error(abz_job job, err_e code, string what);
    job.expect_kind = abz_job::ExpectErr;
    job.expect_err = code;
    job.label = what;
  endfunction

  virtual task run();
    abz_job jobs[$];
    abz_job job;
    bytes_t plain;
    bytes_t broken;
    int unsigned lens[$];
    bring_up(8'h0f);

    // Source read error on the third piece of a 64-entry list: the walk stops mid-list
    data(abz_data::DataText, 12000, plain);
    job = compress_job(0, plain, FrameZlib);
    split(plain.size(), 64, 0, 0, lens);
    job.src_buf = list_buf(plain.size(), lens);
    env.mem.inject(0, job.src_buf.pieces[2].addr, 1, RespSlvErr);
    expect_error(job, ErrSrcRead, "SLVERR on piece 2 of a 64-entry source list");
    jobs.push_back(job);

    // The same on the decompressor side
    job = decompress_job(1, plain, FrameGzip, 6);
    split(job.src.size(), 64, 0, 0, lens);
    job.src_buf = list_buf(job.src.size(), lens);
    env.mem.inject(0, job.src_buf.pieces[3].addr, 1, RespDecErr);
    expect_error(job, ErrSrcRead, "DECERR on piece 3 of a 64-entry decompress source list");
    jobs.push_back(job);

    // A stream that fails in its header: the decompressor stops reading its 64-entry list
    job = decompress_job(1, plain, FrameZlib, 6);
    job.src[0] = 8'h79;
    split(job.src.size(), 64, 0, 0, lens);
    job.src_buf = list_buf(job.src.size(), lens);
    expect_error(job, ErrZlibHeader, "bad zlib header, 64-entry source list");
    jobs.push_back(job);

    // A stream cut short by a broken block: the rest of a long list is not needed
    job = decompress_job(2, plain, FrameRaw, 6);
    job.src[0] = job.src[0] | 8'h06;
    split(job.src.size(), 48, 0, 0, lens);
    job.src_buf = list_buf(job.src.size(), lens);
    job.expect_kind = abz_job::ExpectAnyErr;
    job.label = "reserved block type, 48-entry source list";
    jobs.push_back(job);

    // A stream followed by spare bytes in further entries
    data(abz_data::DataBinary, 3000, plain);
    job = decompress_job(2, plain, FrameZlib, 9);
    broken = new[job.src.size() + 2000](job.src);
    for (int i = job.src.size(); i < broken.size(); i++) broken[i] = rng.byte_val();
    job.src = broken;
    split(job.src.size(), 40, 0, 0, lens);
    job.src_buf = list_buf(job.src.size(), lens);
    job.label = "stream with 2,000 spare bytes in a 40-entry source list";
    jobs.push_back(job);

    // Destination lists whose leading extents are empty
    data(abz_data::DataText, 9000, plain);
    job = compress_job(3, plain, FrameRaw);
    split(job.dst_buf.len, 6, 5, 0, lens);
    job.dst_buf = list_buf(job.dst_buf.len, lens);
    job.label = "destination list with 5 leading empty entries";
    jobs.push_back(job);
    job = decompress_job(3, plain, FrameGzip, 6);
    split(plain.size(), 6, 7, 0, lens);
    job.dst_buf = list_buf(plain.size(), lens);
    job.label = "decompress destination list with 7 leading empty entries";
    jobs.push_back(job);

    // Lists shorter than the buffer they describe
    data(abz_data::DataRuns, 7000, plain);
    job = compress_job(0, plain, FrameRaw);
    split(plain.size(), 10, 1, 500, lens);
    job.src_buf = list_buf(plain.size(), lens);
    expect_error(job, ErrSgShort, "source list 500 bytes short");
    jobs.push_back(job);
    job = decompress_job(1, plain, FrameZlib, 6);
    split(job.src.size(), 10, 0, 9, lens);
    job.src_buf = list_buf(job.src.size(), lens);
    expect_error(job, ErrSgShort, "decompress source list 9 bytes short");
    jobs.push_back(job);
    job = compress_job(2, plain, FrameGzip);
    split(job.dst_buf.len, 8, 0, 1, lens);
    job.dst_buf = list_buf(job.dst_buf.len, lens);
    expect_error(job, ErrSgShort, "destination list 1 byte short of a roomy dst_len");
    jobs.push_back(job);
    job = decompress_job(3, plain, FrameRaw, 6);
    split(plain.size(), 8, 0, 3000, lens);
    job.dst_buf = list_buf(plain.size(), lens);
    expect_error(job, ErrSgShort, "decompress destination list 3,000 bytes short");
    jobs.push_back(job);

    // Short lists that end in a run of empty entries, read in a later list burst than the
    // last extent, so the walk reaches the end of the list with no extent pending
    job = compress_job(1, plain, FrameZlib);
    split(plain.size(), 6, 0, 700, lens);
    repeat (12) lens.push_back(0);
    job.src_buf = list_buf(plain.size(), lens);
    expect_error(job, ErrSgShort, "source list 700 bytes short, ending in 12 empty entries");
    jobs.push_back(job);
    job = decompress_job(2, plain, FrameRaw, 6);
    split(plain.size(), 6, 0, 50, lens);
    repeat (12) lens.push_back(0);
    job.dst_buf = list_buf(plain.size(), lens);
    expect_error(job, ErrSgShort, "decompress destination list 50 bytes short, ending in 12 empty entries");
    jobs.push_back(job);

    // One short extent before 200 empty entries: the extent is taken long before the walk
    // has read to the end of its list
    job = compress_job(3, plain, FrameRaw);
    split(plain.size(), 1, 0, plain.size() - 100, lens);
    repeat (200) lens.push_back(0);
    job.src_buf = list_buf(plain.size(), lens);
    expect_error(job, ErrSgShort, "source list of one 100-byte extent and 200 empty entries");
    jobs.push_back(job);
    job = decompress_job(0, plain, FrameZlib, 6);
    split(plain.size(), 1, 0, plain.size() - 100, lens);
    repeat (200) lens.push_back(0);
    job.dst_buf = list_buf(plain.size(), lens);
    expect_error(job, ErrSgShort, "decompress destination list of one 100-byte extent and 200 empty entries");
    jobs.push_back(job);

    // Good jobs on every queue behind the failures
    for (int q = 0; q < 4; q++) begin
      data(abz_data::DataText, 5000, plain);
      jobs.push_back(compress_job(q, plain, FrameZlib, 1, 1, 12));
      jobs.push_back(decompress_job(q, plain, FrameRaw, 6, 1, 1, 12));
    end
    run_jobs(jobs, "list walk jobs");
    if (env.mem.injected != 2) abz_error($sformatf("%0d of 2 injected errors were reached", env.mem.injected));
  endtask
endclass

// Several hundred random jobs with backpressure, SG lists, verify, AXI errors and ECC errors
class abz_test_random_long extends abz_test;
  function new();
    super.new("random_long");
    injects_integrity = 1;
  endfunction

  virtual function void configure();
    env.mem.latency = rng.range(40, 200);
    env.mem.set_backpressure(rng.range(50, 85));
    env.mem.interleave = 1;
    env.axil.max_delay = rng.range(0, 3);
    abz_info($sformatf("%s: memory latency %0d, ready/valid %0d%%", name, env.mem.latency, env.mem.ar_ready_pct));
  endfunction

  // Pick an AXI error for a job, if any, and set its expectation
  function void maybe_axi_error(abz_job job, ref int unsigned planned);
    axi_resp_e resp;
    if (job.src.size() < 64 || !rng.chance(6)) return;
    resp = rng.chance(50) ? RespSlvErr : RespDecErr;
    job.expect_kind = abz_job::ExpectErr;
    planned++;
    case (rng.range(0, 2))
      0: begin
        if (job.src_buf.sg) begin
          env.mem.inject(0, job.src_buf.addr, 1, resp);
          job.expect_err = ErrSgRead;
        end else begin
          env.mem.inject(0, job.src_buf.addr + rng.range(0, job.src_buf.len - 1), 1, resp);
          job.expect_err = ErrSrcRead;
        end
      end
      1: begin
        if (job.dst_buf.sg) begin
          env.mem.inject(0, job.dst_buf.addr, 1, resp);
          job.expect_err = ErrSgRead;
        end else begin
          env.mem.inject(1, job.dst_buf.addr, 1, resp);
          job.expect_err = ErrDstWrite;
        end
      end
      default: begin
        if (job.src_buf.sg) begin
          int first;
          first = 0;
          while (job.src_buf.pieces[first].len == 0) first++;
          env.mem.inject(0, job.src_buf.pieces[first].addr, 1, resp);
          job.expect_err = ErrSrcRead;
        end else begin
          env.mem.inject(0, job.src_buf.addr, 1, resp);
          job.expect_err = ErrSrcRead;
        end
      end
    endcase
    job.label = $sformatf("%s on %s", resp.name(), abz_err_name(job.expect_err));
  endfunction

  // Fail a beat of some dictionaries of jobs that have no other planned error
  function void maybe_dict_error(abz_job job, ref int unsigned planned);
    axi_resp_e resp;
    if (job.dict_buf == null || job.expect_kind != abz_job::ExpectOk || !dict_rng.chance(10)) return;
    resp = dict_rng.chance(50) ? RespSlvErr : RespDecErr;
    env.mem.inject(0, job.dict_buf.addr + dict_rng.range(0, job.dict_buf.len - 1), 1, resp, 1,
                   job.opcode == OpDecompress ? RdIdDecDict : RdIdCompSrc);
    job.expect_kind = abz_job::ExpectErr;
    job.expect_err = ErrDictRead;
    job.label = $sformatf("%s, %s on a dictionary beat", job.label, resp.name());
    planned++;
  endfunction

  virtual task run();
    abz_job jobs[$];
    int unsigned count;
    int unsigned planned;
    int unsigned armed;
    bit [31:0] counts[NumMemIds];
    mem_id_e memory;
    count = 400;
    planned = 0;
    armed = 0;
    void'($value$plusargs("RANDOM_JOBS=%d", count));
    bring_up('1, 4, 4, 1);
    for (int i = 0; i < count; i++) begin
      bytes_t plain;
      int unsigned size;
      int unsigned q;
      bit src_sg;
      bit dst_sg;
      abz_job job;

      // Sizes spread over the powers of two up to 32 KiB, a few of 100 KiB
      size = rng.range(0, 1 << rng.range(0, 15));
      if (rng.chance(2)) size = 102400;
      q = rng.range(0, NumQueues - 1);
      src_sg = rng.chance(30);
      dst_sg = rng.chance(30);
      data(abz_data::kind_e'(rng.range(0, 5)), size, plain);
      if (rng.chance(50)) begin
        job = compress_job(q, plain, framing_e'(rng.range(0, 2)), src_sg, dst_sg, rng.range(1, 24));
        job.verify = rng.chance(20);
      end else begin
        job = decompress_job(q, plain, framing_e'(rng.range(0, 2)), rng.range(1, 9), src_sg, dst_sg, rng.range(1, 24));
      end
      maybe_dict(job);
      maybe_axi_error(job, planned);
      maybe_dict_error(job, planned);

      // Single-bit errors must be corrected without a trace in any output
      if (i % 16 == 8) begin
        memory = mem_id_e'(rng.range(0, 4));
        env.axil.write(RegEccInject, {23'h0, 1'b0, 5'h0, 3'(memory)});
        armed++;
      end
      env.host.submit(job);
      jobs.push_back(job);
      if (i % 50 == 49) abz_info($sformatf("random_long: %0d jobs submitted, %0d outstanding", i + 1, env.host.outstanding()));
    end
    env.host.wait_all("long random jobs");
    read_integrity(counts);
    foreach (counts[m]) begin
      abz_info($sformatf("random_long: ECC_COUNT[%0d] %s corrected %0d, uncorrectable %0d", m, mem_id_e'(m),
                         counts[m][15:0], counts[m][31:16]));
      if (counts[m][31:16] != 0) abz_error($sformatf("uncorrectable count %0d in %s after single-bit injections only",
                                                     counts[m][31:16], mem_id_e'(m)));
    end
    if (counts[MemDecTab] != 0) abz_error("decode table counter moved without a parity injection");
    abz_info($sformatf("random_long: %0d jobs, %0d AXI errors planned, %0d reached, %0d single-bit injections armed",
                       count, planned, env.mem.injected, armed));
    if (env.mem.injected != planned) abz_error($sformatf("%0d of %0d AXI errors were reached", env.mem.injected, planned));
  endtask
endclass

// All 286 literal/length symbols with Fibonacci-like counts, so the 15-bit limit must act
class abz_test_fibonacci extends abz_test;
  function new();
    super.new("fibonacci");
  endfunction

  virtual task run();
    bytes_t plain;
    abz_job jobs[$];
    bit found;
    bring_up(8'h03);

    // Try fixed seeds until the model confirms the block shape
    found = 0;
    for (int attempt = 0; attempt < 6 && !found; attempt++) begin
      abz_fib_data maker;
      abz_rng fixed;
      fixed = new(64'hf1b0_0000 + attempt);
      maker = new(fixed);
      maker.build(plain);
      abz_info($sformatf("fibonacci: attempt %0d, %0d bytes, %0d planned tokens not placed", attempt,
                         plain.size(), maker.skipped));
      found = model_shape(plain);
    end
    if (!found) abz_error("fibonacci: no attempt gave a first block with all 286 symbols and a limited code");

    // The engine's stream goes through the scoreboard: zlib, the stream parser and the model
    jobs.push_back(compress_job(0, plain, FrameZlib));
    jobs[0].label = "Fibonacci-like full alphabet";
    jobs.push_back(compress_job(1, plain, FrameRaw));
    jobs[1].label = "Fibonacci-like full alphabet";
    run_jobs(jobs, "Fibonacci jobs");
    foreach (jobs[i]) if (jobs[i].cqe.err == ErrNone) check_engine_codes(jobs[i]);
  endtask

  // Symbol counts of the model's first block, its tree before and after the limit
  function bit model_shape(const ref bytes_t plain);
`ifndef ABZ_TB_NO_MODEL
    bytes_t stream;
    int unsigned ll_freq[286];
    int unsigned freq[];
    int unsigned lens[];
    int unsigned used;
    int unsigned longest;
    abz_model_pkg::abz_tree_model tree;
    void'(env.sb.model_stream(plain, FrameRaw, stream));
    foreach (ll_freq[i]) ll_freq[i] = 0;
    ll_freq[256] = 1;
    foreach (env.sb.model.toks[i]) begin
      abz_model_pkg::abz_lz_tok_t tok;
      tok = env.sb.model.toks[i];
      if (tok.pos >= env.sb.model.blocks[0].len) break;
      if (tok.len == 0) ll_freq[plain[tok.pos]]++;
      else ll_freq[257+abz_model_pkg::abz_len_index(tok.len)]++;
    end
    used = 0;
    foreach (ll_freq[i]) if (ll_freq[i] != 0) used++;
    freq = new[286];
    foreach (freq[i]) freq[i] = ll_freq[i];
    tree = new();
    tree.lengths(freq, 15, lens);
    longest = 0;
    foreach (lens[i]) if (lens[i] > longest) longest = lens[i];
    abz_info($sformatf("fibonacci: model block 0 is %s, %0d bytes, %0d of 286 literal/length symbols used",
                       env.sb.model.blocks[0].kind.name(), env.sb.model.blocks[0].len, used));
    abz_info($sformatf("fibonacci: counts of length codes 257 to 285: %s", counts_text(ll_freq, 257, 286)));
    abz_info($sformatf("fibonacci: tree depth %0d before the limit, longest code %0d after, limited %0d",
                       tree.max_depth_seen, longest, tree.limited));
    return used == 286 && tree.limited && tree.max_depth_seen > 15 && longest == 15 &&
           env.sb.model.blocks[0].kind == abz_model_pkg::BlockDynamic && env.sb.model.blocks[0].len == 65536;
`else
    abz_error("fibonacci needs the reference model");
    return 0;
`endif
  endfunction

  function string counts_text(const ref int unsigned counts[286], input int first, input int last);
    string text;
    text = "";
    for (int i = first; i < last; i++) text = $sformatf("%s%s%0d", text, i == first ? "" : " ", counts[i]);
    return text;
  endfunction

  // Kraft sum and length limit of every code of the engine's stream, from the stream parser
  function void check_engine_codes(abz_job job);
`ifndef ABZ_TB_NO_MODEL
    abz_model_pkg::abz_stream_checker parser;
    byte_q_t out;
    bit first_ll;
    parser = new();
    if (!parser.check(job.out, int'(job.framing), out)) begin
      foreach (parser.errors[i]) abz_error($sformatf("fibonacci: %s: %s", job.framing.name(), parser.errors[i]));
    end
    first_ll = 1;
    foreach (parser.code_notes[i]) begin
      abz_model_pkg::abz_code_note_t note;
      note = parser.code_notes[i];
      abz_info($sformatf("fibonacci: %s engine code %-15s %3d used, longest %2d bits, Kraft sum %0d/32768",
                         job.framing.name(), note.kind, note.used, note.max_len, note.kraft));
      if (note.kind == "literal/length" && first_ll) begin
        first_ll = 0;
        if (note.used != 286 || note.max_len != 15 || note.kraft != 32768) begin
          abz_error($sformatf("fibonacci: first literal/length code has %0d symbols, longest %0d, Kraft %0d/32768",
                              note.used, note.max_len, note.kraft));
        end else begin
          abz_info("fibonacci: first block code checked, 286 symbols, limited to 15 bits, Kraft sum exactly 1");
        end
      end
    end
    if (first_ll) abz_error($sformatf("fibonacci: %s engine stream holds no dynamic block", job.framing.name()));
`endif
  endfunction
endclass

// One compress job alone, its input read from +REPLAY=<file> and its framing from
// +REPLAY_FRAMING=<0 to 2>, to rerun a job that failed in a longer test
class abz_test_replay extends abz_test;
  function new();
    super.new("replay");
  endfunction

  virtual task run();
    abz_job jobs[$];
    bytes_t plain;
    string file_name;
    int framing;
    framing = 1;
    if (!$value$plusargs("REPLAY=%s", file_name)) abz_fatal("replay: no +REPLAY=<file> given");
    void'($value$plusargs("REPLAY_FRAMING=%d", framing));
    if (!abz_data::load_file(file_name, plain)) abz_fatal($sformatf("replay: cannot read %s", file_name));
    abz_info($sformatf("replay: %0d bytes from %s, framing %0d", plain.size(), file_name, framing));
    bring_up(8'h01);
    jobs.push_back(compress_job(0, plain, framing_e'(framing)));
    run_jobs(jobs, "replayed job");
  endtask
endclass
