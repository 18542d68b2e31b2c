// Reference model testbench

module tb_model;
  import abz_pkg::*;
  import abz_zlib_dpi_pkg::*;
  import abz_model_pkg::*;

  localparam real RatioTarget = 1.10;
  localparam real DictRatioTarget = 1.10;

  // Match rule events that the corpus must reach
  localparam string RuleEvents[15] = '{
      "lost position",
      "shared row",
      "candidate from way 1",
      "row entry 64 KiB old",
      "continuation read",
      "open match extended",
      "open match closed at 258",
      "open match closed by compare",
      "deferred match taken",
      "full deferred match taken",
      "deferred match replaced",
      "lazy step",
      "open match closed at a block end",
      "block cut at 64 KiB",
      "block cut on the match count"
  };

  int errors = 0;

  // Block events that the corpus must reach
  localparam string BlockEvents[8] = '{
      "stored block",
      "stored block split at 65,535",
      "fixed block",
      "fixed block, empty",
      "dynamic block",
      "dynamic block without distance codes",
      "dynamic block with one distance code",
      "block starting inside a byte"
  };

  // Size totals per group of files
  longint      model_total            [string];
  longint      zlib_total             [string];
  longint      source_total           [string];
  int          files_total            [string];
  int unsigned most_block_matches = 0;

  function automatic void fail(string msg);
    $display("ERROR: %s", msg);
    errors++;
  endfunction

  // Round trip one buffer through zlib
  task automatic check_zlib_round_trip(input int framing, input int level, input int len);
    byte unsigned src         [];
    byte unsigned packed_bytes[];
    byte unsigned back        [];
    byte unsigned cut         [];
    int           clen;
    int           dlen;
    int           consumed;

    src = new[len];
    foreach (src[i]) src[i] = 8'(($urandom_range(0, 3) == 0) ? $urandom : i % 7);
    clen = deflate_bytes(framing, level, src, packed_bytes);
    if (clen <= 0) begin
      fail($sformatf(
           "zlib deflate framing %0d level %0d len %0d returned %0d", framing, level, len, clen));
      return;
    end
    dlen = inflate_bytes(framing, packed_bytes, len + 16, back, consumed);
    if (dlen != len || consumed != clen || back != src) begin
      fail($sformatf(
           "zlib inflate framing %0d returned %0d consumed %0d, expected %0d and %0d",
           framing,
           dlen,
           consumed,
           len,
           clen
           ));
      return;
    end

    // Drop the last byte and expect an error
    cut  = new[clen - 1] (packed_bytes);
    dlen = inflate_bytes(framing, cut, len + 16, back, consumed);
    if (dlen >= 0) fail($sformatf("truncated framing %0d stream accepted (%0d)", framing, dlen));

    // Give one byte too little room and expect an error
    if (len > 0) begin
      dlen = inflate_bytes(framing, packed_bytes, len - 1, back, consumed);
      if (dlen >= 0) fail($sformatf("short destination framing %0d accepted (%0d)", framing, dlen));
    end
    $display("zlib round trip framing %0d level %0d: %0d -> %0d bytes", framing, level, len, clen);
  endtask

  // Call the imports directly on fixed-size arrays
  task automatic check_zlib_direct();
    byte unsigned src                   [ 64];
    byte unsigned dst                   [256];
    byte unsigned back                  [ 64];
    string        pattern = "abcabcabd";
    int           clen;
    int           dlen;
    int           consumed;

    foreach (src[i]) src[i] = pattern[i%9];
    clen = abz_zlib_deflate(ZlibFrameGzip, 9, src, 64, dst, 256);
    dlen = abz_zlib_inflate(ZlibFrameGzip, dst, clen, back, 64, consumed);
    if (clen <= 0 || dlen != 64 || consumed != clen || back != src)
      fail($sformatf("direct call gave clen %0d dlen %0d consumed %0d", clen, dlen, consumed));
    if (abz_zlib_crc32(src, 0) != 0 || abz_zlib_adler32(src, 0) != 1) fail("empty checksums");
    if (crc32_bytes(
            '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39}
        ) != 32'hcbf43926)
      fail("CRC-32 check value");
    // A preset dictionary must be an error, not the positive Z_NEED_DICT
    begin
      byte unsigned dict_stream[];
      byte unsigned dict_out   [];
      dict_stream = '{8'h78, 8'h20, 8'h00, 8'h00, 8'h00, 8'h01, 8'h03, 8'h00};
      dlen        = inflate_bytes(ZlibFrameZlib, dict_stream, 16, dict_out, consumed);
      if (dlen != ZlibDataError) fail($sformatf("preset dictionary stream gave %0d", dlen));
    end
    $display("zlib direct imports: 64 -> %0d bytes", clen);
  endtask

  // Check the dictionary calls of the zlib bridge
  task automatic check_zlib_dict();
    byte unsigned dict  [];
    byte unsigned wrong [];
    byte unsigned none  [];
    byte unsigned src   [];
    byte unsigned stream[];
    byte unsigned back  [];
    int           clen;
    int           dlen;
    int           consumed;

    dict = new[300];
    foreach (dict[i]) dict[i] = 8'($urandom);
    wrong = new[300] (dict);
    wrong[7] ^= 8'h01;
    none = new[0];
    src  = new[2000];
    foreach (src[i]) src[i] = (i % 3 == 0) ? 8'($urandom) : dict[(i*7)%300];

    // Round trip in raw and zlib framing
    for (int framing = 0; framing < 2; framing++) begin
      clen = deflate_bytes_dict(framing, 1, dict, src, stream);
      dlen = inflate_bytes_dict(framing, dict, stream, src.size(), back, consumed);
      if (clen <= 0 || dlen != src.size() || consumed != clen || back != src)
        fail($sformatf("zlib dictionary round trip framing %0d gave clen %0d dlen %0d", framing,
                       clen, dlen));
    end

    // Keep the zlib stream for the error cases
    clen = deflate_bytes_dict(ZlibFrameZlib, 1, dict, src, stream);
    if (clen < 6 || stream[1][5] != 1'b1) fail("zlib stream with a dictionary lacks FDICT");
    dlen = inflate_bytes_dict(ZlibFrameZlib, wrong, stream, src.size(), back, consumed);
    if (dlen != ZlibDataError) fail($sformatf("wrong dictionary gave %0d", dlen));
    dlen = inflate_bytes_dict(ZlibFrameZlib, none, stream, src.size(), back, consumed);
    if (dlen != ZlibDataError) fail($sformatf("empty dictionary on FDICT gave %0d", dlen));
    zlib_stage_in(stream);
    abz_zlib_dict_clear();
    dlen = abz_zlib_stage_inflate_dict(ZlibFrameZlib, src.size(), consumed);
    if (dlen != ZlibNeedDict || consumed != 6)
      fail($sformatf("no staged dictionary gave %0d after %0d bytes", dlen, consumed));

    // A zlib stream without FDICT ignores the dictionary
    clen = deflate_bytes(ZlibFrameZlib, 1, src, stream);
    dlen = inflate_bytes_dict(ZlibFrameZlib, wrong, stream, src.size(), back, consumed);
    if (dlen != src.size() || back != src) fail("dictionary given to a stream without FDICT");

    // An empty dictionary gives the calls without one
    clen = deflate_bytes_dict(ZlibFrameRaw, 1, none, src, stream);
    dlen = inflate_bytes(ZlibFrameRaw, stream, src.size(), back, consumed);
    if (dlen != src.size() || back != src) fail("empty dictionary deflate");

    // gzip has no dictionary
    clen = deflate_bytes_dict(ZlibFrameGzip, 1, dict, src, stream);
    if (clen != ZlibStreamError) fail($sformatf("gzip with a dictionary gave %0d", clen));
    $display("zlib dictionary calls checked");
  endtask

  // Compare bytes against a hex string
  function automatic string to_hex(input byte unsigned data[$]);
    string text = "";
    foreach (data[i]) text = {text, $sformatf("%02x", data[i])};
    return text;
  endfunction

  // Check the streams of an empty job
  task automatic check_empty_jobs(abz_deflate_model model);
    string expected[3] = '{"0300", "6805030000000001", "1f8b08000000000004ff03000000000000000000"};
    byte unsigned none[];
    byte unsigned out[$];
    none = new[0];
    for (int framing = 0; framing < 3; framing++) begin
      model.compress(none, framing, out);
      if (to_hex(out) != expected[framing])
        fail($sformatf(
             "empty job framing %0d gave %s, expected %s", framing, to_hex(out), expected[framing]
             ));
    end
    $display("empty jobs checked");
  endtask

  // Check the tree rule on hand-made histograms
  task automatic check_tree(abz_tree_model tree);
    int unsigned     freq    [];
    int unsigned     lens    [];
    int unsigned     expected[];
    longint unsigned kraft;

    // Four symbols with a tie between a leaf and a merged node
    freq     = new[4];
    freq     = '{1, 1, 2, 4};
    expected = '{3, 3, 2, 1};
    tree.lengths(freq, 15, lens);
    if (lens != expected) fail("tree lengths for counts 1 1 2 4");

    // Fibonacci counts on 30 symbols must be limited to 15 with a Kraft sum of one
    freq    = new[30];
    freq[0] = 1;
    freq[1] = 1;
    for (int i = 2; i < 30; i++) freq[i] = freq[i-1] + freq[i-2];
    tree.lengths(freq, 15, lens);
    kraft = 0;
    foreach (lens[i]) begin
      if (lens[i] == 0 || lens[i] > 15) fail($sformatf("limited length %0d", lens[i]));
      kraft += 64'd1 << (15 - lens[i]);
    end
    if (kraft != 64'd1 << 15 || !tree.limited)
      fail($sformatf("Fibonacci limit gave Kraft %0d", kraft));

    // One used symbol
    freq = new[30];
    foreach (freq[i]) freq[i] = 0;
    freq[7] = 9;
    tree.lengths(freq, 15, lens);
    if (lens[7] != 1 || lens.sum() != 1) fail("single symbol length");
    $display("tree rule checked");
  endtask

  // Check the match rule on a run of 32 equal bytes
  task automatic check_match_rule(abz_lz_model lz);
    byte unsigned data  [];
    abz_lz_tok_t  toks  [$ ];
    int unsigned  ends  [$ ];
    lz_group_t    groups[$ ];

    data = new[32];
    foreach (data[i]) data[i] = 8'h61;
    lz.run(data, toks, ends);
    if (toks.size() != 9 || toks[8].pos != 8 || toks[8].len != 24 || toks[8].distance != 1
        || ends.size() != 1 || ends[0] != 32)
      fail($sformatf(
           "32 equal bytes gave %0d tokens, last at %0d length %0d",
           toks.size(),
           toks[$].pos,
           toks[$].len
           ));
    abz_lz_model::to_groups(data, toks, ends, 4'd3, groups);
    if (groups.size() != 4 || groups[0].lit_mask != 8'hff || groups[1].lit_mask != 0
        || !groups[1].starts[0].valid || groups[1].starts[0].len != 24 || !groups[3].job_last)
      fail("32 equal bytes gave wrong groups");
    $display("match rule checked");
  endtask

  // Compress one job with a dictionary, inflate it with zlib and check the tokens and header
  task automatic run_dict_job(abz_deflate_model model, abz_stream_checker inspector, string name,
                              input byte unsigned dict[],
                              input byte unsigned data[], input int framing,
                              output byte unsigned stream[]);
    byte unsigned out         [$];
    byte unsigned back        [];
    byte unsigned checked     [$];
    string        token_errors[$];
    int           produced;
    int           consumed;
    int unsigned  dict_id;

    model.compress(data, framing, out, dict);
    stream = out;
    abz_lz_model::check_tokens(data, model.toks, model.block_ends, token_errors, dict);
    foreach (token_errors[i]) fail($sformatf("%s: %s", name, token_errors[i]));

    // Expect every position from the dictionary's first byte to n - 4 hashed, and no pad lane
    if (model.lz.hashed_positions
        != ((dict.size() + data.size() > 3) ? dict.size() + data.size() - 3 : 0))
      fail($sformatf("%s: %0d positions hashed", name, model.lz.hashed_positions));

    // Check the header against FDICT and DICTID
    dict_id = abz_checksum::adler32(dict);
    if (framing == ZlibFrameZlib) begin
      if (stream.size() < 6 || stream[0] != 8'h68 || stream[1] != 8'h24
          || {stream[2], stream[3], stream[4], stream[5]} != dict_id)
        fail($sformatf("%s: zlib header %s, DICTID %08h", name,
                       to_hex(out[0:(out.size() < 6) ? out.size() - 1 : 5]), dict_id));
    end

    // Inflate with zlib and the same dictionary
    produced = inflate_bytes_dict(framing, dict, stream, data.size() + 1, back, consumed);
    if (produced != data.size() || consumed != stream.size() || back != data)
      fail($sformatf("%s: zlib inflate with the dictionary returned %0d consumed %0d of %0d",
                     name, produced, consumed, stream.size()));

    // Parse and check the invariants with the same dictionary
    if (!inspector.check(stream, framing, checked, dict)) begin
      foreach (inspector.errors[i]) fail($sformatf("%s: %s", name, inspector.errors[i]));
    end else if (checked.size() != data.size() || inspector.consumed != stream.size()) begin
      fail($sformatf("%s: checker inflated %0d bytes and consumed %0d", name, checked.size(),
                     inspector.consumed));
    end
  endtask

  // Compress random jobs that copy from their dictionaries, some over 64 KiB
  task automatic run_random_dict(abz_deflate_model model, abz_stream_checker inspector, int jobs);
    int unsigned reaching = 0;
    for (int job = 0; job < jobs; job++) begin
      byte unsigned dict  [];
      byte unsigned data  [];
      byte unsigned whole [$];
      byte unsigned stream[];
      int unsigned  size = (job % 8 == 7) ? $urandom_range(65536, 140000) :
          $urandom_range(0, 20000);
      int           framing = job % 2;

      dict = new[$urandom_range(1, CompDictMax)];
      foreach (dict[i]) dict[i] = 8'($urandom);
      foreach (dict[i]) whole.push_back(dict[i]);

      // Build the data from noise, runs and copies that may start in the dictionary
      while (whole.size() < dict.size() + size) begin
        int unsigned kind = $urandom_range(0, 3);
        int unsigned len = $urandom_range(1, 300);
        if (kind == 0) begin
          repeat (len) whole.push_back(8'($urandom));
        end else if (kind == 1) begin
          byte unsigned value = 8'($urandom);
          repeat (len) whole.push_back(value);
        end else begin
          int unsigned distance = $urandom_range(1, (whole.size() < 17000) ? whole.size() : 17000);
          repeat (len) whole.push_back(whole[whole.size()-distance]);
        end
      end
      data = new[size];
      foreach (data[i]) data[i] = whole[dict.size()+i];

      run_dict_job(model, inspector, $sformatf("random dictionary job %0d (%0d + %0d bytes)", job,
                                               dict.size(), size), dict, data, framing, stream);
      foreach (model.toks[i])
        if (model.toks[i].len != 0 && model.toks[i].distance > model.toks[i].pos) reaching++;
    end
    if (reaching == 0) fail("no random dictionary job had a match into its dictionary");
    $display("%0d random dictionary jobs checked, %0d matches reach into the dictionary", jobs,
             reaching);
  endtask

  // Count the data bytes that matches of one distance cover
  function automatic int unsigned covered_at(abz_deflate_model model, int unsigned distance);
    int unsigned bytes = 0;
    foreach (model.toks[i]) if (model.toks[i].len != 0 && model.toks[i].distance == distance)
      bytes += model.toks[i].len;
    return bytes;
  endfunction

  // Check dictionary jobs of chosen lengths, the empty source and the window limit
  task automatic check_dict_jobs(abz_deflate_model model, abz_stream_checker inspector);
    int unsigned  lengths[12] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 13, 16383, 16384};
    int           jobs = 0;
    byte unsigned stream[];

    foreach (lengths[l]) begin
      for (int framing = 0; framing < 2; framing++) begin
        byte unsigned dict [];
        byte unsigned noise[];
        byte unsigned mixed[];

        dict = new[lengths[l]];
        foreach (dict[i]) dict[i] = 8'($urandom);

        // Incompressible data
        noise = new[4096];
        foreach (noise[i]) noise[i] = 8'($urandom);
        run_dict_job(model, inspector,
                     $sformatf("dictionary %0d, noise, framing %0d", dict.size(), framing),
                     dict, noise, framing, stream);

        // Data that starts with the dictionary's tail and copies pieces of it
        mixed = new[3000];
        foreach (mixed[i]) begin
          if (i < 40) mixed[i] = dict[(dict.size() - 40 + i) % dict.size()];
          else if ((i / 50) % 2 == 0) mixed[i] = dict[(i * 13) % dict.size()];
          else mixed[i] = 8'($urandom);
        end
        run_dict_job(model, inspector,
                     $sformatf("dictionary %0d, copies, framing %0d", dict.size(), framing),
                     dict, mixed, framing, stream);
        if (dict.size() >= 40 && model.toks[0].len < 40 - 8)
          fail($sformatf("dictionary %0d: the dictionary's tail gave a first token of length %0d",
                         dict.size(), model.toks[0].len));
        jobs += 2;
      end
    end

    // An empty source still gives the final block and the trailer
    foreach (lengths[l]) begin
      for (int framing = 0; framing < 2; framing++) begin
        byte unsigned dict[];
        byte unsigned none[];
        byte unsigned stream[];
        string        expected;

        dict = new[lengths[l]];
        foreach (dict[i]) dict[i] = 8'($urandom);
        none = new[0];
        run_dict_job(model, inspector,
                     $sformatf("dictionary %0d, empty source, framing %0d", dict.size(),
                                      framing), dict, none, framing, stream);
        expected = (framing == ZlibFrameRaw) ? "0300" :
            $sformatf("6824%08h030000000001", abz_checksum::adler32(dict));
        if (to_hex(stream) != expected)
          fail($sformatf("dictionary %0d, empty source, framing %0d gave %s, expected %s",
                         dict.size(), framing, to_hex(stream), expected));
        jobs++;
      end
    end

    // A repeat of the dictionary at distance 16,384 is found and one at 16,385 is not
    for (int framing = 0; framing < 2; framing++) begin
      byte unsigned dict[];
      byte unsigned data[];

      dict = new[16384];
      foreach (dict[i]) dict[i] = 8'($urandom);
      data = new[8192];
      foreach (data[i]) data[i] = dict[i];
      run_dict_job(model, inspector, $sformatf("repeat at 16,384, framing %0d", framing), dict,
                   data, framing, stream);
      if (covered_at(model, 16384) < data.size() - 64)
        fail($sformatf("repeat at 16,384: %0d of %0d bytes matched", covered_at(model, 16384),
                       data.size()));
      data[0] = 8'($urandom);
      for (int i = 1; i < data.size(); i++) data[i] = dict[i-1];
      run_dict_job(model, inspector, $sformatf("repeat at 16,385, framing %0d", framing), dict,
                   data, framing, stream);
      if (model.lz.match_count != 0)
        fail($sformatf("repeat at 16,385: %0d matches", model.lz.match_count));
      jobs += 2;
    end
    $display("%0d dictionary jobs checked", jobs);
  endtask

  // Read the whole of a file
  function automatic bit read_file(input string path, output byte unsigned data[]);
    int           fd;
    int           value;
    byte unsigned bytes [$];
    fd = $fopen(path, "rb");
    if (fd == 0) return 0;
    forever begin
      value = $fgetc(fd);
      if (value < 0) break;
      bytes.push_back(8'(value));
    end
    $fclose(fd);
    data = bytes;
    return 1;
  endfunction

  // Compress random jobs made of copies, runs and noise, and check them
  task automatic run_random(abz_deflate_model model, abz_stream_checker inspector, int jobs);
    for (int job = 0; job < jobs; job++) begin
      byte unsigned data                                               [];
      byte unsigned bytes                                              [$ ];
      byte unsigned out                                                [$ ];
      byte unsigned stream                                             [];
      byte unsigned back                                               [];
      byte unsigned checked                                            [$ ];
      string        token_errors                                       [$ ];
      int unsigned  size = (job < 12) ? job : $urandom_range(1, 24000);
      int           framing = $urandom_range(0, 2);
      int           produced;
      int           consumed;

      // Build the job from segments
      while (bytes.size() < size) begin
        int unsigned kind = $urandom_range(0, 3);
        int unsigned len = $urandom_range(1, 300);
        if (kind == 0 || bytes.size() < 20) begin
          repeat (len) bytes.push_back(8'($urandom_range(0, 255)));
        end else if (kind == 1) begin
          byte unsigned value = 8'($urandom);
          repeat (len) bytes.push_back(value);
        end else begin
          int unsigned distance = $urandom_range(1, (bytes.size() < 20000) ? bytes.size() : 20000);
          repeat (len) bytes.push_back(bytes[bytes.size()-distance]);
        end
      end
      while (bytes.size() > size) void'(bytes.pop_back());
      data = bytes;

      model.compress(data, framing, out);
      stream = out;
      abz_lz_model::check_tokens(data, model.toks, model.block_ends, token_errors);
      foreach (token_errors[i]) fail($sformatf("random job %0d: %s", job, token_errors[i]));
      produced = inflate_bytes(framing, stream, data.size() + 1, back, consumed);
      if (produced != data.size() || consumed != stream.size() || back != data)
        fail($sformatf("random job %0d (%0d bytes): zlib inflate returned %0d", job, size, produced
             ));
      if (!inspector.check(stream, framing, checked)) begin
        foreach (inspector.errors[i])
        fail($sformatf("random job %0d: %s", job, inspector.errors[i]));
      end else if (checked.size() != data.size() || inspector.consumed != stream.size()) begin
        fail($sformatf("random job %0d: checker inflated %0d bytes", job, checked.size()));
      end
    end
    $display("%0d random jobs checked", jobs);
  endtask

  // Corrupt zlib streams and compare the checker's verdict with zlib's
  task automatic check_verdicts(abz_stream_checker inspector, int trials);
    int disagree = 0;
    int rejected = 0;
    int saved_distance = inspector.max_distance;
    inspector.max_distance = 32768;
    for (int t = 0; t < trials; t++) begin
      byte unsigned data            [];
      byte unsigned stream          [];
      byte unsigned back            [];
      byte unsigned checked         [$ ];
      int           framing = t % 3;
      int           produced;
      int           consumed;
      bit           zlib_ok;
      bit           check_ok;

      // Compress mixed data with zlib, then flip bits or cut the end
      data = new[$urandom_range(1, 3000)];
      foreach (data[i])
      data[i] = (i > 8 && $urandom_range(0, 2) != 0) ? data[i-$urandom_range(1, 8)] : 8'($urandom);
      void'(deflate_bytes(framing, 1 + t % 9, data, stream));
      if (t % 4 == 3) begin
        stream = new[$urandom_range(0, stream.size() - 1)] (stream);
      end else begin
        repeat (1 + t % 3) begin
          int unsigned index = $urandom_range(0, stream.size() - 1);
          stream[index] ^= 8'(1 << $urandom_range(0, 7));
        end
      end

      produced = inflate_bytes(framing, stream, 1 << 20, back, consumed);
      zlib_ok  = produced >= 0;
      check_ok = inspector.check(stream, framing, checked);
      if (!zlib_ok) rejected++;
      if (zlib_ok != check_ok || (zlib_ok && checked.size() != produced)) begin
        disagree++;
        fail($sformatf(
             "corrupt stream %0d (framing %0d, %0d bytes): zlib %s (%0d), checker %s %s",
             t,
             framing,
             stream.size(),
             zlib_ok ? "accepts" : "rejects",
             produced,
             check_ok ? "accepts" : "rejects",
             (inspector.errors.size() != 0) ? inspector.errors[0] : ""
             ));
      end
    end
    inspector.max_distance = saved_distance;
    $display("corrupt streams: %0d of %0d rejected by zlib, %0d verdicts differ", rejected, trials,
             disagree);
  endtask

  // Corrupt raw and zlib streams with dictionaries and compare the verdicts as above
  task automatic check_dict_verdicts(abz_stream_checker inspector, int trials);
    int disagree = 0;
    int rejected = 0;
    int saved_distance = inspector.max_distance;
    inspector.max_distance = 32768;
    for (int t = 0; t < trials; t++) begin
      byte unsigned dict   [];
      byte unsigned data   [];
      byte unsigned stream [];
      byte unsigned back   [];
      byte unsigned checked[$];
      int           framing = t % 2;
      int           produced;
      int           consumed;
      bit           zlib_ok;
      bit           check_ok;

      // Compress data that copies its dictionary, then flip bits or cut the end
      dict = new[$urandom_range(1, 32768)];
      foreach (dict[i]) dict[i] = (i > 8 && $urandom_range(0, 1) != 0) ? dict[i-3] : 8'($urandom);
      data = new[$urandom_range(1, 3000)];
      foreach (data[i]) begin
        int unsigned from = $urandom_range(0, dict.size() - 1);
        data[i] = ($urandom_range(0, 2) != 0) ? dict[from] : 8'($urandom);
        if (i > 4 && $urandom_range(0, 1) != 0) data[i] = data[i-4];
      end
      void'(deflate_bytes_dict(framing, 1 + t % 9, dict, data, stream));
      if (t % 4 == 3) begin
        stream = new[$urandom_range(0, stream.size() - 1)] (stream);
      end else begin
        repeat (1 + t % 3) begin
          int unsigned index = $urandom_range(0, stream.size() - 1);
          stream[index] ^= 8'(1 << $urandom_range(0, 7));
        end
      end

      produced = inflate_bytes_dict(framing, dict, stream, 1 << 20, back, consumed);
      zlib_ok  = produced >= 0;
      check_ok = inspector.check(stream, framing, checked, dict);
      if (!zlib_ok) rejected++;
      if (zlib_ok && check_ok && checked.size() == produced) begin
        foreach (back[i]) if (checked[i] != back[i]) check_ok = 0;
      end
      if (zlib_ok != check_ok || (zlib_ok && checked.size() != produced)) begin
        disagree++;
        fail({$sformatf("corrupt stream %0d with a %0d-byte dictionary (framing %0d, %0d bytes): ",
                        t, dict.size(), framing, stream.size()),
              $sformatf("zlib %s (%0d), checker %s %s", zlib_ok ? "accepts" : "rejects", produced,
                        check_ok ? "accepts" : "rejects",
                        (inspector.errors.size() != 0) ? inspector.errors[0] : "")});
      end
    end
    inspector.max_distance = saved_distance;
    $display("corrupt streams with dictionaries: %0d of %0d rejected by zlib, %0d verdicts differ",
             rejected, trials, disagree);
  endtask

  // Add one file to the size totals of a group
  function automatic void add_sizes(string group, int model_bytes, int zlib_bytes,
                                    int source_bytes);
    if (!model_total.exists(group)) begin
      model_total[group]  = 0;
      zlib_total[group]   = 0;
      source_total[group] = 0;
      files_total[group]  = 0;
    end
    model_total[group] += longint'(model_bytes);
    zlib_total[group] += longint'(zlib_bytes);
    source_total[group] += longint'(source_bytes);
    files_total[group]++;
  endfunction

  // Compress one corpus file, inflate it both ways and check the stream
  task automatic run_file(abz_deflate_model model, abz_stream_checker inspector, string dir,
                          string name, int size, string cut, string kind, int unsigned crc,
                          int index);
    byte unsigned data                [];
    byte unsigned out                 [$ ];
    byte unsigned stream              [];
    byte unsigned back                [];
    byte unsigned zlib_out            [];
    byte unsigned checked             [$ ];
    int           framing = index % 3;
    int           produced;
    int           consumed;
    int           zlib_len;
    int           stored = 0;
    int           fixed = 0;
    int           dynamic = 0;

    if (!read_file(
            {dir, "/", name}, data
        ) || data.size() != size || abz_checksum::crc32(
            data
        ) != crc) begin
      fail($sformatf("cannot read %s with %0d bytes and CRC-32 %08h", name, size, crc));
      return;
    end
    model.compress(data, framing, out);
    stream = out;

    // Check the tokens against the match limits
    begin
      string token_errors[$];
      abz_lz_model::check_tokens(data, model.toks, model.block_ends, token_errors);
      foreach (token_errors[i]) fail($sformatf("%s: %s", name, token_errors[i]));
    end

    // Inflate with zlib
    produced = inflate_bytes(framing, stream, data.size() + 1, back, consumed);
    if (produced != data.size() || consumed != stream.size() || back != data)
      fail($sformatf(
           "%s: zlib inflate returned %0d consumed %0d of %0d",
           name,
           produced,
           consumed,
           stream.size()
           ));

    // Parse and check the invariants
    if (!inspector.check(stream, framing, checked)) begin
      foreach (inspector.errors[i]) fail($sformatf("%s: %s", name, inspector.errors[i]));
    end else if (checked.size() != data.size() || inspector.consumed != stream.size()) begin
      fail($sformatf(
           "%s: inspector inflated %0d bytes and consumed %0d",
           name,
           checked.size(),
           inspector.consumed
           ));
    end

    // Track the largest match count of one block
    begin
      int unsigned block = 0;
      int unsigned count = 0;
      foreach (model.toks[i]) begin
        while (model.toks[i].pos >= model.block_ends[block]) begin
          block++;
          count = 0;
        end
        if (model.toks[i].len != 0) count++;
        if (count > most_block_matches) most_block_matches = count;
      end
    end

    // Compare with zlib level 1
    zlib_len = deflate_bytes(framing, 1, data, zlib_out);
    if (zlib_len <= 0) fail($sformatf("%s: zlib deflate returned %0d", name, zlib_len));
    foreach (model.blocks[i]) begin
      case (model.blocks[i].kind)
        BlockStored: stored++;
        BlockFixed: fixed++;
        default: dynamic++;
      endcase
    end
    add_sizes(cut, stream.size(), zlib_len, data.size());
    if (cut == "whole") add_sizes({"whole ", kind}, stream.size(), zlib_len, data.size());
    $display("%-48s %7d -> %7d (zlib-1 %7d, %5.3f) framing %0d blocks S%0d F%0d D%0d", name,
             data.size(), stream.size(), zlib_len,
             (zlib_len > 0) ? real'(stream.size()) / real'(zlib_len) : 0.0, framing, stored, fixed,
             dynamic);
  endtask

  // Walk the corpus manifest
  task automatic run_corpus(abz_deflate_model model, abz_stream_checker inspector, string dir);
    int    fd;
    string line;
    int    index = 0;
    real   ratio;

    fd = $fopen({dir, "/manifest.txt"}, "r");
    if (fd == 0) begin
      fail($sformatf("no corpus manifest in %s", dir));
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      string       name;
      string       cut;
      string       kind;
      int          size;
      int unsigned crc;
      int          zlib_size;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(
              line, "%s %d %s %s %h %d", name, size, cut, kind, crc, zlib_size
          ) != 6 || size < 0 || zlib_size < 0) begin
        fail($sformatf("cannot parse manifest line '%s'", line));
        continue;
      end
      run_file(model, inspector, dir, name, size, cut, kind, crc, index);
      index++;
    end
    $fclose(fd);
    if (index == 0) fail("empty corpus manifest");

    // Report the ratio against zlib level 1
    $display("");
    $display("%-18s %6s %10s %10s %10s %7s", "group", "files", "source", "model", "zlib-1",
             "ratio");
    foreach (model_total[group]) begin
      ratio = real'(model_total[group]) / real'(zlib_total[group]);
      $display("%-18s %6d %10d %10d %10d %7.4f", group, files_total[group], source_total[group],
               model_total[group], zlib_total[group], ratio);
    end
    // Require every match rule event to occur
    foreach (RuleEvents[i]) begin
      int unsigned count = model.lz.events.exists(
          RuleEvents[i]
      ) ? model.lz.events[RuleEvents[i]] : 0;
      $display("rule event %-34s %0d", RuleEvents[i], count);
      if (count == 0) fail($sformatf("rule event '%s' never occurred", RuleEvents[i]));
    end
    foreach (BlockEvents[i]) begin
      int unsigned count = model.events.exists(BlockEvents[i]) ? model.events[BlockEvents[i]] : 0;
      $display("block event %-37s %0d", BlockEvents[i], count);
      if (count == 0) fail($sformatf("block event '%s' never occurred", BlockEvents[i]));
    end
    $display("largest match count in one block: %0d", most_block_matches);
    $display("codes that needed the length limit: %0d", model.tree.limited_codes);
    if (model_total.exists("whole")) begin
      ratio = real'(model_total["whole"]) / real'(zlib_total["whole"]);
      $display("RATIO model / zlib level 1 over whole corpus files: %0.4f (target %0.2f)", ratio,
               RatioTarget);
      if (ratio > RatioTarget) fail("compression ratio target missed");
    end else begin
      fail("no whole files in the corpus");
    end
  endtask

  // Compress 4 KiB pieces of whole corpus files with the 16 KiB before each as the dictionary
  task automatic run_dict_corpus(abz_deflate_model model, abz_stream_checker inspector,
                                 string dir);
    int     fd;
    string  line;
    longint model_bytes = 0;
    longint zlib_bytes = 0;
    longint source_bytes = 0;
    int     pieces = 0;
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
      byte unsigned data[];
      longint       file_model = 0;
      longint       file_zlib = 0;
      int           file_pieces = 0;

      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d %s %s %h %d", name, size, cut, kind, crc, zlib_size) != 6) begin
        fail($sformatf("cannot parse manifest line '%s'", line));
        continue;
      end
      if (cut != "whole" || size < 16384 + 4096) continue;
      if (!read_file({dir, "/", name}, data) || data.size() != size) begin
        fail($sformatf("cannot read %s with %0d bytes", name, size));
        continue;
      end

      // Take every whole 4 KiB piece from 16 KiB on
      for (int base = 16384; base + 4096 <= size; base += 4096) begin
        byte unsigned dict    [];
        byte unsigned piece   [];
        byte unsigned zlib_out[];
        byte unsigned stream  [];
        int           framing = pieces % 2;
        int           zlib_len;

        dict  = new[16384];
        piece = new[4096];
        foreach (dict[i]) dict[i] = data[base-16384+i];
        foreach (piece[i]) piece[i] = data[base+i];
        run_dict_job(model, inspector, $sformatf("%s at %0d", name, base), dict, piece, framing,
                     stream);
        zlib_len = deflate_bytes_dict(framing, 1, dict, piece, zlib_out);
        if (zlib_len <= 0) fail($sformatf("%s at %0d: zlib deflate returned %0d", name, base,
                                          zlib_len));
        file_model += longint'(stream.size());
        file_zlib += longint'(zlib_len);
        source_bytes += 4096;
        file_pieces++;
        pieces++;
      end
      $display("%-48s %3d pieces -> %7d (zlib-1 %7d, %5.3f) with dictionary", name, file_pieces,
               file_model, file_zlib, real'(file_model) / real'(file_zlib));
      model_bytes += file_model;
      zlib_bytes += file_zlib;
    end
    $fclose(fd);
    if (pieces == 0) begin
      fail("no corpus file holds a 4 KiB piece after 16 KiB");
      return;
    end
    ratio = real'(model_bytes) / real'(zlib_bytes);
    $display("4 KiB pieces with 16 KiB dictionaries: %0d, model %0d bytes, zlib-1 %0d bytes",
             pieces,
             model_bytes, zlib_bytes);
    $display("RATIO model / zlib level 1 with dictionaries: %0.4f (target %0.2f) %s", ratio,
             DictRatioTarget, (ratio <= DictRatioTarget) ? "PASS" : "FAIL");
    if (ratio > DictRatioTarget) fail("compression ratio target with dictionaries missed");
  endtask

  `include "tb_model_stream.svh"
  `include "tb_model_deep.svh"

  initial begin
    abz_deflate_model  model;
    abz_stream_checker inspector;
    string             corpus;

    model     = new();
    inspector = new();

    // Check the zlib bridge
    check_zlib_direct();
    for (int framing = 0; framing < 3; framing++) begin
      check_zlib_round_trip(framing, 1, 0);
      check_zlib_round_trip(framing, 1, 4096);
      check_zlib_round_trip(framing, 6, 65536);
    end
    check_zlib_round_trip(1, 1, 5 * 1024 * 1024);

    // Check fixed parts of the model
    check_empty_jobs(model);
    check_tree(model.tree);
    check_match_rule(model.lz);
    run_random(model, inspector, 60);
    check_verdicts(inspector, 400);


    // Run the corpus
    if (!$value$plusargs("corpus=%s", corpus)) fail("no +corpus=<folder> given");
    else run_corpus(model, inspector, corpus);

    // Check jobs with dictionaries after the corpus, so its rule events are its own
    check_zlib_dict();
    check_dict_jobs(model, inspector);
    run_random_dict(model, inspector, 40);
    check_dict_verdicts(inspector, 300);
    if (corpus != "") run_dict_corpus(model, inspector, corpus);

    // Check streams across jobs
    for (int framing = 0; framing < 3; framing++) begin
      check_zlib_sync(framing, 1, 20000, 4096);
      check_zlib_sync(framing, 6, 150000, 65536);
    end
    check_zlib_sync(ZlibFrameRaw, 6, 0, 4096);
    check_leftover_bits(model, inspector);
    check_ctx_checks();
    check_stream_edges(model);
    check_decompress_edges();
    run_random_streams(model, 30);
    if (corpus != "") begin
      run_stream_corpus(model, corpus);
      run_decompress_corpus(corpus, 4096);
      run_decompress_corpus(corpus, 65536);
    end

    // Check the deep match mode, then measure it on the corpus
    check_deep(model, inspector);
    if (corpus != "") run_deep_ratio(model, inspector, corpus);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
