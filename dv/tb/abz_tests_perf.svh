// Performance tests

// Compressor throughput on 64 KiB jobs of one data class
class abz_test_perf_compress extends abz_test;
  abz_data::kind_e kind;

  function new(string name, abz_data::kind_e kind);
    super.new(name);
    this.kind = kind;
  endfunction

  virtual function void configure();
    env.mem.latency = 150;
    env.mem.set_backpressure(100);
    env.axil.max_delay = 0;
  endfunction

  virtual task run();
    abz_job jobs[$];
    abz_job single[$];
    longint unsigned cycles;
    real rate;
    string conditions;
    int unsigned count;
    count = 32;
    void'($value$plusargs("PERF_JOBS=%d", count));
    bring_up('1);
    conditions = $sformatf("%s data, 150-cycle memory, no backpressure, doorbell to last record", kind.name());

    // Many jobs over every queue
    for (int i = 0; i < count; i++) begin
      bytes_t plain;
      data(kind, 65536, plain);
      jobs.push_back(compress_job(i % NumQueues, plain, FrameRaw));
    end
    foreach (jobs[i]) env.host.submit(jobs[i], 0);
    env.host.first_doorbell = 0;
    env.host.last_record = 0;
    for (int q = 0; q < NumQueues; q++) env.host.ring_doorbell(q);
    env.host.wait_all("throughput jobs");
    cycles = env.host.last_record - env.host.first_doorbell;
    rate = real'(count) * 65536.0 / real'(cycles);
    figure($sformatf("compress %0d x 64 KiB over 8 queues", count), rate, "B/cycle", ">= 7",
           rate >= 7.0, $sformatf("%0d cycles, %s", cycles, conditions));

    // One job alone, reported beside
    begin
      bytes_t plain;
      data(kind, 65536, plain);
      single.push_back(compress_job(0, plain, FrameRaw));
    end
    env.wait_cycles(200);
    env.host.submit(single[0]);
    env.host.wait_all("single job");
    cycles = single[0].done_cycle - single[0].submit_cycle;
    rate = 65536.0 / real'(cycles);
    figure("compress 1 x 64 KiB (reported)", rate, "B/cycle", "-", 1'b1,
           $sformatf("%0d cycles, %s", cycles, conditions));
  endtask
endclass

// Latency of a lone 4 KiB compress job
class abz_test_perf_latency extends abz_test;
  function new();
    super.new("perf_latency");
  endfunction

  virtual function void configure();
    env.mem.latency = 150;
    env.mem.set_backpressure(100);
    env.axil.max_delay = 0;
  endfunction

  virtual task run();
    bytes_t text;
    bytes_t alphabet;
    bring_up(8'h03);
    data(abz_data::DataText, 4096, text);
    data(abz_data::DataAlphabet, 4096, alphabet);
    report_symbols("4 KiB full alphabet", alphabet);
    measure("4 KiB text, plain buffers", text, 0, 0, 1);
    measure("4 KiB full alphabet, plain buffers", alphabet, 0, 0, 1);
    measure("4 KiB full alphabet, 8-entry SG source", alphabet, 1, 0, 1);
    measure("4 KiB text, verify (reported)", text, 0, 1, 0);
    measure("4 KiB full alphabet, SG source, verify (reported)", alphabet, 1, 1, 0);
    behind_verify(0);
    behind_verify(1);
  endtask

  // Latency of a decompress job sent while a long compress job is in its encode phase,
  // with and without verify, to show what the inflate pass of a verified job costs
  task behind_verify(bit verify);
    abz_job jobs[$];
    bytes_t text;
    longint unsigned cycles;
    env.wait_cycles(300);
    data(abz_data::DataText, 65536, text);
    jobs.push_back(compress_job(0, text, FrameRaw));
    jobs[0].verify = verify;
    // A verify stream joins the decompressor once its first output word exists, so wait
    // past the first block's match and tree phases (about 8,192 and 1,100 cycles)
    env.host.submit(jobs[0]);
    env.wait_cycles(11000);
    data(abz_data::DataText, 4096, text);
    jobs.push_back(decompress_job(1, text, FrameZlib, 6));
    env.host.submit(jobs[1]);
    env.host.wait_all("job behind a long compress job");
    figure($sformatf("64 KiB%s compress alone on its datapath", abz_pick(verify, " verified", "")),
           real'(jobs[0].done_cycle - jobs[0].submit_cycle), "cycles", "-", 1'b1,
           "150-cycle memory, no backpressure, doorbell to record write");
    cycles = jobs[1].done_cycle - jobs[1].submit_cycle;
    figure($sformatf("4 KiB decompress behind a 64 KiB%s compress", abz_pick(verify, " verified", "")),
           real'(cycles), "cycles", "-", 1'b1, "150-cycle memory, no backpressure, doorbell to record write");
  endtask

  function void report_symbols(string what, const ref bytes_t plain);
    int unsigned ll_count;
    int unsigned dist_count;
    if (model_symbols(plain, ll_count, dist_count)) begin
      abz_info($sformatf("perf_latency: %s, %0d of 286 literal/length symbols and %0d of 30 distance codes used",
                         what, ll_count, dist_count));
    end
  endfunction

  task measure(string what, const ref bytes_t plain, input bit src_sg, input bit verify, input bit target);
    abz_job jobs[$];
    longint unsigned cycles;
    jobs.push_back(compress_job(0, plain, FrameRaw, src_sg, 0, 8));
    jobs[0].verify = verify;
    env.wait_cycles(300);
    run_jobs(jobs, what);
    cycles = jobs[0].done_cycle - jobs[0].submit_cycle;
    figure(what, real'(cycles), "cycles", abz_pick(target, "<= 3000", "-"), !target || cycles <= 3000,
           "150-cycle memory, no backpressure, doorbell to record write");
  endtask
endclass

// Decompressor throughput on level 6 corpus streams
class abz_test_perf_decompress extends abz_test;
  function new();
    super.new("perf_decompress");
  endfunction

  virtual function void configure();
    env.mem.latency = 150;
    env.mem.set_backpressure(100);
    env.axil.max_delay = 0;
  endfunction

  string names[$];
  string cuts[$];

  longint unsigned total_bytes;
  longint unsigned total_cycles;
  int unsigned total_streams;
  string per_cut;

  virtual task run();
    real rate;
    if (load_manifest(names, cuts) == 0) abz_fatal({"no corpus manifest in ", env.corpus_dir});
    bring_up('1);
    total_bytes = 0;
    total_cycles = 0;
    total_streams = 0;
    per_cut = "";
    measure("whole");
    measure("piece4k");
    measure("piece64k");

    // Every level 6 stream of the corpus, weighted by its output bytes
    rate = real'(total_bytes) / real'(total_cycles);
    figure("decompress corpus, every level 6 stream", rate, "B/cycle", ">= 2.5", rate >= 2.5,
           $sformatf("%0d streams, %0d bytes out, %0d cycles, per cut: %s, 150-cycle memory",
                     total_streams, total_bytes, total_cycles, per_cut));
  endtask

  // All streams of one corpus cut, submitted at once over the eight queues
  task measure(string cut);
    abz_job jobs[$];
    bytes_t plain;
    longint unsigned out_bytes;
    longint unsigned cycles;
    real rate;
    out_bytes = 0;
    foreach (names[i]) begin
      if (cuts[i] != cut) continue;
      load_corpus_file(names[i], plain);
      jobs.push_back(decompress_job(jobs.size() % NumQueues, plain, FrameZlib, 6));
      jobs[$].label = names[i];
      out_bytes += plain.size();
    end
    env.wait_cycles(200);
    foreach (jobs[i]) env.host.submit(jobs[i], 0);
    env.host.first_doorbell = 0;
    env.host.last_record = 0;
    for (int q = 0; q < NumQueues; q++) env.host.ring_doorbell(q);
    env.host.wait_all({cut, " corpus streams"});
    cycles = env.host.last_record - env.host.first_doorbell;
    rate = real'(out_bytes) / real'(cycles);
    figure($sformatf("decompress corpus %s, level 6 (reported)", cut), rate, "B/cycle", "-", 1'b1,
           $sformatf("%0d streams, %0d bytes out, %0d cycles, 150-cycle memory", jobs.size(), out_bytes, cycles));
    total_bytes += out_bytes;
    total_cycles += cycles;
    total_streams += jobs.size();
    per_cut = $sformatf("%s%s%s %.3f", per_cut, abz_pick(per_cut == "", "", ", "), cut, rate);
  endtask
endclass

// Latency of 4 KiB jobs that use every literal/length symbol one block allows
class abz_test_perf_alphabet extends abz_test;
  function new();
    super.new("perf_alphabet");
  endfunction

  // A single block never holds a 3-byte match, so 285 of the 286 symbols is the most
  localparam int unsigned FullSymbols = 285;
  localparam int unsigned Attempts = 30;

  // One length from each length code from 4 to 258, in the middle of the code's range
  int unsigned lengths[28] = '{258, 243, 211, 179, 147, 123, 107, 91, 75, 63, 55, 47, 39, 33, 29, 25, 21,
                               18, 16, 14, 12, 10, 9, 8, 7, 6, 5, 4};

  typedef struct {
    int unsigned lo;
    int unsigned hi;
  } span_t;

  span_t fresh[$];
  int unsigned pos;

  virtual function void configure();
    env.mem.latency = 150;
    env.mem.set_backpressure(100);
    env.axil.max_delay = 0;
  endfunction

  // Random bytes that no earlier part of the job holds
  function void add_fresh(ref bytes_t plain, input int unsigned count);
    span_t span;
    span.lo = pos;
    for (int i = 0; i < count && pos < plain.size(); i++) plain[pos++] = rng.byte_val();
    span.hi = pos;
    if (span.hi > span.lo) fresh.push_back(span);
  endfunction

  // Copy count bytes from distance back, then a byte that ends the match
  function void add_copy(ref bytes_t plain, input int unsigned distance, input int unsigned count);
    byte unsigned stop;
    for (int i = 0; i < count; i++) begin
      plain[pos] = plain[pos-distance];
      pos++;
    end
    do stop = rng.byte_val(); while (stop == plain[pos-distance]);
    plain[pos++] = stop;
  endfunction

  function bit in_fresh(int unsigned lo, int unsigned hi);
    foreach (fresh[i]) if (lo >= fresh[i].lo && hi <= fresh[i].hi) return 1;
    return 0;
  endfunction

  function void build(ref bytes_t plain);
    int unsigned chain;
    plain = new[4096];
    fresh.delete();
    pos = 0;

    // Every byte value once, in random order
    for (int i = 0; i < 256; i++) plain[i] = byte'(i);
    for (int i = 255; i > 0; i--) begin
      int unsigned j;
      byte unsigned swap;
      j = rng.range(0, i);
      swap = plain[i];
      plain[i] = plain[j];
      plain[j] = swap;
    end
    pos = 256;
    fresh.push_back('{0, 256});

    // Each length code once, every copy a shorter prefix of the one before
    chain = pos;
    add_fresh(plain, 258);
    foreach (lengths[i]) begin
      int unsigned from;
      from = chain;
      add_fresh(plain, rng.range(0, 40));
      chain = pos;
      add_copy(plain, pos - from, lengths[i]);
    end

    // Short copies from fresh bytes far back, for the wide distance codes
    for (int code = 14; code < 24; code++) begin
      for (int tries = 0; tries < 50; tries++) begin
        int unsigned distance;
        distance = rng.range(abz_model_pkg::DistBase[code], abz_model_pkg::DistBase[code+1] - 1);
        if (distance > pos || !in_fresh(pos - distance, pos - distance + 7)) continue;
        add_copy(plain, distance, 6);
        add_fresh(plain, rng.range(2, 12));
        break;
      end
    end

    // Runs and short periods for distances 1 to 4
    for (int period = 1; period <= 4; period++) begin
      add_fresh(plain, period);
      add_copy(plain, period, 12);
      add_fresh(plain, 4);
    end
    add_fresh(plain, plain.size() - pos);
  endfunction

  virtual task run();
    bytes_t plain;
    int unsigned ll_count;
    int unsigned dist_count;
    bit found;
    bring_up(8'h03);

    // Draw the data until the model's block holds every symbol it can
    found = 0;
    for (int attempt = 0; attempt < Attempts && !found; attempt++) begin
      build(plain);
      if (!model_symbols(plain, ll_count, dist_count)) break;
      abz_info($sformatf("perf_alphabet: attempt %0d, %0d of 286 literal/length symbols and %0d distance codes",
                         attempt, ll_count, dist_count));
      found = ll_count == FullSymbols && env.sb.model.blocks.size() == 1 &&
              env.sb.model.blocks[0].kind == abz_model_pkg::BlockDynamic;
    end
    if (!found) abz_error($sformatf("no attempt gave a dynamic block with %0d literal/length symbols", FullSymbols));

    measure($sformatf("4 KiB, %0d symbols, plain buffers", FullSymbols), plain, 0);
    measure($sformatf("4 KiB, %0d symbols, 8-entry SG source", FullSymbols), plain, 1);
  endtask

  task measure(string what, const ref bytes_t plain, input bit src_sg);
    abz_job jobs[$];
    longint unsigned cycles;
    jobs.push_back(compress_job(0, plain, FrameRaw, src_sg, 0, 8));
    env.wait_cycles(300);
    run_jobs(jobs, what);
    cycles = jobs[0].done_cycle - jobs[0].submit_cycle;
    figure(what, real'(cycles), "cycles", "<= 3000", cycles <= 3000,
           "150-cycle memory, no backpressure, doorbell to record write");
  endtask
endclass

// Test by name
function automatic abz_test abz_make_test(string name);
  abz_test_smoke smoke;
  abz_test_sizes sizes;
  abz_test_queues queues;
  abz_test_ring_wrap ring_wrap;
  abz_test_cq_full cq_full;
  abz_test_sg sg;
  abz_test_axi_errors axi_errors;
  abz_test_bad_desc bad_desc;
  abz_test_dst_exact dst_exact;
  abz_test_long_short long_short;
  abz_test_corpus corpus;
  abz_test_fuzz fuzz;
  abz_test_reset_traffic reset_traffic;
  abz_test_reset_quiesce reset_quiesce;
  abz_test_queue_disable queue_disable;
  abz_test_ecc ecc;
  abz_test_queue_errors queue_errors;
  abz_test_random random_mix;
  abz_test_verify_mix verify_mix;
  abz_test_verify_errors verify_errors;
  abz_test_verify_compare verify_compare;
  abz_test_perf_verify perf_verify;
  abz_test_perf_compress perf_compress;
  abz_test_perf_latency perf_latency;
  abz_test_perf_decompress perf_decompress;
  abz_test_match_distance match_distance;
  abz_test_fibonacci fibonacci;
  abz_test_fuzz_wide fuzz_wide;
  abz_test_random_long random_long;
  abz_test_sg_walk sg_walk;
  abz_test_replay replay;
  abz_test_record_parked record_parked;
  abz_test_quiesce_mid_job quiesce_mid_job;
  abz_test_reset_first_group reset_first_group;
  abz_test_match_wrap match_wrap;
  abz_test_bank_wait bank_wait;
  abz_test_perf_alphabet perf_alphabet;
  abz_test_dict_compress dict_compress;
  abz_test_dict_decompress dict_decompress;
  abz_test_dict_errors dict_errors;
  abz_test_dict_verify dict_verify;
  abz_test_dict_reset dict_reset;
  abz_test_perf_dict_load perf_dict_load;
  abz_test_perf_dict_latency perf_dict_latency;
  abz_test_stream_compress stream_compress;
  abz_test_stream_decompress stream_decompress;
  abz_test_stream_errors stream_errors;
  abz_test_stream_verify stream_verify;
  abz_test_stream_reset stream_reset;
  abz_test_stream_queue stream_queue;
  abz_test_perf_stream perf_stream;
  abz_test_deep_compress deep_compress;
  abz_test_deep_verify deep_verify;
  abz_test_deep_errors deep_errors;
  abz_test_perf_deep perf_deep_class;
  abz_test_perf_deep_mix perf_deep;
  abz_test_header_cuts header_cuts;
  abz_test_fail_then_good fail_then_good;
  abz_test_cut_literal cut_literal;
  abz_test_overflow_runs overflow_runs;
  case (name)
    "smoke": begin smoke = new(); return smoke; end
    "sizes": begin sizes = new(); return sizes; end
    "queues": begin queues = new(); return queues; end
    "ring_wrap": begin ring_wrap = new(); return ring_wrap; end
    "cq_full": begin cq_full = new(); return cq_full; end
    "sg": begin sg = new(); return sg; end
    "axi_errors": begin axi_errors = new(); return axi_errors; end
    "bad_desc": begin bad_desc = new(); return bad_desc; end
    "dst_exact": begin dst_exact = new(); return dst_exact; end
    "long_short": begin long_short = new(); return long_short; end
    "corpus": begin corpus = new(); return corpus; end
    "fuzz": begin fuzz = new(); return fuzz; end
    "reset_traffic": begin reset_traffic = new(); return reset_traffic; end
    "reset_quiesce": begin reset_quiesce = new(); return reset_quiesce; end
    "queue_disable": begin queue_disable = new(); return queue_disable; end
    "ecc": begin ecc = new(); return ecc; end
    "queue_errors": begin queue_errors = new(); return queue_errors; end
    "random": begin random_mix = new(); return random_mix; end
    "verify_mix": begin verify_mix = new(); return verify_mix; end
    "verify_errors": begin verify_errors = new(); return verify_errors; end
    "verify_compare": begin verify_compare = new(); return verify_compare; end
    "perf_verify": begin perf_verify = new(); return perf_verify; end
    "perf_compress_text": begin perf_compress = new(name, abz_data::DataText); return perf_compress; end
    "perf_compress_binary": begin perf_compress = new(name, abz_data::DataBinary); return perf_compress; end
    "perf_compress_literal": begin perf_compress = new(name, abz_data::DataLiteral); return perf_compress; end
    "perf_compress_random": begin perf_compress = new(name, abz_data::DataRandom); return perf_compress; end
    "perf_latency": begin perf_latency = new(); return perf_latency; end
    "perf_decompress": begin perf_decompress = new(); return perf_decompress; end
    "match_distance": begin match_distance = new(); return match_distance; end
    "fibonacci": begin fibonacci = new(); return fibonacci; end
    "fuzz_wide": begin fuzz_wide = new(); return fuzz_wide; end
    "random_long": begin random_long = new(); return random_long; end
    "sg_walk": begin sg_walk = new(); return sg_walk; end
    "replay": begin replay = new(); return replay; end
    "record_parked": begin record_parked = new(); return record_parked; end
    "quiesce_mid_job": begin quiesce_mid_job = new(); return quiesce_mid_job; end
    "reset_first_group": begin reset_first_group = new(); return reset_first_group; end
    "match_wrap": begin match_wrap = new(); return match_wrap; end
    "bank_wait": begin bank_wait = new(); return bank_wait; end
    "perf_alphabet": begin perf_alphabet = new(); return perf_alphabet; end
    "dict_compress": begin dict_compress = new(); return dict_compress; end
    "dict_decompress": begin dict_decompress = new(); return dict_decompress; end
    "dict_errors": begin dict_errors = new(); return dict_errors; end
    "dict_verify", "dict_verify_cancel": begin dict_verify = new(name); return dict_verify; end
    "dict_reset": begin dict_reset = new(); return dict_reset; end
    "perf_dict_load": begin perf_dict_load = new(); return perf_dict_load; end
    "perf_dict_latency": begin perf_dict_latency = new(); return perf_dict_latency; end
    "stream_compress": begin stream_compress = new(); return stream_compress; end
    "stream_decompress": begin stream_decompress = new(); return stream_decompress; end
    "stream_errors": begin stream_errors = new(); return stream_errors; end
    "stream_verify": begin stream_verify = new(); return stream_verify; end
    "stream_reset": begin stream_reset = new(); return stream_reset; end
    "stream_queue": begin stream_queue = new(); return stream_queue; end
    "perf_stream", "perf_stream_load": begin perf_stream = new(name); return perf_stream; end
    "deep_compress", "deep_window", "deep_wrap": begin deep_compress = new(name); return deep_compress; end
    "deep_verify": begin deep_verify = new(); return deep_verify; end
    "deep_errors": begin deep_errors = new(); return deep_errors; end
    "perf_deep": begin perf_deep = new(); return perf_deep; end
    "header_cuts": begin header_cuts = new(); return header_cuts; end
    "perf_deep_text": begin perf_deep_class = new(name, "text"); return perf_deep_class; end
    "perf_deep_source": begin perf_deep_class = new(name, "source"); return perf_deep_class; end
    "perf_deep_binary": begin perf_deep_class = new(name, "binary"); return perf_deep_class; end
    "perf_deep_synthetic": begin perf_deep_class = new(name, "synthetic"); return perf_deep_class; end
    "fail_then_good": begin fail_then_good = new(); return fail_then_good; end
    "cut_literal": begin cut_literal = new(); return cut_literal; end
    "overflow_runs": begin overflow_runs = new(); return overflow_runs; end
    default: return null;
  endcase
endfunction
