// Stream checks of the model testbench

  localparam real StreamRatioTarget = 1.10;
  localparam int unsigned StreamJobBytes = 4096;

  // Join byte arrays
  function automatic void append(ref byte unsigned whole[$], input byte unsigned part[]);
    foreach (part[i]) whole.push_back(part[i]);
  endfunction

  function automatic void slice(input byte unsigned data[], input int unsigned start,
                                input int unsigned len, output byte unsigned part[]);
    part = new[len];
    foreach (part[i]) part[i] = data[start+i];
  endfunction

  // Mixed data with copies reaching up to 30 KiB back
  function automatic void stream_data(input int unsigned size, output byte unsigned data[]);
    byte unsigned bytes[$];
    while (bytes.size() < size) begin
      int unsigned kind = $urandom_range(0, 4);
      int unsigned len = $urandom_range(1, 400);
      if (kind == 0 || bytes.size() < 40) begin
        repeat (len) bytes.push_back(8'($urandom_range(0, 255)));
      end else if (kind == 1) begin
        repeat (len) bytes.push_back(8'($urandom_range(97, 103)));
      end else begin
        int unsigned distance = $urandom_range(1, (bytes.size() < 30000) ? bytes.size() : 30000);
        repeat (len) bytes.push_back(bytes[bytes.size()-distance]);
      end
    end
    while (bytes.size() > size) void'(bytes.pop_back());
    data = bytes;
  endfunction

  // Check the sync flush deflate and the piece by piece inflate on it
  task automatic check_zlib_sync(int framing, int level, int unsigned size, int unsigned step);
    byte unsigned data  [];
    byte unsigned stream[];
    byte unsigned back  [];
    byte unsigned dict  [];
    int unsigned  points[];
    int unsigned  ends  [];
    int           len;
    int           consumed;
    int unsigned  start = 0;
    int unsigned  produced = 0;
    abz_zlib_pieces pieces;

    stream_data(size, data);
    points = new[(size == 0) ? 0 : (size - 1) / step];
    foreach (points[i]) points[i] = (i + 1) * step;
    if (framing != ZlibFrameGzip) begin
      dict = new[$urandom_range(1, 2000)];
      foreach (dict[i]) dict[i] = 8'($urandom);
    end
    len = deflate_sync(framing, level, data, points, stream, ends, dict);
    if (len <= 0) begin
      fail($sformatf("sync deflate framing %0d returned %0d", framing, len));
      return;
    end

    // Inflate whole
    len = inflate_bytes_dict(framing, dict, stream, size + 1, back, consumed);
    if (len != size || back != data || consumed != stream.size())
      fail($sformatf("sync stream framing %0d inflates to %0d of %0d bytes", framing, len, size));

    // Inflate piece by piece, each piece ending on its flush
    pieces = new(framing, dict);
    for (int i = 0; i <= points.size(); i++) begin
      byte unsigned piece[];
      byte unsigned out  [];
      zlib_piece_t  result;
      int unsigned  stop = (i < points.size()) ? ends[i] : stream.size();
      int unsigned  want = (i < points.size()) ? step : size - step * points.size();
      slice(stream, start, stop - start, piece);
      result = pieces.feed(piece, want, out);
      foreach (out[k]) if (out[k] != data[produced+k]) result.rc = -100;
      if (result.rc < 0 || out.size() != want || result.consumed != piece.size()
          || result.overflow || (i < points.size()
          ? (!result.boundary || result.ended || result.bit_count != 0) : !result.ended))
        fail($sformatf("sync stream framing %0d piece %0d: rc %0d, %0d of %0d bytes, consumed %0d of %0d, boundary %0d ended %0d",
                       framing, i, result.rc, out.size(), want, result.consumed, piece.size(),
                       result.boundary, result.ended));
      produced += out.size();
      start = stop;
    end
    pieces.close();
    $display("sync flush framing %0d level %0d: %0d bytes in %0d pieces -> %0d", framing, level,
             size, points.size() + 1, stream.size());
  endtask

  // Cut a model stream after blocks that end inside a byte, and follow the leftover bits through
  // the pieces and through a restart from each context
  task automatic check_leftover_bits(abz_deflate_model model, abz_stream_checker inspector);
    byte unsigned    data  [];
    byte unsigned    none  [];
    byte unsigned    out   [$];
    byte unsigned    stream[];
    byte unsigned    got   [$];
    longint unsigned cuts  [$];
    int unsigned     start = 0;
    int unsigned     odd = 0;
    abz_zlib_pieces  pieces;
    abz_stream_model streams;
    abz_stream_job   job;

    // Blocks are cut by the match count, so a low count gives many blocks
    model.lz.cut_matches = 40;
    stream_data(30000, data);
    model.compress(data, ZlibFrameRaw, out);
    model.lz.cut_matches = 16373;
    stream = out;
    if (!inspector.check(stream, ZlibFrameRaw, got)) begin
      fail("leftover bits: model stream fails the checker");
      return;
    end
    foreach (inspector.marks[i])
      if (inspector.marks[i].what == "block end") cuts.push_back(inspector.marks[i].bit_pos);
    void'(cuts.pop_back());
    got.delete();

    pieces = new(ZlibFrameRaw, none);
    streams = new(OpDecompress, FrameRaw);
    foreach (cuts[i]) begin
      byte unsigned piece  [];
      byte unsigned inflated[];
      byte unsigned again  [];
      byte unsigned history[];
      byte unsigned next   [];
      zlib_piece_t  result;
      zlib_piece_t  restart;
      int unsigned  stop = (cuts[i] + 7) / 8;
      int unsigned  left = 8 * stop - cuts[i];
      int unsigned  history_len;
      if (stop <= start) continue;
      slice(stream, start, stop - start, piece);
      result = pieces.feed(piece, 1 << 20, inflated);
      append(got, inflated);
      if (result.rc < 0 || !result.boundary || result.bit_count != left
          || result.bits != (stream[stop-1] >> (8 - left)))
        fail($sformatf("leftover bits: cut %0d at bit %0d gives rc %0d boundary %0d bits %0d/%02h",
                       i, cuts[i], result.rc, result.boundary, result.bit_count, result.bits));
      if (left != 0) odd++;

      // The decompress model must stop there too and save the same bits
      job = streams.next(piece, 1);
      if (job.err != ErrNone || job.err_any || job.ctx_out == null
          || job.ctx_out.state.bit_count != left || job.out != inflated)
        fail($sformatf("leftover bits: stream job at cut %0d gives %s %s", i, job.err.name(),
                       job.reason));

      // Restart from the context at this cut and inflate the rest
      history_len = (got.size() < 32768) ? got.size() : 32768;
      history     = new[history_len];
      foreach (history[k]) history[k] = got[got.size()-history_len+k];
      slice(stream, stop, stream.size() - stop, next);
      restart = inflate_from_context(history, result.bit_count, result.bits, next, 1 << 20, again);
      if (restart.rc < 0 || !restart.ended || got.size() + again.size() != data.size())
        fail($sformatf("leftover bits: restart at cut %0d gives rc %0d, %0d bytes", i, restart.rc,
                       again.size()));
      else foreach (again[k]) if (again[k] != data[got.size()+k]) begin
        fail($sformatf("leftover bits: restart at cut %0d differs at %0d", i, k));
        break;
      end
      start = stop;
    end
    pieces.close();

    // Finish the stream with the rest
    begin
      byte unsigned rest[];
      slice(stream, start, stream.size() - start, rest);
      job = streams.next(rest, 0);
      if (job.err != ErrNone || job.err_any || !job.ended
          || got.size() + job.out.size() != data.size())
        fail($sformatf("leftover bits: last stream job gives %s %s", job.err.name(), job.reason));
    end
    if (odd == 0) fail("leftover bits: no block ended inside a byte");
    $display("leftover bits: %0d cuts after a block end, %0d inside a byte", cuts.size(), odd);
  endtask

  // Check the state block checks of a cont job
  task automatic check_ctx_checks();
    abz_ctx good;
    string  reason;
    int     rejected = 0;

    good = new(OpDecompress, FrameZlib);
    good.history = '{8'h61, 8'h62, 8'h63};
    good.state.seq = 5;
    good.state.bit_count = 3;
    good.state.bits = 5;
    good.seal();
    if (good.load_check(OpDecompress, FrameZlib, 5, reason) != ErrNone)
      fail($sformatf("good context rejected: %s", reason));
    if (good.state.hist_adler32 != 32'h024d0127) fail("hist_adler32 of abc");

    // Spoil one field at a time
    for (int field = 0; field < 11; field++) begin
      abz_ctx   bad = good.copy();
      opcode_e  opcode = OpDecompress;
      framing_e framing = FrameZlib;
      int       seq = 5;
      case (field)
        0: bad.state.magic ^= 32'h1;
        1: bad.state.version = 2;
        2: bad.state.reserved[5] = 1'b1;
        3: opcode = OpCompress;
        4: framing = FrameGzip;
        5: seq = 4;
        6: bad.state.hist_len = DecompHistMax + 1;
        7: bad.state.flags[CtxFlagEnded] = 1'b1;
        8: bad.state.bit_count = 8;
        9: bad.state.direction = 8'(OpCompress);
        default: bad.state.crc ^= 32'h8000_0000;
      endcase
      // Keep the CRC good unless the CRC or a covered reserved byte is the spoilt field
      if (field inside {0, 1, 6, 7, 8, 9}) bad.state.crc = abz_ctx::block_crc(bad.state);
      if (bad.load_check(opcode, framing, seq, reason) == ErrCtx) rejected++;
      else fail($sformatf("spoilt context field %0d accepted", field));
    end

    // A compress context must have no leftover bits
    good.state.direction = 8'(OpCompress);
    good.seal();
    if (good.load_check(OpCompress, FrameZlib, 5, reason) != ErrCtx)
      fail("compress context with leftover bits accepted");
    $display("context checks: %0d spoilt state blocks rejected", rejected);
  endtask

  // Compress one stream with the model, inflate it whole and piece by piece, and check every
  // saved context
  task automatic run_compress_stream(abz_deflate_model model, string name,
                                     input byte unsigned data[], input int unsigned sizes[],
                                     input framing_e framing, input byte unsigned dict[],
                                     output int unsigned total, output bit good);
    abz_stream_model streams;
    abz_stream_model inflater;
    byte unsigned    whole [$];
    byte unsigned    back  [];
    int unsigned     start = 0;
    int              produced;
    int              consumed;

    good     = 1;
    streams  = new(OpCompress, framing, model);
    inflater = new(OpDecompress, framing);
    streams.start(dict);
    inflater.start(dict);
    foreach (sizes[j]) begin
      byte unsigned  piece[];
      byte unsigned  kept [];
      abz_stream_job job;
      abz_stream_job back_job;
      bit            more = j + 1 < sizes.size();
      string         token_errors[$];
      slice(data, start, sizes[j], piece);
      job = streams.next(piece, more);
      if (job.err != ErrNone) begin
        fail($sformatf("%s job %0d: %s", name, j, job.reason));
        good = 0;
        return;
      end
      abz_lz_model::check_tokens(piece, model.toks, model.block_ends, token_errors, job.history);
      foreach (token_errors[i]) fail($sformatf("%s job %0d: %s", name, j, token_errors[i]));
      append(whole, job.out);

      // Expect the tail of the stream so far as the saved history
      if (more) begin
        int unsigned primed = (j == 0) ? dict.size() : job.ctx_in.history.size();
        int unsigned k = (sizes[j] == 0) ? 0 : (sizes[j] % 8 == 0) ? 8 : sizes[j] % 8;
        int unsigned limit = (16376 + k < 16384) ? 16376 + k : 16384;
        int unsigned want = (primed + sizes[j] < limit) ? primed + sizes[j] : limit;
        byte unsigned seen[$];
        append(seen, dict);
        for (int i = 0; i < start + sizes[j]; i++) seen.push_back(data[i]);
        if (job.ctx_out.history.size() != want)
          fail($sformatf("%s job %0d: history of %0d bytes, expected %0d", name, j,
                         job.ctx_out.history.size(), want));
        else foreach (job.ctx_out.history[i])
          if (job.ctx_out.history[i] != seen[seen.size()-want+i]) begin
            fail($sformatf("%s job %0d: history byte %0d wrong", name, j, i));
            break;
          end
        if (job.ctx_out.state.seq != j + 1 || job.ctx_out.state.total_len != start + sizes[j]
            || job.ctx_out.state.crc != abz_ctx::block_crc(job.ctx_out.state))
          fail($sformatf("%s job %0d: context %s", name, j, job.ctx_out.describe()));
        if (job.out.size() < 4 || job.out[job.out.size()-1] != 8'hff
            || job.out[job.out.size()-2] != 8'hff)
          fail($sformatf("%s job %0d: no sync flush at the end", name, j));
      end else if (job.ctx_out != null) begin
        fail($sformatf("%s job %0d: last job saves a context", name, j));
      end

      // Decompress the piece as a stream job of its own
      back_job = inflater.next(job.out, more);
      if (back_job.err != ErrNone || back_job.err_any || back_job.out != piece
          || back_job.bytes_consumed != job.out.size()
          || back_job.crc32 != job.crc32 || back_job.adler32 != job.adler32)
        fail($sformatf("%s job %0d: decompress model gives %s %s, %0d bytes", name, j,
                       back_job.err.name(), back_job.reason, back_job.out.size()));
      else if (more && (back_job.ctx_out.state.bit_count != 0 || back_job.ctx_out.ended()))
        fail($sformatf("%s job %0d: decompress context %s", name, j,
                       back_job.ctx_out.describe()));
      start += sizes[j];
    end

    // Inflate the whole stream with zlib
    back = whole;
    total = whole.size();
    begin
      byte unsigned stream[];
      stream   = whole;
      produced = inflate_bytes_dict(int'(framing), dict, stream, data.size() + 1, back, consumed);
    end
    if (produced != data.size() || back != data || consumed != whole.size()) begin
      fail($sformatf("%s: zlib inflates the stream to %0d of %0d bytes (consumed %0d of %0d)",
                     name, produced, data.size(), consumed, whole.size()));
      good = 0;
    end
  endtask

  // Streams of random jobs, with every value of the last group's byte count at a full history
  task automatic run_random_streams(abz_deflate_model model, int streams);
    int unsigned total;
    bit          good;
    int unsigned passed = 0;
    for (int s = 0; s < streams; s++) begin
      byte unsigned data [];
      byte unsigned dict [];
      int unsigned  sizes[$];
      int unsigned  size = 0;
      framing_e     framing = framing_e'(s % 3);
      int unsigned  jobs = $urandom_range(1, 7);

      // Fill the window first, then leave k = 0 to 8 in the job after it
      if (s < 9) begin
        sizes.push_back(16384 + $urandom_range(0, 3000));
        sizes.push_back(8 * $urandom_range(0, 600) + s);
        sizes.push_back($urandom_range(0, 5000));
      end else begin
        repeat (jobs) sizes.push_back(($urandom_range(0, 5) == 0) ? $urandom_range(0, 9)
                                                                  : $urandom_range(1, 20000));
      end
      foreach (sizes[i]) size += sizes[i];
      stream_data(size, data);
      if (framing != FrameGzip && s % 2 == 1) begin
        dict = new[$urandom_range(1, 16384)];
        foreach (dict[i]) dict[i] = 8'($urandom);
      end
      run_compress_stream(model, $sformatf("random stream %0d", s), data, sizes, framing, dict,
                          total, good);
      if (good) passed++;
    end
    $display("%0d of %0d random compress streams inflated whole by zlib", passed, streams);
  endtask

  // Empty more jobs and a more job that is also cont, bit for bit
  task automatic check_stream_edges(abz_deflate_model model);
    abz_stream_model streams;
    abz_stream_job   job;
    byte unsigned    none[];
    string           want[3] = '{
        "02000000ffff", "680502000000ffff", "1f8b08000000000004ff02000000ffff"
    };
    for (int framing = 0; framing < 3; framing++) begin
      streams = new(OpCompress, framing_e'(framing), model);
      job = streams.next(none, 1);
      if (to_hex(job.out) != want[framing])
        fail($sformatf("empty first more job framing %0d: %s, expected %s", framing,
                       to_hex(job.out), want[framing]));
      job = streams.next(none, 1);
      if (to_hex(job.out) != "02000000ffff")
        fail($sformatf("empty cont more job framing %0d: %s", framing, to_hex(job.out)));
      job = streams.next(none, 0);
      if (framing == 0 && to_hex(job.out) != "0300")
        fail($sformatf("empty last job: %s", to_hex(job.out)));
      if (framing == 1 && to_hex(job.out) != "030000000001")
        fail($sformatf("empty last zlib job: %s", to_hex(job.out)));
      if (framing == 2 && to_hex(job.out) != "03000000000000000000")
        fail($sformatf("empty last gzip job: %s", to_hex(job.out)));
    end

    // Dictionaries the descriptor check refuses
    begin
      byte unsigned dict[];
      byte unsigned big [];
      abz_ctx       fresh = new(OpCompress, FrameZlib);
      dict = '{8'h41, 8'h42};
      big  = new[CompDictMax + 1];
      streams = new(OpCompress, FrameGzip, model);
      if (streams.predict(null, 0, none, 1, dict).err != ErrDescField)
        fail("gzip stream with a dictionary not refused");
      streams = new(OpCompress, FrameZlib, model);
      fresh.state.seq = 1;
      fresh.seal();
      if (streams.predict(fresh, 1, none, 1, dict).err != ErrDescField)
        fail("cont job with a dictionary not refused");
      if (streams.predict(null, 0, none, 1, big).err != ErrDescField)
        fail("dictionary over 16,384 bytes not refused");
    end
    $display("empty stream jobs checked");
  endtask

  // Decompress corpus files made by zlib level 6 with sync flushes, split at the flushes
  task automatic run_decompress_corpus(string dir, int unsigned step);
    int          fd;
    string       line;
    int unsigned files = 0;
    int unsigned jobs = 0;

    fd = $fopen({dir, "/manifest.txt"}, "r");
    if (fd == 0) begin
      fail($sformatf("no corpus manifest in %s", dir));
      return;
    end
    while ($fgets(line, fd) > 0) begin
      string           name;
      string           cut;
      string           kind;
      int              size;
      int unsigned     crc;
      int              zlib_size;
      byte unsigned    data  [];
      byte unsigned    stream[];
      byte unsigned    got   [$];
      int unsigned     points[];
      int unsigned     ends  [];
      int unsigned     start = 0;
      framing_e        framing = framing_e'(files % 3);
      abz_stream_model streams;

      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d %s %s %h %d", name, size, cut, kind, crc, zlib_size) != 6) begin
        fail($sformatf("cannot parse manifest line '%s'", line));
        continue;
      end
      if (cut != "whole") continue;
      if (!read_file({dir, "/", name}, data) || data.size() != size) begin
        fail($sformatf("cannot read %s with %0d bytes", name, size));
        continue;
      end
      points = new[(size == 0) ? 0 : (size - 1) / step];
      foreach (points[i]) points[i] = (i + 1) * step;
      if (deflate_sync(int'(framing), 6, data, points, stream, ends) <= 0) begin
        fail($sformatf("%s: sync deflate failed", name));
        continue;
      end

      // Run the jobs of the stream
      streams = new(OpDecompress, framing);
      for (int j = 0; j <= points.size(); j++) begin
        byte unsigned  piece[];
        abz_stream_job job;
        int unsigned   stop = (j < points.size()) ? ends[j] : stream.size();
        slice(stream, start, stop - start, piece);
        job = streams.next(piece, j < points.size(), step);
        if (job.err != ErrNone || job.err_any) begin
          fail($sformatf("%s job %0d: %s %s", name, j, job.err.name(), job.reason));
          break;
        end
        append(got, job.out);
        jobs++;
        start = stop;
      end
      if (got.size() != data.size() || abz_checksum::crc32(got) != crc)
        fail($sformatf("%s: decompress jobs give %0d of %0d bytes", name, got.size(), size));
      files++;
    end
    $fclose(fd);
    $display("decompress streams at %0d-byte flushes: %0d files in %0d jobs", step, files, jobs);
  endtask

  // Compress every whole corpus file as one stream of 4 KiB jobs, against zlib level 1 with
  // sync flushes at the same points
  task automatic run_stream_corpus(abz_deflate_model model, string dir);
    int     fd;
    string  line;
    longint model_bytes = 0;
    longint zlib_bytes = 0;
    longint source_bytes = 0;
    int     files = 0;
    int     inflated = 0;
    string  worst_name = "";
    real    worst = 0.0;
    real    ratio;

    fd = $fopen({dir, "/manifest.txt"}, "r");
    if (fd == 0) begin
      fail($sformatf("no corpus manifest in %s", dir));
      return;
    end
    while ($fgets(line, fd) > 0) begin
      string        name;
      string        cut;
      string        kind;
      int           size;
      int unsigned  crc;
      int           zlib_size;
      byte unsigned data    [];
      byte unsigned zlib_out[];
      byte unsigned none    [];
      int unsigned  sizes   [];
      int unsigned  points  [];
      int unsigned  ends    [];
      int unsigned  total;
      int           zlib_len;
      bit           good;
      framing_e     framing = framing_e'(files % 3);

      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d %s %s %h %d", name, size, cut, kind, crc, zlib_size) != 6) begin
        fail($sformatf("cannot parse manifest line '%s'", line));
        continue;
      end
      if (cut != "whole") continue;
      if (!read_file({dir, "/", name}, data) || data.size() != size) begin
        fail($sformatf("cannot read %s with %0d bytes", name, size));
        continue;
      end

      // Cut the file into 4 KiB jobs, the last one shorter; an empty file is one empty job
      sizes  = new[(size == 0) ? 1 : (size + StreamJobBytes - 1) / StreamJobBytes];
      points = new[sizes.size() - 1];
      foreach (sizes[i]) sizes[i] = (i + 1 < sizes.size()) ? StreamJobBytes
                                                           : size - StreamJobBytes * i;
      foreach (points[i]) points[i] = (i + 1) * StreamJobBytes;

      run_compress_stream(model, name, data, sizes, framing, none, total, good);
      if (good) inflated++;
      zlib_len = deflate_sync(int'(framing), 1, data, points, zlib_out, ends);
      if (zlib_len <= 0) begin
        fail($sformatf("%s: zlib sync deflate returned %0d", name, zlib_len));
        continue;
      end
      ratio = real'(total) / real'(zlib_len);
      $display("%-48s %7d -> %7d (zlib-1 sync %7d, %5.3f) framing %0d, %0d jobs", name, size,
               total, zlib_len, ratio, framing, sizes.size());
      if (ratio > worst) begin
        worst      = ratio;
        worst_name = name;
      end
      model_bytes += longint'(total);
      zlib_bytes += longint'(zlib_len);
      source_bytes += longint'(size);
      files++;
    end
    $fclose(fd);
    if (files == 0) begin
      fail("no whole files in the corpus");
      return;
    end
    ratio = real'(model_bytes) / real'(zlib_bytes);
    $display("streams of 4 KiB jobs: %0d files, %0d source bytes, model %0d bytes, zlib-1 %0d bytes",
             files, source_bytes, model_bytes, zlib_bytes);
    $display("streams inflated whole by zlib: %0d of %0d", inflated, files);
    $display("worst stream file: %s at %0.4f", worst_name, worst);
    $display("RATIO model / zlib level 1 with sync flushes, streams of 4 KiB jobs: %0.4f (target %0.2f) %s",
             ratio, StreamRatioTarget, (ratio <= StreamRatioTarget) ? "PASS" : "FAIL");
    if (ratio > StreamRatioTarget) fail("stream compression ratio target missed");
    if (inflated != files) fail("zlib could not inflate every stream whole");
  endtask

  // Expect one outcome of a decompress stream job
  function automatic void expect_outcome(string name, abz_stream_job job, err_e err, bit any = 0);
    if (job.err != err || job.err_any != any)
      fail($sformatf("%s: predicted %s%s (%s), expected %s%s", name, job.err.name(),
                     job.err_any ? " or any error" : "", job.reason, err.name(),
                     any ? " or any error" : ""));
  endfunction

  // Decompress stream jobs that end badly, overflow, meet BFINAL early or reach into a
  // dictionary that is not in force
  task automatic check_decompress_edges();
    byte unsigned    data  [];
    byte unsigned    none  [];
    int unsigned     points[];
    int unsigned     ends  [];
    abz_stream_model streams;
    abz_stream_job   job;

    stream_data(20000, data);
    points = '{4096, 8192, 12288, 16384};
    for (int framing = 0; framing < 3; framing++) begin
      byte unsigned stream[];
      byte unsigned piece [];
      byte unsigned last  [];
      byte unsigned spoilt[];
      string        name = $sformatf("decompress framing %0d", framing);
      void'(deflate_sync(framing, 6, data, points, stream, ends));
      streams = new(OpDecompress, framing_e'(framing));

      // End inside the empty stored block, then without more at a flush
      slice(stream, 0, ends[0] - 1, piece);
      expect_outcome({name, " cut in the flush"}, streams.next(piece, 1), ErrTruncated);
      slice(stream, 0, ends[0] - 2, piece);
      expect_outcome({name, " cut in LEN"}, streams.next(piece, 1), ErrTruncated);
      slice(stream, 0, ends[0], piece);
      expect_outcome({name, " flush without more"}, streams.next(piece, 0), ErrTruncated);
      expect_outcome({name, " short destination"}, streams.next(piece, 1, 4095), ErrDstOverflow);

      // Run the stream, the last job with more so that it saves an ended context
      for (int j = 0; j < 4; j++) begin
        slice(stream, (j == 0) ? 0 : ends[j-1], ends[j] - ((j == 0) ? 0 : ends[j-1]), piece);
        job = streams.next(piece, 1, 4096);
        expect_outcome($sformatf("%s job %0d", name, j), job, ErrNone);
        if (job.ctx_out == null || job.ctx_out.state.seq != j + 1 || job.ctx_out.ended()
            || job.ctx_out.history.size() != ((4096 * (j + 1) < 32768) ? 4096 * (j + 1) : 32768))
          fail($sformatf("%s job %0d: context %s", name, j,
                         (job.ctx_out == null) ? "missing" : job.ctx_out.describe()));
      end
      slice(stream, ends[3], stream.size() - ends[3], last);

      // Spoil the trailer of the last job
      if (framing != 0) begin
        spoilt = last;
        spoilt[spoilt.size()-1] ^= 8'h01;
        expect_outcome({name, " spoilt trailer end"}, streams.predict(streams.ctx, 4, spoilt, 0),
                       (framing == 2) ? ErrIsize : ErrChecksum);
        spoilt = last;
        spoilt[spoilt.size()-((framing == 2) ? 8 : 4)] ^= 8'h01;
        expect_outcome({name, " spoilt trailer start"}, streams.predict(streams.ctx, 4, spoilt, 0),
                       ErrChecksum);
        slice(last, 0, last.size() - 1, spoilt);
        expect_outcome({name, " cut trailer"}, streams.predict(streams.ctx, 4, spoilt, 0),
                       ErrTruncated);
      end
      job = streams.predict(streams.ctx, 3, last, 0);
      expect_outcome({name, " wrong stream_seq"}, job, ErrCtx);
      if (job.enters_datapath) fail({name, ": a state block CTX enters the datapath"});

      // Meet BFINAL in a more job, then try to go on
      job = streams.next(last, 1);
      expect_outcome({name, " BFINAL in a more job"}, job, ErrNone);
      if (!job.ended || job.ctx_out == null || !job.ctx_out.ended() || job.bytes_consumed
          != last.size() || job.ctx_out.state.total_len != data.size())
        fail($sformatf("%s: BFINAL in a more job gives %s", name,
                       (job.ctx_out == null) ? "no context" : job.ctx_out.describe()));
      expect_outcome({name, " job after the end"}, streams.next(none, 0), ErrCtx);
    end

    // An empty cont more job keeps the leftover bits
    begin
      abz_ctx planted = new(OpDecompress, FrameRaw);
      planted.history = '{8'h61, 8'h62, 8'h63};
      planted.state.seq = 2;
      planted.state.bit_count = 3;
      planted.state.bits = 8'h05;
      planted.seal();
      streams = new(OpDecompress, FrameRaw);
      job = streams.predict(planted, 2, none, 1);
      expect_outcome("empty cont more job", job, ErrNone);
      if (job.ctx_out == null || job.ctx_out.state.bit_count != 3 || job.ctx_out.state.bits != 5
          || job.ctx_out.state.seq != 3 || job.ctx_out.history.size() != 3)
        fail("empty cont more job loses its context");

      // A history that does not give hist_adler32
      planted.history[1] ^= 8'h01;
      job = streams.predict(planted, 2, none, 1);
      expect_outcome("spoilt history", job, ErrCtx);
      if (!job.enters_datapath) fail("a history CTX does not enter the datapath");
    end

    // A zlib first job without FDICT leaves its dictionary out of the history, so a later
    // distance into it is rejected as zlib rejects it
    begin
      byte unsigned dict  [];
      byte unsigned first [];
      byte unsigned second[];
      byte unsigned known [];
      byte unsigned stream[];
      byte unsigned piece [];
      int unsigned  no_points[];
      dict   = new[1024];
      first  = new[600];
      second = new[300];
      foreach (dict[i]) dict[i] = 8'($urandom);
      foreach (first[i]) first[i] = 8'($urandom);
      foreach (second[i]) second[i] = dict[100+i];
      known = new[dict.size() + first.size()];
      foreach (dict[i]) known[i] = dict[i];
      foreach (first[i]) known[dict.size()+i] = first[i];

      streams = new(OpDecompress, FrameZlib);
      streams.start(dict);
      void'(deflate_sync(ZlibFrameZlib, 6, first, '{600}, stream, ends));
      slice(stream, 0, ends[0], piece);
      job = streams.next(piece, 1);
      expect_outcome("unused dictionary first job", job, ErrNone);
      if (job.ctx_out == null || job.ctx_out.history.size() != 600)
        fail("unused dictionary: saved history includes the dictionary");
      void'(deflate_sync(ZlibFrameRaw, 6, second, no_points, stream, ends, known));
      expect_outcome("distance into the unused dictionary", streams.next(stream, 0), ErrNone, 1);
    end
    $display("decompress stream edges checked");
  endtask
