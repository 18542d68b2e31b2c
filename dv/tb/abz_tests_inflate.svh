// Decompressor error-path tests

// Code-length symbol of a dynamic header and the value of its extra bits
typedef struct {
  int unsigned symbol;
  int unsigned extra;
} abz_length_item_t;

// Deflate stream written bit by bit, so that a test knows where every code ends
class abz_built_stream;
  abz_model_pkg::abz_bit_writer writer;
  framing_e        framing;
  byte_q_t         plain;
  longint unsigned ends[$];
  longint unsigned item_ends[$];
  int unsigned     ll_lengths[];
  int unsigned     ll_codes[];
  int unsigned     dist_lengths[];
  int unsigned     dist_codes[];
  longint unsigned data_start;
  bit              every_cl_symbol;

  function new(framing_e framing);
    this.framing = framing;
    writer = new();
    case (framing)
      FrameZlib: begin
        writer.put_byte(8'h78);
        writer.put_byte(8'h01);
      end
      FrameGzip: begin
        byte unsigned header[10] = '{8'h1f, 8'h8b, 8'h08, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'hff};
        foreach (header[i]) writer.put_byte(header[i]);
      end
      default: ;
    endcase
  endfunction

  function longint unsigned bits();
    return writer.total_bits();
  endfunction

  // Canonical codes of a set of code lengths
  static function void assign_codes(int unsigned lengths[], ref int unsigned codes[]);
    int unsigned count[16];
    int unsigned next[16];
    int unsigned code;
    codes = new[lengths.size()];
    foreach (count[i]) count[i] = 0;
    foreach (lengths[i]) if (lengths[i] != 0) count[lengths[i]]++;
    code = 0;
    next[0] = 0;
    for (int len = 1; len < 16; len++) begin
      code = (code + count[len-1]) << 1;
      next[len] = code;
    end
    foreach (lengths[i]) begin
      codes[i] = 0;
      if (lengths[i] != 0) begin
        codes[i] = next[lengths[i]];
        next[lengths[i]]++;
      end
    end
  endfunction

  // Literal/length lengths of a code over a few literals and the end-of-block symbol
  static function void literal_code(const ref byte unsigned letters[$], const ref int unsigned widths[$],
                                    input int unsigned end_width, ref int unsigned lengths[]);
    lengths = new[257];
    foreach (lengths[i]) lengths[i] = 0;
    foreach (letters[i]) lengths[letters[i]] = widths[i];
    lengths[256] = end_width;
  endfunction

  // Code-length symbols of a list of lengths. The first explicit_zeros zero lengths are sent one
  // symbol each, which lengthens the header parse, and the other zero runs as repeats.
  static function void length_items(int unsigned lengths[], int unsigned explicit_zeros,
                                    ref abz_length_item_t items[$]);
    abz_length_item_t item;
    int unsigned at;
    int unsigned zeros_left;
    at = 0;
    zeros_left = explicit_zeros;
    while (at < lengths.size()) begin
      int unsigned run;
      if (lengths[at] != 0) begin
        item.symbol = lengths[at];
        item.extra = 0;
        items.push_back(item);
        at++;
        continue;
      end
      run = 0;
      while (at + run < lengths.size() && lengths[at+run] == 0) run++;

      // Spend the explicit zeros first
      while (run > 0 && zeros_left > 0) begin
        item.symbol = 0;
        item.extra = 0;
        items.push_back(item);
        run--;
        at++;
        zeros_left--;
      end

      // Send the rest of the run as repeats
      while (run >= 11) begin
        int unsigned take;
        take = run > 138 ? 138 : run;
        item.symbol = 18;
        item.extra = take - 11;
        items.push_back(item);
        run -= take;
        at += take;
      end
      if (run >= 3) begin
        item.symbol = 17;
        item.extra = run - 3;
        items.push_back(item);
        at += run;
        run = 0;
      end
      while (run > 0) begin
        item.symbol = 0;
        item.extra = 0;
        items.push_back(item);
        run--;
        at++;
      end
    end
  endfunction

  // Dynamic block header. The code-length code is complete over the symbols the items use, or
  // over all 19 when every_cl_symbol is set, as zlib often sends it.
  function void dynamic_header(bit last, int unsigned ll_count, int unsigned dist_count,
                               abz_length_item_t items[$]);
    int unsigned order[19] = '{16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15};
    int unsigned extra_bits[19];
    int unsigned cl_lengths[];
    int unsigned cl_codes[];
    bit used[19];
    int unsigned symbols[$];
    int unsigned width;
    int unsigned short_count;
    int unsigned cl_count;
    cl_lengths = new[19];
    foreach (extra_bits[i]) extra_bits[i] = i == 16 ? 2 : i == 17 ? 3 : i == 18 ? 7 : 0;
    foreach (used[i]) used[i] = 0;
    foreach (items[i]) used[items[i].symbol] = 1;

    // Use a second symbol when only one is needed, because one used length is incomplete
    foreach (order[i]) if (used[order[i]] || every_cl_symbol) symbols.push_back(order[i]);
    if (symbols.size() < 2) begin
      foreach (order[i]) begin
        if (!used[order[i]]) begin
          symbols.push_back(order[i]);
          break;
        end
      end
    end

    // Give the first symbols one bit less, so that the code is complete
    width = 1;
    while ((1 << width) < symbols.size()) width++;
    short_count = (1 << width) - symbols.size();
    foreach (cl_lengths[i]) cl_lengths[i] = 0;
    foreach (symbols[i]) cl_lengths[symbols[i]] = i < short_count ? width - 1 : width;
    assign_codes(cl_lengths, cl_codes);

    cl_count = 4;
    foreach (order[i]) if (cl_lengths[order[i]] != 0 && i + 1 > cl_count) cl_count = i + 1;

    writer.put(last, 1);
    writer.put(2, 2);
    writer.put(ll_count - 257, 5);
    writer.put(dist_count - 1, 5);
    writer.put(cl_count - 4, 4);
    for (int i = 0; i < cl_count; i++) writer.put(cl_lengths[order[i]], 3);
    foreach (items[i]) begin
      writer.put_code(cl_codes[items[i].symbol], cl_lengths[items[i].symbol]);
      writer.put(items[i].extra, extra_bits[items[i].symbol]);
      item_ends.push_back(writer.total_bits());
    end
  endfunction

  // Header and codes of a dynamic block whose lengths are sent as they are
  function void dynamic_block(bit last, int unsigned literal_lengths[], int unsigned distance_lengths[], int unsigned explicit_zeros = 0);
    abz_length_item_t items[$];
    length_items(literal_lengths, explicit_zeros, items);
    length_items(distance_lengths, 0, items);
    dynamic_header(last, literal_lengths.size(), distance_lengths.size(), items);
    ll_lengths = literal_lengths;
    dist_lengths = distance_lengths;
    assign_codes(ll_lengths, ll_codes);
    assign_codes(dist_lengths, dist_codes);
    data_start = writer.total_bits();
  endfunction

  function void literal(byte unsigned value);
    writer.put_code(ll_codes[value], ll_lengths[value]);
    plain.push_back(value);
    ends.push_back(writer.total_bits());
  endfunction

  function void end_block();
    writer.put_code(ll_codes[256], ll_lengths[256]);
  endfunction

  function void stored(bit last, const ref bytes_t data);
    writer.put(last, 1);
    writer.put(0, 2);
    writer.align();
    writer.put(data.size(), 16);
    writer.put(~data.size(), 16);
    foreach (data[i]) begin
      writer.put_byte(data[i]);
      plain.push_back(data[i]);
      ends.push_back(writer.total_bits());
    end
  endfunction

  // Align and append the trailer of the framing
  function void finish();
    bytes_t out;
    int unsigned check;
    writer.align();
    out = new[plain.size()];
    foreach (out[i]) out[i] = plain[i];
    case (framing)
      FrameZlib: begin
        check = abz_adler32(out);
        for (int i = 3; i >= 0; i--) writer.put_byte(check[8*i+:8]);
      end
      FrameGzip: begin
        check = abz_crc32(out);
        for (int i = 0; i < 4; i++) writer.put_byte(check[8*i+:8]);
        check = out.size();
        for (int i = 0; i < 4; i++) writer.put_byte(check[8*i+:8]);
      end
      default: ;
    endcase
  endfunction

  // Bytes written so far, the last partial byte filled with zeros
  function void take(ref bytes_t out);
    int unsigned count;
    count = writer.bytes.size();
    out = new[count + (writer.bit_pos() != 0)];
    for (int i = 0; i < count; i++) out[i] = writer.bytes[i];
    if (writer.bit_pos() != 0) out[count] = 8'(writer.acc);
  endfunction

  // Bits of the code of output byte k, for a block that holds only literals
  function longint unsigned code_bits(int unsigned k);
    return ends[k] - (k == 0 ? data_start : ends[k-1]);
  endfunction

  // Output bytes whose codes end at or before a bit position
  function void output_before(longint unsigned bit_limit, ref bytes_t out);
    int unsigned count;
    count = 0;
    while (count < ends.size() && ends[count] <= bit_limit) count++;
    out = new[count];
    foreach (out[i]) out[i] = plain[i];
  endfunction
endclass

// Common steps of the error-path tests
class abz_inflate_test extends abz_test;
  function new(string name);
    super.new(name);
  endfunction

  // Short latency and no backpressure keep each job's timing as the cases were found
  virtual function void configure();
    env.mem.latency = 1;
    env.mem.set_backpressure(100);
    env.axil.max_delay = 0;
    abz_info($sformatf("%s: memory latency %0d, no backpressure", name, env.mem.latency));
  endfunction

  function void from_hex(string text, ref bytes_t out);
    out = new[text.len() / 2];
    foreach (out[i]) out[i] = 8'(text.substr(2 * i, 2 * i + 1).atohex());
  endfunction

  function string show(const ref bytes_t data, input int unsigned count);
    string text;
    text = "";
    for (int i = 0; i < count && i < data.size(); i++) begin
      text = {text, (data[i] >= 8'h20 && data[i] < 8'h7f) ? $sformatf("%c", data[i]) : "."};
    end
    return text;
  endfunction

  // Block of literals of 2 to 7 bits, so that most pairs share a primary entry. It is ended, and
  // its framing trailer is not written yet.
  function abz_built_stream paired_block(framing_e framing, int unsigned count);
    byte unsigned letters[$] = '{"a", "b", "c", "d", "e", "f", "g", "h"};
    int unsigned widths[$] = '{2, 2, 3, 4, 5, 6, 7, 7};
    int unsigned literal_lengths[];
    int unsigned distance_lengths[] = '{1};
    abz_built_stream built;
    abz_built_stream::literal_code(letters, widths, 2, literal_lengths);
    built = new(framing);
    built.dynamic_block(1, literal_lengths, distance_lengths);
    for (int i = 0; i < count; i++) built.literal(letters[rng.range(0, letters.size() - 1)]);
    built.end_block();
    return built;
  endfunction

  // Decompress job on queue 0 with its buffers at given offsets from a 4 KiB boundary, judged
  // against zlib unless the test expects an error
  function abz_job placed_job(const ref bytes_t stream, input framing_e framing, longint unsigned dst_len,
                              int unsigned src_offset, int unsigned dst_offset, string label);
    abz_job job;
    job = new();
    job.qid = 0;
    job.opcode = OpDecompress;
    job.framing = framing;
    job.src = stream;
    job.expect_kind = abz_job::ExpectZlib;
    job.src_buf = env.host.plain_buf(stream.size(), src_offset);
    job.dst_buf = env.host.plain_buf(dst_len, dst_offset);
    job.label = label;
    return job;
  endfunction

  function void expect_failure(abz_job job, err_e code);
    job.expect_kind = abz_job::ExpectErr;
    job.expect_err = code;
  endfunction

  // Close the memory behind a destination, so that a write past dst_len stops the test
  function void guard_destination(abz_job job);
    env.mem.guard(job.dst_buf.addr + job.dst_buf.len, 64, $sformatf("past the destination of %s", job.label));
  endfunction

  // Fields of a failed job that the scoreboard leaves alone, reported in one error. A wrong code
  // has been reported already, and its fields are not judged.
  function void check_failure(abz_job job, err_e code, longint unsigned consumed, const ref bytes_t out);
    bytes_t written;
    longint diff;
    string wrong;
    if (job.cqe.err != code) return;
    wrong = "";
    if (job.cqe.bytes_consumed != consumed) begin
      wrong = $sformatf("%s, bytes_consumed %0d where %0d is expected", wrong, job.cqe.bytes_consumed, consumed);
    end
    if (job.cqe.bytes_produced != out.size()) begin
      wrong = $sformatf("%s, bytes_produced %0d where %0d is expected", wrong, job.cqe.bytes_produced, out.size());
    end
    if (env.mem.bytes_of(job.uid) != out.size()) begin
      wrong = $sformatf("%s, %0d bytes written where %0d are expected", wrong, env.mem.bytes_of(job.uid), out.size());
    end
    job.dst_buf.get(env.mem, out.size() < job.dst_buf.len ? out.size() : job.dst_buf.len, written);
    diff = abz_first_diff(written, out);
    if (diff >= 0 && diff < written.size()) begin
      wrong = $sformatf("%s, destination byte %0d is 0x%02h where 0x%02h is expected", wrong, diff, written[diff], out[diff]);
    end
    if (wrong != "") abz_error($sformatf("%s: %s%s", job.describe(), abz_err_name(code), wrong));
  endfunction

  // Output that zlib's inflate gives for a stream that ends early. The stream must be cut, not
  // damaged or complete.
  function void zlib_prefix(const ref bytes_t stream, input framing_e framing, ref bytes_t out);
    abz_zlib_dpi_pkg::abz_zlib_pieces pieces;
    abz_zlib_dpi_pkg::zlib_piece_t result;
    bytes_t empty;
    empty = new[0];
    pieces = new(int'(framing), empty);
    result = pieces.feed(stream, 1 << 20, out);
    pieces.close();
    if (result.rc < 0) abz_error($sformatf("zlib rejects a cut stream of %0d bytes with %0d", stream.size(), result.rc));
    if (result.ended) abz_error($sformatf("a cut stream of %0d bytes is complete for zlib", stream.size()));
  endfunction

  // zlib's verdict on a stream built to fail
  function void confirm_zlib(const ref bytes_t stream, input framing_e framing, int expected_rc, string what);
    bytes_t out;
    int consumed;
    int rc;
    rc = abz_zlib_dpi_pkg::inflate_bytes(int'(framing), stream, 1 << 16, out, consumed);
    if (rc != expected_rc) abz_error($sformatf("zlib gives %0d for %s, expected %0d", rc, what, expected_rc));
  endfunction

  function string framing_name(framing_e framing);
    return framing == FrameZlib ? "zlib" : framing == FrameGzip ? "gzip" : "raw";
  endfunction
endclass

// A failed job followed by a good one, which must decode as it would alone
class abz_test_fail_then_good extends abz_inflate_test;
  localparam string CutHex = "05e0db922449922ccbfe36d2df13";
  localparam string TextHex = {
    "5d504b0ec22010dd738a3940638c31c61e87c2c3a2c22843d3787b0b0517ae26ccbc2f0ed9cc10baf344098693",
    "ede3bd6001419b99569f677a22deb6312dce21519e3178190aad420c875782086d281f41aee936b1d3f9781d2b",
    "b030fab14db55b4d4f360f25cb14bc88e77868dc8e366c410181d3871c27929ca0c31e2ee8dcb475b43bb2b8a9",
    "6a69bd641d0dfe43aad547cbeb2ff2a65949bf529d38d457eb69a11aa12ed8fd772deba1ef6aa9ee50842fe378",
    "dcfb6e5f58f3b5fa2538f417"};

  bytes_t text;
  int unsigned pairs;
  int unsigned followers_failed;

  function new();
    super.new("fail_then_good");
  endfunction

  virtual task run();
    int unsigned latencies[] = '{1, 2, 3, 6, 20, 150};
    int unsigned offsets[8][2] = '{'{0, 0}, '{0, 1}, '{0, 32}, '{5, 0}, '{31, 64}, '{64, 96}, '{1, 127}, '{100, 3}};
    framing_e framings[3] = '{FrameRaw, FrameZlib, FrameGzip};
    bytes_t good;
    int consumed;
    bring_up(8'h01);

    // Take the text of the good stream from zlib
    from_hex(TextHex, good);
    if (abz_zlib_dpi_pkg::inflate_bytes(int'(FrameRaw), good, 1000, text, consumed) != 400) begin
      abz_fatal("zlib does not inflate the good stream of the header-cut pair to 400 bytes");
    end

    // Header-cut pair alone, then behind a primer at other latencies and alignments
    header_cut_pair(1, 0, 0, 0);
    foreach (latencies[l]) begin
      foreach (offsets[o]) header_cut_pair(latencies[l], offsets[o][0], offsets[o][1], 1);
    end

    // Built headers that fail after their literal/length lengths, then good streams
    env.mem.latency = 1;
    foreach (framings[f]) built_pairs(framings[f]);

    // Verify jobs whose inflate pass follows a failed header
    foreach (framings[f]) verify_after(framings[f]);

    // Show that every good stream decodes alone
    foreach (framings[f]) good_alone(framings[f]);

    abz_info($sformatf("fail_then_good: %0d pairs, %0d good jobs failed or decoded wrong", pairs, followers_failed));
  endtask

  // Judge the good job of a pair, and show how its output starts when it is wrong
  function void judge_follower(abz_job job, const ref bytes_t expected_out);
    bytes_t written;
    job.dst_buf.get(env.mem, job.cqe.bytes_produced < job.dst_buf.len ? job.cqe.bytes_produced : job.dst_buf.len, written);
    if (job.cqe.err == ErrNone && abz_first_diff(written, expected_out) < 0) return;
    followers_failed++;
    abz_info($sformatf("  %s gives %s with %0d bytes, starting '%s' where zlib gives '%s'", job.label,
                       abz_err_name(job.cqe.err), job.cqe.bytes_produced, show(written, 13), show(expected_out, 13)));
  endfunction

  // Good dynamic block of the given literals and code lengths. Zero lengths sent one symbol each
  // delay the end of its literal/length lengths.
  function void good_stream(framing_e framing, const ref byte unsigned letters[$], const ref int unsigned widths[$],
                            input int unsigned end_width, int unsigned explicit_zeros, ref bytes_t stream,
                            ref bytes_t plain);
    abz_built_stream built;
    int unsigned literal_lengths[];
    int unsigned distance_lengths[] = '{1};
    abz_built_stream::literal_code(letters, widths, end_width, literal_lengths);
    built = new(framing);
    built.dynamic_block(1, literal_lengths, distance_lengths, explicit_zeros);
    for (int i = 0; i < 60; i++) built.literal(letters[rng.range(0, letters.size() - 1)]);
    built.end_block();
    built.finish();
    built.take(stream);
    plain = new[built.plain.size()];
    foreach (plain[i]) plain[i] = built.plain[i];
  endfunction

  // Good stream of a failing job's own literal code. It runs first, so the decoder's sorted
  // symbols hold that code whatever ran before, and a follower that reads the wrong ranks decodes
  // the failed job's literals instead of its own.
  function abz_job primer(framing_e framing, const ref byte unsigned letters[$], const ref int unsigned widths[$],
                          input int unsigned end_width, string what);
    abz_job job;
    bytes_t stream;
    bytes_t plain;
    good_stream(framing, letters, widths, end_width, 0, stream, plain);
    job = placed_job(stream, framing, 100, 0, 0, {"primer of the code of ", what});
    return job;
  endfunction

  task header_cut_pair(int unsigned latency, int unsigned cut_offset, int unsigned good_offset, bit primed);
    byte unsigned letters[$] = '{"x", "y"};
    int unsigned widths[$] = '{1, 2};
    abz_job jobs[$];
    bytes_t cut;
    bytes_t good;
    bytes_t none;
    string where;
    env.mem.latency = latency;
    from_hex(CutHex, cut);
    from_hex(TextHex, good);
    none = new[0];
    where = $sformatf("latency %0d, source offsets %0d and %0d%s", latency, cut_offset, good_offset,
                      abz_pick(primed, ", primed", ", first jobs after reset"));
    if (primed) jobs.push_back(primer(FrameRaw, letters, widths, 2, "the cut header"));
    jobs.push_back(placed_job(cut, FrameRaw, 100, cut_offset, 0, {"cut header of the header-cut pair, ", where}));
    expect_failure(jobs[$], ErrTruncated);
    jobs.push_back(placed_job(good, FrameRaw, 500, good_offset, 0, {"good stream of the header-cut pair, ", where}));
    run_jobs(jobs, "header-cut pair");
    check_failure(jobs[$-1], ErrTruncated, cut.size(), none);
    judge_follower(jobs[$], text);
    pairs++;
    abz_info($sformatf("fail_then_good: header-cut pair, %s: %s, then %s with %0d bytes", where,
                       abz_err_name(jobs[$-1].cqe.err), abz_err_name(jobs[$].cqe.err), jobs[$].cqe.bytes_produced));
  endtask

  // Header of short literal codes that fails after its literal/length lengths and a number of
  // distance lengths of 5. Without a repeat symbol it is cut there, with fewer bits left than the
  // next code-length code needs. A repeat symbol (16, 17 or 18) instead runs past the last
  // distance length. The code-length code has all 19 symbols, as zlib often sends it.
  function void failing_header(framing_e framing, const ref byte unsigned letters[$], const ref int unsigned widths[$],
                               input int unsigned end_width, int unsigned dist_before, int unsigned repeat_symbol,
                               int unsigned dist_total, ref bytes_t stream, output err_e code,
                               output longint unsigned consumed, output string what);
    // Send one more zero length when the first cut leaves room for the next code
    for (int explicit_zeros = 0; explicit_zeros < 2; explicit_zeros++) begin
      abz_built_stream built;
      abz_length_item_t items[$];
      abz_length_item_t item;
      int unsigned literal_lengths[];
      int unsigned dist_count;
      int unsigned last_item;
      abz_built_stream::literal_code(letters, widths, end_width, literal_lengths);
      built = new(framing);
      built.every_cl_symbol = 1;
      abz_built_stream::length_items(literal_lengths, explicit_zeros, items);
      last_item = items.size() + dist_before - 1;
      dist_count = dist_total != 0 ? dist_total : repeat_symbol == 0 ? 30 : dist_before + 2;
      item.symbol = 5;
      item.extra = 0;
      for (int i = 0; i < (repeat_symbol == 0 ? dist_count : dist_before); i++) items.push_back(item);
      if (repeat_symbol != 0) begin
        item.symbol = repeat_symbol;
        items.push_back(item);
        last_item++;
      end
      built.dynamic_header(1, 257, dist_count, items);
      built.take(stream);
      stream = new[(built.item_ends[last_item] + 7) / 8](stream);
      consumed = stream.size();
      if (repeat_symbol == 0) begin
        if (8 * stream.size() >= built.item_ends[last_item+1]) continue;
        code = ErrTruncated;
        what = $sformatf("cut after %0d of %0d distance lengths", dist_before, dist_count);
      end else begin
        code = ErrBadRepeat;
        what = $sformatf("with code %0d after %0d of %0d distance lengths", repeat_symbol, dist_before, dist_count);
      end
      what = $sformatf("%s header (%s) %s", framing_name(framing), code_name(letters, widths), what);
      confirm_zlib(stream, framing, code == ErrTruncated ? abz_zlib_dpi_pkg::ZlibBufError : abz_zlib_dpi_pkg::ZlibDataError,
                   what);
      return;
    end
    abz_fatal("no cut of the failing header leaves too few bits for the next code");
  endfunction

  // Literal codes of a follower, whose lengths differ from those of the failed header
  function void follower_code(int unsigned index, ref byte unsigned letters[$], ref int unsigned widths[$]);
    case (index % 3)
      0: begin
        letters = '{"p", "q", "r", "s"};
        widths = '{2, 2, 2, 3};
      end
      1: begin
        letters = '{"p", "q", "r", "s", "t", "u", "v"};
        widths = '{3, 3, 3, 3, 3, 3, 3};
      end
      default: begin
        letters = '{"p", "q", "r", "s"};
        widths = '{1, 3, 3, 3};
      end
    endcase
  endfunction

  function string code_name(const ref byte unsigned letters[$], const ref int unsigned widths[$]);
    string name;
    name = "";
    foreach (letters[i]) name = $sformatf("%s%s%c%0d", name, abz_pick(i == 0, "", " "), letters[i], widths[i]);
    return name;
  endfunction

  // Every failing header before good streams whose headers end at different times. A repeat
  // within the first few distance lengths is caught while the table build is still in its limit
  // cycles, and those headers are kept for their verdict.
  task built_pairs(framing_e framing);
    int unsigned shapes[7][3] = '{'{0, 0, 1}, '{4, 0, 5}, '{8, 0, 30}, '{2, 18, 0}, '{9, 16, 0}, '{12, 17, 0}, '{16, 18, 0}};
    int unsigned delays[] = '{0, 12, 24, 36, 48};
    byte unsigned letters[$] = '{"x", "y", "z"};
    int unsigned widths[$] = '{1, 2, 3};
    foreach (shapes[h]) begin
      bytes_t failing;
      err_e code;
      longint unsigned consumed;
      string what;
      failing_header(framing, letters, widths, 3, shapes[h][0], shapes[h][1], shapes[h][2], failing, code, consumed, what);
      for (int d = 0; d <= delays.size(); d++) begin
        abz_job jobs[$];
        bytes_t good;
        bytes_t plain;
        bytes_t none;
        string follower;
        none = new[0];
        if (d < delays.size()) begin
          byte unsigned good_letters[$];
          int unsigned good_widths[$];
          follower_code(d, good_letters, good_widths);
          good_stream(framing, good_letters, good_widths, 3, delays[d], good, plain);
          follower = $sformatf("built stream (%s), %0d zero lengths one symbol each", code_name(good_letters, good_widths),
                               delays[d]);
        end else begin
          plain = text;
          zlib_stream(plain, framing, 6, good);
          follower = "zlib level 6 text";
        end
        jobs.push_back(primer(framing, letters, widths, 3, what));
        jobs.push_back(placed_job(failing, framing, 100, 0, 0, what));
        expect_failure(jobs[1], code);
        jobs.push_back(placed_job(good, framing, 500, 0, 0, $sformatf("%s %s after a %s", framing_name(framing),
                                                                       follower, what)));
        run_jobs(jobs, "built pair");
        check_failure(jobs[1], code, consumed, none);
        judge_follower(jobs[2], plain);
        pairs++;
        abz_info($sformatf("fail_then_good: %s: %s, then %s with %0d bytes", jobs[2].label, abz_err_name(jobs[1].cqe.err),
                           abz_err_name(jobs[2].cqe.err), jobs[2].cqe.bytes_produced));
      end
    end
  endtask

  task verify_after(framing_e framing);
    int unsigned shapes[2][3] = '{'{0, 0, 1}, '{9, 16, 0}};
    byte unsigned letters[$] = '{"x", "y", "z"};
    int unsigned widths[$] = '{1, 2, 3};
    foreach (shapes[h]) begin
      abz_job jobs[$];
      bytes_t failing;
      bytes_t none;
      err_e code;
      longint unsigned consumed;
      string what;
      none = new[0];
      failing_header(framing, letters, widths, 3, shapes[h][0], shapes[h][1], shapes[h][2], failing, code, consumed, what);
      jobs.push_back(primer(framing, letters, widths, 3, what));
      jobs.push_back(placed_job(failing, framing, 100, 0, 0, what));
      expect_failure(jobs[1], code);
      jobs.push_back(compress_job(0, text, framing));
      jobs[2].verify = 1;
      jobs[2].label = $sformatf("verify job after a %s", what);
      run_jobs(jobs, "verify after a failed header");
      check_failure(jobs[1], code, consumed, none);
      pairs++;
      abz_info($sformatf("fail_then_good: %s: %s, then %s", jobs[2].label, abz_err_name(jobs[1].cqe.err),
                         abz_err_name(jobs[2].cqe.err)));
    end
  endtask

  task good_alone(framing_e framing);
    abz_job jobs[$];
    bytes_t plains[$];
    bytes_t good;
    bytes_t plain;
    for (int index = 0; index < 3; index++) begin
      byte unsigned letters[$];
      int unsigned widths[$];
      follower_code(index, letters, widths);
      good_stream(framing, letters, widths, 3, 0, good, plain);
      jobs.push_back(placed_job(good, framing, 500, 0, 0, $sformatf("%s built stream (%s) alone", framing_name(framing),
                                                                     code_name(letters, widths))));
      plains.push_back(plain);
    end
    if (framing == FrameRaw) from_hex(TextHex, good);
    else zlib_stream(text, framing, 6, good);
    jobs.push_back(placed_job(good, framing, 500, 0, 0, $sformatf("%s zlib level 6 text alone", framing_name(framing))));
    plains.push_back(text);
    run_jobs(jobs, "good streams alone");
    foreach (jobs[i]) begin
      plain = plains[i];
      judge_follower(jobs[i], plain);
    end
    abz_info($sformatf("fail_then_good: %s good streams alone decoded", framing_name(framing)));
  endtask
endclass

// Streams cut just after a complete literal code, which must be sent
class abz_test_cut_literal extends abz_inflate_test;
  localparam string CutHex = "1f8b080000000000040305c1b91180300c04c07b02cf10530731a12ccb72f314c5ee5e9531737f0378";

  int unsigned cuts;

  function new();
    super.new("cut_literal");
  endfunction

  virtual task run();
    framing_e framings[3] = '{FrameRaw, FrameZlib, FrameGzip};
    bring_up(8'h01);
    gzip_cut();
    foreach (framings[f]) built_cuts(framings[f], f == 0 ? 2 : 1);
    stored_cuts(1);
    stored_cuts(150);
    abz_info($sformatf("cut_literal: %0d cut streams", cuts));
  endtask

  task gzip_cut();
    abz_job job;
    abz_job jobs[$];
    bytes_t stream;
    bytes_t expected_out;
    from_hex(CutHex, stream);
    zlib_prefix(stream, FrameGzip, expected_out);
    abz_info($sformatf("cut_literal: zlib gives %0d bytes of the 41-byte gzip stream before the cut", expected_out.size()));
    job = placed_job(stream, FrameGzip, 46, 0, 0, "41-byte gzip stream cut 5 bits after a 3-bit literal");
    expect_failure(job, ErrTruncated);
    jobs.push_back(job);
    run_jobs(jobs, "gzip cut");
    check_failure(job, ErrTruncated, stream.size(), expected_out);
    cuts++;
    abz_info($sformatf("cut_literal: gzip stream: %s, %0d bytes produced, %0d consumed", abz_err_name(job.cqe.err),
                       job.cqe.bytes_produced, job.cqe.bytes_consumed));
  endtask

  // Block of paired literals cut at every byte of its data
  task built_cuts(framing_e framing, int unsigned count);
    for (int s = 0; s < count; s++) begin
      abz_built_stream built;
      abz_job jobs[$];
      bytes_t whole;
      bytes_t outs[$];
      longint unsigned block_end;
      built = paired_block(framing, 48);
      block_end = built.bits();
      built.finish();
      built.take(whole);

      // Cut at every byte from the one that ends the first literal to the last before the end code
      for (int n = (built.ends[0] + 7) / 8; 8 * n < block_end; n++) begin
        bytes_t stream;
        bytes_t expected_out;
        bytes_t from_zlib;
        int unsigned sent;
        longint unsigned code_start;
        longint unsigned code_end;
        stream = new[n](whole);
        built.output_before(8 * n, expected_out);
        zlib_prefix(stream, framing, from_zlib);
        if (abz_first_diff(from_zlib, expected_out) >= 0) begin
          abz_error($sformatf("%s cut at %0d bytes: zlib gives %0d bytes, the code positions %0d", framing_name(framing),
                              n, from_zlib.size(), expected_out.size()));
        end
        sent = expected_out.size();
        code_start = built.ends[sent-1];
        code_end = sent < built.ends.size() ? built.ends[sent] : block_end;
        jobs.push_back(placed_job(stream, framing, 100, 0, 0,
                                  $sformatf("%s stream %0d cut at %0d bytes after %0d literals, the last of %0d bits, with %0d of the %0d bits of the next code",
                                            framing_name(framing), s, n, sent, built.code_bits(sent - 1),
                                            8 * n - code_start, code_end - code_start)));
        expect_failure(jobs[$], ErrTruncated);
        outs.push_back(expected_out);
      end
      run_jobs(jobs, "cut streams");
      foreach (jobs[i]) begin
        bytes_t expected_out;
        expected_out = outs[i];
        check_failure(jobs[i], ErrTruncated, jobs[i].src.size(), expected_out);
      end
      cuts += jobs.size();
      abz_info($sformatf("cut_literal: %s stream %0d cut at %0d places", framing_name(framing), s, jobs.size()));
    end
  endtask

  // Stored block of 40 bytes cut in its header and at every byte of its data
  task stored_cuts(int unsigned latency);
    abz_built_stream built;
    abz_job jobs[$];
    bytes_t data;
    bytes_t whole;
    bytes_t outs[$];
    env.mem.latency = latency;
    data = new[40];
    foreach (data[i]) data[i] = rng.byte_val();
    built = new(FrameRaw);
    built.stored(1, data);
    built.take(whole);
    for (int n = 1; n < whole.size(); n++) begin
      bytes_t stream;
      bytes_t expected_out;
      stream = new[n](whole);
      expected_out = new[n > 5 ? n - 5 : 0](data);
      jobs.push_back(placed_job(stream, FrameRaw, 100, 0, 0,
                                $sformatf("stored block cut at %0d bytes, latency %0d", n, latency)));
      expect_failure(jobs[$], ErrTruncated);
      outs.push_back(expected_out);
    end
    run_jobs(jobs, "cut stored blocks");
    foreach (jobs[i]) begin
      bytes_t expected_out;
      expected_out = outs[i];
      check_failure(jobs[i], ErrTruncated, jobs[i].src.size(), expected_out);
    end
    cuts += jobs.size();
    abz_info($sformatf("cut_literal: stored block cut at %0d places, latency %0d", jobs.size(), latency));
    env.mem.latency = 1;
  endtask
endclass

// Destinations that end inside a run of literals
class abz_test_overflow_runs extends abz_inflate_test;
  localparam string LiteralHex = "05e0db922449922ccb7eab88888888888888e8ff3f2900128b9a4756cf1e20b1a87964f5ec01128b9a477e";

  int unsigned checked;

  function new();
    super.new("overflow_runs");
  endfunction

  virtual task run();
    int unsigned settings[7][2] = '{'{1, 0}, '{2, 3}, '{4, 17}, '{9, 30}, '{20, 8}, '{150, 0}, '{150, 45}};
    bytes_t data;
    bring_up(8'h01);

    // Both runs at dst_len 0, each alone
    nibble_literals(1);
    data = new[40];
    foreach (data[i]) data[i] = rng.byte_val();
    stored_runs(FrameRaw, data, 1, 0, 1);

    // Every dst_len up to the run's length
    nibble_literals(0);
    foreach (settings[s]) stored_runs(FrameRaw, data, settings[s][0], settings[s][1], 0);
    stored_runs(FrameZlib, data, 1, 0, 0);
    stored_runs(FrameGzip, data, 3, 11, 0);
    built_runs(FrameRaw);
    built_runs(FrameGzip);
    abz_info($sformatf("overflow_runs: %0d jobs checked", checked));
  endtask

  // Check an overflow short of the run's length. The scoreboard judges the clean completion at the
  // length against zlib.
  function void judge(abz_job job, longint unsigned length, longint unsigned consumed, const ref bytes_t plain);
    bytes_t expected_out;
    if (job.dst_buf.len < length) begin
      expected_out = new[job.dst_buf.len](plain);
      check_failure(job, ErrDstOverflow, consumed, expected_out);
    end
    checked++;
  endfunction

  function abz_job overflow_job(const ref bytes_t stream, input framing_e framing, longint unsigned dst_len,
                                longint unsigned length, int unsigned src_offset, string label);
    abz_job job;
    job = placed_job(stream, framing, dst_len, src_offset, 0, label);
    if (dst_len < length) expect_failure(job, ErrDstOverflow);
    guard_destination(job);
    return job;
  endfunction

  // Dynamic block of 4-bit literals: literal k ends at bit 184 + 4k
  task nibble_literals(bit first_only);
    abz_job jobs[$];
    bytes_t stream;
    bytes_t plain;
    int consumed;
    from_hex(LiteralHex, stream);
    if (abz_zlib_dpi_pkg::inflate_bytes(int'(FrameRaw), stream, 100, plain, consumed) != 40) begin
      abz_fatal("zlib does not inflate the 4-bit literal block to 40 bytes");
    end
    for (int d = 0; d <= (first_only ? 0 : 40); d++) begin
      jobs.push_back(overflow_job(stream, FrameRaw, d, 40, 0, $sformatf("4-bit literals, dst_len %0d", d)));
    end
    run_jobs(jobs, "4-bit literal destinations");
    foreach (jobs[d]) judge(jobs[d], 40, (184 + 4 * d + 7) / 8, plain);
    abz_info($sformatf("overflow_runs: 4-bit literal block at dst_len 0%s", abz_pick(first_only, "", " to 40")));
  endtask

  // Stored block of 40 bytes: its byte k is source byte 5 + k after the framing header
  task stored_runs(framing_e framing, const ref bytes_t data, input int unsigned latency, int unsigned offset,
                   bit first_only);
    abz_built_stream built;
    abz_job jobs[$];
    bytes_t stream;
    bytes_t plain;
    int unsigned header;
    env.mem.latency = latency;
    built = new(framing);
    header = built.bits() / 8;
    built.stored(1, data);
    built.finish();
    built.take(stream);
    plain = data;
    for (int d = 0; d <= (first_only ? 0 : data.size()); d++) begin
      jobs.push_back(overflow_job(stream, framing, d, data.size(), offset,
                             $sformatf("%s stored block of %0d bytes, dst_len %0d, latency %0d, source offset %0d",
                                       framing_name(framing), data.size(), d, latency, offset)));
    end
    run_jobs(jobs, "stored destinations");
    foreach (jobs[d]) judge(jobs[d], data.size(), header + 6 + d, plain);
    abz_info($sformatf("overflow_runs: %s stored block at dst_len 0%s, latency %0d, source offset %0d",
                       framing_name(framing), abz_pick(first_only, "", $sformatf(" to %0d", data.size())), latency, offset));
    env.mem.latency = 1;
  endtask

  // Block of paired literals at every dst_len
  task built_runs(framing_e framing);
    abz_built_stream built;
    abz_job jobs[$];
    bytes_t stream;
    bytes_t plain;
    built = paired_block(framing, 40);
    built.finish();
    built.take(stream);
    plain = new[built.plain.size()];
    foreach (plain[i]) plain[i] = built.plain[i];
    for (int d = 0; d <= plain.size(); d++) begin
      jobs.push_back(overflow_job(stream, framing, d, plain.size(), 0,
                             $sformatf("%s block of 2- to 7-bit literals, dst_len %0d", framing_name(framing), d)));
    end
    run_jobs(jobs, "built literal destinations");
    foreach (jobs[d]) judge(jobs[d], plain.size(), d < plain.size() ? (built.ends[d] + 7) / 8 : 0, plain);
    abz_info($sformatf("overflow_runs: %s block of 2- to 7-bit literals at dst_len 0 to %0d", framing_name(framing),
                       plain.size()));
  endtask
endclass
