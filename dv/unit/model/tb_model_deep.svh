// Deep mode checks of the model testbench

  localparam real DeepRatioTarget = 1.05;

  // Deep rule events that the deep cases must reach
  localparam string DeepEvents[14] = '{
      "deep link within the group",
      "deep link from way 0",
      "deep link over 16,368",
      "deep link 64 KiB old",
      "deep bank conflict",
      "deep lane 0 reads the continuation",
      "deep way 0 tag differs",
      "deep longer candidate further back",
      "deep tie kept at the nearer candidate",
      "deep walk without a start",
      "deep walk ended by distance",
      "deep walk ended by a full compare",
      "deep walk ended without a link",
      "deep walk ended at the depth"
  };

  // Header bytes at each effort
  localparam string ZlibHeaders[5] = '{"6805", "6843", "6881", "68de", "68de"};
  localparam string ZlibDictHeaders[5] = '{"6824", "6862", "68a0", "68fd", "68fd"};
  localparam string GzipXfl[5] = '{"04", "00", "00", "00", "02"};

  // Six bytes that start every record of the record data
  localparam byte unsigned RecordKey[6] = '{8'h6b, 8'h65, 8'h79, 8'h3d, 8'h30, 8'h78};

  // Distances of the repeats from a full dictionary
  localparam int unsigned DictReach[6] = '{16360, 16367, 16368, 16369, 16376, 16384};

  import "DPI-C" function void tb_window_clear();
  import "DPI-C" function int tb_window_put8(input longint word, input int count);
  import "DPI-C" function int tb_window_deflate(input int window_bits, input int level);

  int unsigned deep_jobs = 0;
  int unsigned chain_checked = 0;
  int unsigned chain_aliased = 0;

  // Compressed size from zlib at windowBits 14 in zlib framing
  function automatic int zlib_window14(input byte unsigned data[], input int level);
    tb_window_clear();
    for (int base = 0; base < data.size(); base += 8) begin
      longint word = 0;
      int     count = (data.size() - base < 8) ? data.size() - base : 8;
      for (int k = count - 1; k >= 0; k--) word = (word << 8) | longint'(data[base+k]);
      void'(tb_window_put8(word, count));
    end
    return tb_window_deflate(14, level);
  endfunction

  function automatic int group_of(int p);
    return (p >= 0) ? p / 8 : -((7 - p) / 8);
  endfunction

  // Check the tokens of a deep job against the chain rule stated over lists of the positions
  // that hashed to each row, newest first. Where a gap in a list is over 64 KiB and its 16-bit
  // value is a usable distance, the hardware walks elsewhere, and the position is skipped.
  function automatic void check_chains(string name, input byte unsigned dict[],
                                       input byte unsigned data[], input abz_lz_tok_t toks[$],
                                       input int unsigned ends[$], input int unsigned effort);
    int unsigned  depth = 2 << effort;
    int           d_len = dict.size();
    int           n = data.size();
    byte unsigned whole   [];
    int           prev    [];
    int unsigned  tags    [];
    int           newest  [int];
    bit           cut_at  [int];
    int unsigned  best_len[];
    int unsigned  best_dist[];
    int unsigned  bounds  [];
    bit           known   [];
    int unsigned  problems = 0;

    whole = new[d_len + n];
    foreach (dict[i]) whole[i] = dict[i];
    foreach (data[i]) whole[d_len+i] = data[i];
    foreach (ends[i]) cut_at[ends[i]] = 1;

    // List the positions of every row
    prev = new[whole.size()];
    tags = new[whole.size()];
    for (int s = 0; s < whole.size(); s++) begin
      int unsigned bank;
      int unsigned row;
      int          key;
      prev[s] = -1;
      if (s + 4 > whole.size()) continue;
      abz_lz_model::hash({whole[s+3], whole[s+2], whole[s+1], whole[s]}, bank, row, tags[s]);
      key = bank * HashRows + row;
      if (newest.exists(key)) prev[s] = newest[key];
      newest[key] = s;
    end

    // Walk each data position over the list of its row from the newest earlier group
    best_len  = new[n];
    best_dist = new[n];
    bounds    = new[n];
    known     = new[n];
    for (int p = 0; p < n; p++) begin
      int s = d_len + p;
      int g = p / 8;
      int limit;
      int c;
      int unsigned d;

      limit = (cut_at.exists(8 * g + 8) || 8 * g + 8 >= n) ? 8 * g + 8 : 8 * g + 16;
      if (limit > n) limit = n;
      bounds[p]    = limit - p;
      known[p]     = 1;
      best_len[p]  = 0;
      best_dist[p] = 0;
      if (s + 4 > whole.size()) continue;

      c = prev[s];
      while (c >= 0 && group_of(c - d_len) == g) c = prev[c];
      if (c < 0) continue;
      d = s - c;
      if (d > DeepMaxDist) begin
        if (d % 65536 != 0 && d % 65536 <= DeepMaxDist) known[p] = 0;
        continue;
      end
      for (int unsigned step = 1; step <= depth; step++) begin
        int gap;
        if (step > 1 || tags[c] == tags[s]) begin
          int unsigned len = 0;
          while (len < bounds[p] && whole[c+len] == whole[s+len]) len++;
          if (len > best_len[p]) begin
            best_len[p]  = len;
            best_dist[p] = d;
          end
          if (len == bounds[p]) break;
        end
        if (prev[c] < 0) break;
        gap = c - prev[c];
        if (gap > DeepMaxDist) begin
          if (step < depth && gap % 65536 != 0 && gap % 65536 <= DeepMaxDist
              && d + gap % 65536 <= DeepMaxDist)
            known[p] = 0;
          break;
        end
        d += gap;
        if (d > DeepMaxDist) break;
        c = prev[c];
      end
    end

    // Check each token against the lengths and distances of the walks
    foreach (toks[t]) begin
      abz_lz_tok_t tok = toks[t];
      int          p = tok.pos;
      if (!known[p]) begin
        chain_aliased++;
        continue;
      end
      chain_checked++;
      if (tok.len != 0) begin
        int unsigned taken = (tok.len < bounds[p]) ? tok.len : bounds[p];
        bit          plain;
        if (taken != best_len[p] || tok.distance != best_dist[p]) begin
          problems++;
          if (problems <= 3)
            fail($sformatf("%s: match at %0d takes %0d bytes at distance %0d, chain gives %0d at %0d",
                           name, p, taken, tok.distance, best_len[p], best_dist[p]));
        end

        // A match taken at the cursor has looked one position ahead
        plain = (t == 0) || (toks[t-1].len != 0) || (known[p-1] && best_len[p-1] < MinMatch);
        if (plain && p % 8 != 7 && p + 1 < n && known[p+1] && best_len[p+1] > taken) begin
          problems++;
          if (problems <= 3)
            fail($sformatf("%s: match at %0d of %0d bytes taken before %0d bytes at %0d", name,
                           p, taken, best_len[p+1], p + 1));
        end
      end else begin
        int unsigned next = 0;
        if (p % 8 == 0 && t > 0 && toks[t-1].len != 0) continue;
        if (t + 1 < toks.size() && toks[t+1].len != 0)
          next = (toks[t+1].len < bounds[p+1]) ? toks[t+1].len : bounds[p+1];
        if (best_len[p] >= MinMatch && best_len[p] >= next) begin
          problems++;
          if (problems <= 3)
            fail($sformatf("%s: literal at %0d where the chain gives %0d bytes", name, p,
                           best_len[p]));
        end
      end
    end
    if (problems > 3) fail($sformatf("%s: %0d tokens break the chain rule", name, problems));
  endfunction

  // Expected start of a stream at an effort
  function automatic string deep_header(int framing, int unsigned effort, bit has_dict,
                                        int unsigned dict_id);
    if (framing == ZlibFrameZlib && has_dict)
      return $sformatf("%s%08h", ZlibDictHeaders[effort], dict_id);
    if (framing == ZlibFrameZlib) return ZlibHeaders[effort];
    if (framing == ZlibFrameGzip) return {"1f8b080000000000", GzipXfl[effort], "ff"};
    return "";
  endfunction

  // Compress one deep job and check its header, tokens, chains and inflation
  task automatic run_deep_job(abz_deflate_model model, abz_stream_checker inspector, string name,
                              input byte unsigned dict[], input byte unsigned data[],
                              input int framing, input int unsigned effort,
                              output byte unsigned stream[]);
    byte unsigned out         [$];
    byte unsigned back        [];
    byte unsigned checked     [$];
    string        token_errors[$];
    string        header;
    int           produced;
    int           consumed;

    model.compress(data, framing, out, dict, effort);
    stream = out;
    deep_jobs++;

    // Check the tokens
    abz_lz_model::check_tokens(data, model.toks, model.block_ends, token_errors, dict);
    foreach (token_errors[i]) fail($sformatf("%s: %s", name, token_errors[i]));
    foreach (model.toks[i]) begin
      if (model.toks[i].distance > DeepMaxDist) begin
        fail($sformatf("%s: match at %0d has distance %0d", name, model.toks[i].pos,
                       model.toks[i].distance));
        break;
      end
    end
    if (model.lz.lost_positions != 0)
      fail($sformatf("%s: %0d positions lost", name, model.lz.lost_positions));
    if (model.lz.hashed_positions
        != ((dict.size() + data.size() > 3) ? dict.size() + data.size() - 3 : 0))
      fail($sformatf("%s: %0d positions hashed", name, model.lz.hashed_positions));
    check_chains(name, dict, data, model.toks, model.block_ends, effort);

    // Check the header
    header = deep_header(framing, effort, dict.size() != 0, abz_checksum::adler32(dict));
    if (header.len() != 0 && to_hex(out[0:header.len()/2-1]) != header)
      fail($sformatf("%s: stream starts %s, expected %s", name,
                     to_hex(out[0:header.len()/2-1]), header));

    // Inflate with zlib and with the checker, both with the dictionary
    produced = inflate_bytes_dict(framing, dict, stream, data.size() + 1, back, consumed);
    if (produced != data.size() || consumed != stream.size() || back != data)
      fail($sformatf("%s: zlib inflate returned %0d consumed %0d of %0d", name, produced,
                     consumed, stream.size()));
    if (!inspector.check(stream, framing, checked, dict)) begin
      foreach (inspector.errors[i]) fail($sformatf("%s: %s", name, inspector.errors[i]));
    end else if (checked.size() != data.size() || inspector.consumed != stream.size()) begin
      fail($sformatf("%s: checker inflated %0d bytes and consumed %0d", name, checked.size(),
                     inspector.consumed));
    end
  endtask

  // Mixed data: noise, runs, two-byte patterns, records with a common prefix and copies
  function automatic void deep_data(input int unsigned size, input int unsigned reach,
                                    ref byte unsigned whole[$], input int unsigned from);
    while (whole.size() < from + size) begin
      int unsigned kind = $urandom_range(0, 5);
      int unsigned len = $urandom_range(1, 300);
      if (kind == 0 || whole.size() < 20) begin
        repeat (len) whole.push_back(8'($urandom));
      end else if (kind == 1) begin
        byte unsigned value = 8'($urandom);
        repeat (len) whole.push_back(value);
      end else if (kind == 2) begin
        byte unsigned pair[2] = '{8'($urandom), 8'($urandom)};
        for (int unsigned k = 0; k < len; k++) whole.push_back(pair[k%2]);
      end else if (kind == 3) begin
        // Records that share 6 bytes, so rows hold long chains of near misses
        repeat (len / 10 + 1) begin
          foreach (RecordKey[k]) whole.push_back(RecordKey[k]);
          repeat (4) whole.push_back(8'($urandom_range(97, 100)));
        end
      end else begin
        int unsigned distance = $urandom_range(1, (whole.size() < reach) ? whole.size() : reach);
        repeat (len) whole.push_back(whole[whole.size()-distance]);
      end
    end
    while (whole.size() > from + size) void'(whole.pop_back());
  endfunction

  // Split a sequence into a dictionary of the given size and the data behind it
  function automatic void split(input byte unsigned whole[$], input int unsigned dict_len,
                                output byte unsigned dict[], output byte unsigned data[]);
    dict = new[dict_len];
    data = new[whole.size() - dict_len];
    foreach (dict[i]) dict[i] = whole[i];
    foreach (data[i]) data[i] = whole[dict_len+i];
  endfunction

  // Empty jobs at every effort give exactly the header, an empty block and the trailer
  task automatic check_deep_empty(abz_deflate_model model);
    byte unsigned none[];
    byte unsigned dict[];
    byte unsigned out [$];
    none = new[0];
    dict = new[13];
    foreach (dict[i]) dict[i] = 8'($urandom);
    for (int unsigned effort = 0; effort <= EffortMax; effort++) begin
      string expected[3];
      string with_dict;
      expected[0] = "0300";
      expected[1] = {ZlibHeaders[effort], "030000000001"};
      expected[2] = {"1f8b080000000000", GzipXfl[effort], "ff03000000000000000000"};
      for (int framing = 0; framing < 3; framing++) begin
        model.compress(none, framing, out, none, effort);
        if (to_hex(out) != expected[framing])
          fail($sformatf("empty job effort %0d framing %0d gave %s, expected %s", effort,
                         framing, to_hex(out), expected[framing]));
      end
      with_dict = $sformatf("%s%08h030000000001", ZlibDictHeaders[effort],
                            abz_checksum::adler32(dict));
      model.compress(none, ZlibFrameZlib, out, dict, effort);
      if (to_hex(out) != with_dict)
        fail($sformatf("empty job effort %0d with a dictionary gave %s, expected %s", effort,
                       to_hex(out), with_dict));
    end
    $display("deep: empty jobs checked at every effort");
  endtask

  // Random deep jobs, a third of them behind a dictionary
  task automatic run_deep_random(abz_deflate_model model, abz_stream_checker inspector,
                                 int jobs_per_effort);
    for (int unsigned effort = 1; effort <= EffortMax; effort++) begin
      for (int job = 0; job < jobs_per_effort; job++) begin
        byte unsigned whole [$];
        byte unsigned dict  [];
        byte unsigned data  [];
        byte unsigned stream[];
        int unsigned  dict_len = (job % 3 == 2) ? $urandom_range(1, CompDictMax) : 0;
        int unsigned  size = (job < 4) ? job : $urandom_range(5, 24000);
        int           framing = (dict_len != 0) ? job % 2 : $urandom_range(0, 2);

        deep_data(dict_len, 20000, whole, 0);
        deep_data(size, 20000, whole, dict_len);
        split(whole, dict_len, dict, data);
        run_deep_job(model, inspector, $sformatf("deep random effort %0d job %0d (%0d + %0d bytes)",
                                                 effort, job, dict_len, size), dict, data,
                     framing, effort, stream);
      end
    end
    $display("deep: %0d random jobs at each effort checked", jobs_per_effort);
  endtask

  // Dictionaries of every pad count and the largest sizes, with data that copies them
  task automatic check_deep_dicts(abz_deflate_model model, abz_stream_checker inspector);
    int unsigned  lengths[12] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 13, 16383, 16384};
    int unsigned  reaching = 0;
    byte unsigned stream[];
    for (int unsigned effort = 1; effort <= EffortMax; effort++) begin
      foreach (lengths[l]) begin
        byte unsigned dict[];
        byte unsigned data[];
        dict = new[lengths[l]];
        foreach (dict[i]) dict[i] = 8'($urandom_range(0, 3) == 0 ? $urandom : 97 + i % 5);
        data = new[3000];
        foreach (data[i]) begin
          if (i < 40) data[i] = dict[(dict.size() - 40 + i) % dict.size()];
          else if ((i / 50) % 2 == 0) data[i] = dict[(i * 13) % dict.size()];
          else data[i] = 8'($urandom);
        end
        run_deep_job(model, inspector, $sformatf("deep dictionary %0d effort %0d", dict.size(),
                                                 effort), dict, data, l % 2, effort, stream);
        foreach (model.toks[i])
          if (model.toks[i].len != 0 && model.toks[i].distance > model.toks[i].pos) reaching++;
      end
    end
    if (reaching == 0) fail("deep: no match reaches into a dictionary");
    $display("deep: dictionaries checked, %0d matches reach into them", reaching);
  endtask

  // Repeats 16,360 to 16,384 bytes back: up to 16,368 they are found, beyond it never
  task automatic check_deep_reach(abz_deflate_model model, abz_stream_checker inspector);
    byte unsigned stream[];
    for (int unsigned effort = 1; effort <= EffortMax; effort++) begin
      for (int unsigned distance = 16360; distance <= 16384; distance++) begin
        byte unsigned data[];
        byte unsigned none[];
        data = new[distance + 3000];
        foreach (data[i]) data[i] = (i < distance) ? 8'($urandom) : data[i-distance];
        run_deep_job(model, inspector, $sformatf("deep repeat at %0d effort %0d", distance,
                                                 effort), none, data, effort % 3, effort, stream);
        check_reach(model, distance, 3000);
      end

      // The same from a full dictionary, whose first 16 bytes are out of reach
      foreach (DictReach[k]) begin
        byte unsigned dict[];
        byte unsigned data[];
        int unsigned  distance = DictReach[k];
        dict = new[16384];
        foreach (dict[i]) dict[i] = 8'($urandom);
        data = new[3000];
        foreach (data[i]) data[i] = dict[16384-distance+i];
        run_deep_job(model, inspector, $sformatf("deep dictionary repeat at %0d effort %0d",
                                                 distance, effort), dict, data, effort % 2,
                     effort, stream);
        check_reach(model, distance, 3000);
      end
    end
    $display("deep: repeats 16,360 to 16,384 bytes back checked");
  endtask

  function automatic void check_reach(abz_deflate_model model, int unsigned distance,
                                      int unsigned repeated);
    int unsigned bytes = covered_at(model, distance);
    if (distance <= DeepMaxDist && bytes < repeated - 64)
      fail($sformatf("deep repeat at %0d: %0d of %0d bytes matched", distance, bytes, repeated));
    if (distance > DeepMaxDist && bytes != 0)
      fail($sformatf("deep repeat at %0d: %0d bytes matched at that distance", distance, bytes));
  endfunction

  // Find two bytes whose alternating words hash to one bank and different rows
  function automatic void same_bank_pair(output byte unsigned pair[2]);
    forever begin
      int unsigned bank[2];
      int unsigned row [2];
      int unsigned tag [2];
      pair[0] = 8'($urandom);
      pair[1] = 8'($urandom);
      if (pair[0] == pair[1]) continue;
      abz_lz_model::hash({pair[1], pair[0], pair[1], pair[0]}, bank[0], row[0], tag[0]);
      abz_lz_model::hash({pair[0], pair[1], pair[0], pair[1]}, bank[1], row[1], tag[1]);
      if (bank[0] == bank[1] && row[0] != row[1]) return;
    end
  endfunction

  // Find words that all hash to the row of the first
  function automatic void same_row_words(output bit [31:0] words[8]);
    int unsigned bank;
    int unsigned row;
    int unsigned tag;
    words[0] = $urandom;
    abz_lz_model::hash(words[0], bank, row, tag);
    for (int k = 1; k < 8; k++) begin
      forever begin
        int unsigned other_bank;
        int unsigned other_row;
        words[k] = $urandom;
        abz_lz_model::hash(words[k], other_bank, other_row, tag);
        if (other_bank == bank && other_row == row) break;
      end
    end
  endfunction

  // Groups with several lanes on one row or one bank: runs, alternating pairs on one bank and
  // groups built from two words of one row, between noise
  task automatic check_deep_rows(abz_deflate_model model, abz_stream_checker inspector);
    byte unsigned stream[];
    byte unsigned none  [];
    for (int unsigned effort = 1; effort <= EffortMax; effort++) begin
      byte unsigned pair [2];
      bit [31:0]    words[8];
      byte unsigned data [];
      byte unsigned bytes[$];
      int unsigned  in_group;
      int unsigned  conflicts;
      same_bank_pair(pair);
      same_row_words(words);
      while (bytes.size() < 12000) begin
        int unsigned len = $urandom_range(3, 90);
        case ($urandom_range(0, 3))
          0: repeat (len) bytes.push_back(8'($urandom));
          1: repeat (len) bytes.push_back(pair[0]);
          2: for (int unsigned k = 0; k < len; k++) bytes.push_back(pair[(k+len)%2]);
          default: begin
            while (bytes.size() % 8 != 0) bytes.push_back(8'($urandom));
            repeat (len / 8 + 1) begin
              bit [31:0] low = words[$urandom_range(0, 7)];
              bit [31:0] high = words[$urandom_range(0, 7)];
              for (int k = 0; k < 4; k++) bytes.push_back(low[8*k+:8]);
              for (int k = 0; k < 4; k++) bytes.push_back(high[8*k+:8]);
            end
          end
        endcase
      end
      data = bytes;
      in_group  = model.lz.events.exists("deep link within the group") ?
          model.lz.events["deep link within the group"] : 0;
      conflicts = model.lz.events.exists("deep bank conflict") ?
          model.lz.events["deep bank conflict"] : 0;
      run_deep_job(model, inspector, $sformatf("deep shared rows effort %0d", effort), none, data,
                   effort % 3, effort, stream);
      if (model.lz.events["deep link within the group"] - in_group < 1000
          || model.lz.events["deep bank conflict"] - conflicts < 1000)
        fail($sformatf("deep shared rows effort %0d: %0d links within a group, %0d conflicts",
                       effort, model.lz.events["deep link within the group"] - in_group,
                       model.lz.events["deep bank conflict"] - conflicts));
    end
    $display("deep: groups sharing one row or one bank checked");
  endtask

  // Jobs of 64 KiB plus 1 byte to 200 KiB, with repeats across the 65,536 boundary
  task automatic check_deep_long(abz_deflate_model model, abz_stream_checker inspector);
    int unsigned  sizes[6] = '{65537, 65544, 69631, 98309, 131073, 204800};
    int unsigned  spans[6] = '{5000, 16368, 16369, 65536, 65636, 81904};
    byte unsigned stream[];
    for (int unsigned effort = 1; effort <= EffortMax; effort++) begin
      foreach (sizes[s]) begin
        byte unsigned whole[$];
        byte unsigned dict [];
        byte unsigned data [];
        int unsigned  dict_len = (s % 3 == 1) ? 16384 : 0;
        deep_data(dict_len, 20000, whole, 0);
        deep_data(sizes[s], 20000, whole, dict_len);

        // Copy pieces across the boundary from each span back
        foreach (spans[k]) begin
          int unsigned at = dict_len + 80 * k + ((spans[k] < 65536) ? 65536 - 200 : spans[k] + 100);
          for (int unsigned i = 0; i < 60 && at + i < whole.size(); i++)
            whole[at+i] = whole[at+i-spans[k]];
        end

        // Repeat noise exactly 64 KiB later, which the 16-bit positions alias to distance 0
        if (sizes[s] > 65536 + 4096 + 1000)
          for (int unsigned i = 0; i < 4096; i++) begin
            whole[dict_len+1000+i] = 8'($urandom);
            whole[dict_len+65536+1000+i] = whole[dict_len+1000+i];
          end
        split(whole, dict_len, dict, data);
        run_deep_job(model, inspector, $sformatf("deep long %0d + %0d effort %0d", dict_len,
                                                 sizes[s], effort), dict, data,
                     (dict_len != 0) ? s % 2 : (s + effort) % 3, effort, stream);
      end
    end
    $display("deep: jobs over 64 KiB checked");
  endtask

  // Two-job streams at every effort: the second job is primed with the first one's history
  task automatic check_deep_streams(abz_deflate_model model);
    for (int unsigned effort = 1; effort <= EffortMax; effort++) begin
      for (int framing = 0; framing < 3; framing++) begin
        byte unsigned whole  [$];
        byte unsigned first  [];
        byte unsigned second [];
        byte unsigned history[];
        byte unsigned out    [$];
        byte unsigned stream [$];
        byte unsigned back   [];
        byte unsigned source [];
        byte unsigned none   [];
        string        token_errors[$];
        int unsigned  kept;
        int           produced;
        int           consumed;
        string        header;

        deep_data(20000 + 1000 * framing + effort, 20000, whole, 0);
        deep_data(9000, 16000, whole, whole.size());
        split(whole, 20000 + 1000 * framing + effort, first, second);
        source = whole;
        none = new[0];

        model.compress_stream(first, framing, out, none, 0, 1, 0, 1, 0, effort);
        append(stream, out);
        header = deep_header(framing, effort, 0, 0);
        if (header.len() != 0 && to_hex(out[0:header.len()/2-1]) != header)
          fail($sformatf("deep stream effort %0d framing %0d starts %s", effort, framing,
                         to_hex(out[0:header.len()/2-1])));

        kept = abz_stream_model::compress_hist_len(0, first.size());
        slice(first, first.size() - kept, kept, history);
        model.compress_stream(second, framing, out, history, 1, 0, model.crc32, model.adler32,
                              first.size(), effort);
        append(stream, out);
        abz_lz_model::check_tokens(second, model.toks, model.block_ends, token_errors, history);
        foreach (token_errors[i])
          fail($sformatf("deep stream effort %0d framing %0d: %s", effort, framing,
                         token_errors[i]));
        check_chains($sformatf("deep stream effort %0d framing %0d", effort, framing), history,
                     second, model.toks, model.block_ends, effort);

        produced = inflate_bytes(framing, stream, source.size() + 1, back, consumed);
        if (produced != source.size() || consumed != stream.size() || back != source)
          fail($sformatf("deep stream effort %0d framing %0d: zlib inflate returned %0d", effort,
                         framing, produced));
      end
    end
    $display("deep: two-job streams checked");
  endtask

  // Run every deep case and require every deep rule event
  task automatic check_deep(abz_deflate_model model, abz_stream_checker inspector);
    int saved_distance = inspector.max_distance;
    inspector.max_distance = DeepMaxDist;
    check_deep_empty(model);
    run_deep_random(model, inspector, 16);
    check_deep_dicts(model, inspector);
    check_deep_reach(model, inspector);
    check_deep_rows(model, inspector);
    check_deep_long(model, inspector);
    check_deep_streams(model);
    inspector.max_distance = saved_distance;

    foreach (DeepEvents[i]) begin
      int unsigned count = model.lz.events.exists(DeepEvents[i]) ? model.lz.events[DeepEvents[i]]
          : 0;
      $display("deep rule event %-40s %0d", DeepEvents[i], count);
      if (count == 0) fail($sformatf("deep rule event '%s' never occurred", DeepEvents[i]));
    end
    $display("deep: %0d jobs, %0d tokens checked against the chains, %0d skipped for aliasing",
             deep_jobs, chain_checked, chain_aliased);
  endtask

  // Ratio of every effort against zlib at windowBits 14, over the whole corpus files
  task automatic run_deep_ratio(abz_deflate_model model, abz_stream_checker inspector,
                                string dir);
    int          fd;
    string       line;
    longint      source_bytes = 0;
    longint      model_bytes[EffortMax+1];
    longint      walk_total [EffortMax+1];
    longint      groups = 0;
    longint      zlib_bytes [3];
    int          levels     [3] = '{1, 6, 9};
    real         worst      [EffortMax+1];
    string       worst_name [EffortMax+1];
    int          files = 0;

    foreach (model_bytes[e]) begin
      model_bytes[e] = 0;
      walk_total[e]  = 0;
      worst[e]       = 0.0;
      worst_name[e]  = "";
    end
    foreach (zlib_bytes[l]) zlib_bytes[l] = 0;
    fd = $fopen({dir, "/manifest.txt"}, "r");
    if (fd == 0) begin
      fail($sformatf("no corpus manifest in %s", dir));
      return;
    end
    inspector.max_distance = DeepMaxDist;
    while ($fgets(line, fd) > 0) begin
      string        name;
      string        cut;
      string        kind;
      int           size;
      int unsigned  crc;
      int           zlib_size;
      byte unsigned data [];
      byte unsigned none [];
      int           sizes[EffortMax+1];
      int           zlib_sizes[3];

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

      // Compress at every effort and with zlib at each level
      for (int unsigned effort = 0; effort <= EffortMax; effort++) begin
        byte unsigned stream[];
        if (effort == 0) begin
          byte unsigned out[$];
          model.compress(data, ZlibFrameZlib, out);
          stream = out;
        end else begin
          run_deep_job(model, inspector, $sformatf("%s effort %0d", name, effort), none, data,
                       ZlibFrameZlib, effort, stream);
        end
        sizes[effort] = stream.size();
        model_bytes[effort] += longint'(stream.size());
        walk_total[effort] += longint'(model.lz.walk_steps);
      end
      foreach (levels[l]) begin
        zlib_sizes[l] = zlib_window14(data, levels[l]);
        if (zlib_sizes[l] <= 0)
          fail($sformatf("%s: zlib level %0d returned %0d", name, levels[l], zlib_sizes[l]));
        zlib_bytes[l] += longint'(zlib_sizes[l]);
      end
      foreach (sizes[e]) begin
        real ratio = real'(sizes[e]) / real'(zlib_sizes[1]);
        if (ratio > worst[e]) begin
          worst[e]      = ratio;
          worst_name[e] = name;
        end
      end
      $display("deep ratio %-40s %7d: effort 0-4 %7d %7d %7d %7d %7d, zlib-14 1/6/9 %7d %7d %7d",
               name, size, sizes[0], sizes[1], sizes[2], sizes[3], sizes[4], zlib_sizes[0],
               zlib_sizes[1], zlib_sizes[2]);
      source_bytes += longint'(size);
      groups += longint'((size + 7) / 8);
      files++;
    end
    $fclose(fd);
    inspector.max_distance = WindowBytes;
    if (files == 0) begin
      fail("no whole files in the corpus");
      return;
    end

    // Report the totals against each zlib level
    $display("");
    $display("%0d whole files, %0d bytes; zlib windowBits 14: level 1 %0d, level 6 %0d, level 9 %0d",
             files, source_bytes, zlib_bytes[0], zlib_bytes[1], zlib_bytes[2]);
    $display("%-8s %10s %8s %8s %8s %11s  %s", "effort", "bytes", "/zlib-1", "/zlib-6",
             "/zlib-9", "steps/group", "worst file against zlib-6");
    foreach (model_bytes[e])
      $display("%-8d %10d %8.4f %8.4f %8.4f %11.2f  %s %0.4f", e, model_bytes[e],
               real'(model_bytes[e]) / real'(zlib_bytes[0]),
               real'(model_bytes[e]) / real'(zlib_bytes[1]),
               real'(model_bytes[e]) / real'(zlib_bytes[2]), real'(walk_total[e]) / real'(groups),
               worst_name[e], worst[e]);
    $display("RATIO effort 4 / zlib level 6: %0.4f (target %0.2f)",
             real'(model_bytes[4]) / real'(zlib_bytes[1]), DeepRatioTarget);
    $display("RATIO effort 1 / effort 0: %0.4f (target below 1)",
             real'(model_bytes[1]) / real'(model_bytes[0]));
    if (real'(model_bytes[4]) > DeepRatioTarget * real'(zlib_bytes[1]))
      fail("deep ratio target of effort 4 missed");
    if (model_bytes[1] >= model_bytes[0]) fail("effort 1 is not smaller than the fast mode");
  endtask
