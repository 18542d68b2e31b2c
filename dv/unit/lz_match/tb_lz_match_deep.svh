// Deep mode cases of the match finder testbench

  // Cycles that the deep cases may take on top of the other sections
  localparam int unsigned DeepMaxCycles = 1_500_000;

  localparam int unsigned DeepDictSizes[3] = '{13, 4096, 16384};

  // Repeat distances near the deep limit, for plain jobs and behind a full dictionary
  localparam int unsigned DeepReach[4] = '{16360, 16368, 16369, 16384};
  localparam int unsigned DeepDictReach[4] = '{16368, 16369, 16361, 16385};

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

  function automatic lz_job deep_job(string name, int unsigned effort, int unsigned len);
    lz_job j = new_job(name, len);
    j.effort = effort;
    return j;
  endfunction

  // Runs, alternating pairs on one bank and groups built from two words of one row
  function automatic lz_job shared_row_job(string name, int unsigned effort, int unsigned len);
    lz_job        j;
    byte unsigned pair [2];
    bit [31:0]    words[8];
    byte unsigned bytes[$];
    same_bank_pair(pair);
    same_row_words(words);
    while (bytes.size() < len) begin
      int unsigned piece = $urandom_range(3, 90);
      case ($urandom_range(0, 3))
        0: repeat (piece) bytes.push_back(8'($urandom));
        1: repeat (piece) bytes.push_back(pair[0]);
        2: for (int unsigned k = 0; k < piece; k++) bytes.push_back(pair[(k+piece)%2]);
        default: begin
          while (bytes.size() % Lanes != 0) bytes.push_back(8'($urandom));
          repeat (piece / 8 + 1) begin
            bit [31:0] low = words[$urandom_range(0, 7)];
            bit [31:0] high = words[$urandom_range(0, 7)];
            for (int k = 0; k < 4; k++) bytes.push_back(low[8*k+:8]);
            for (int k = 0; k < 4; k++) bytes.push_back(high[8*k+:8]);
          end
        end
      endcase
    end
    j = deep_job(name, effort, len);
    foreach (j.data[i]) j.data[i] = bytes[i];
    return j;
  endfunction

  // Copies that end on a group boundary, each followed by a byte that breaks it
  function automatic lz_job group_end_job(string name, int unsigned effort, int unsigned len);
    lz_job       j;
    int unsigned at;
    j = deep_job(name, effort, len);
    fill_random(j.data, 0, len);
    at = 700;
    while (at + 80 < len) begin
      int unsigned distance = $urandom_range(9, 600);
      int unsigned start = at + $urandom_range(0, 7);
      int unsigned stop = (start / Lanes + $urandom_range(1, 6)) * Lanes;
      for (int unsigned k = start; k < stop; k++) j.data[k] = j.data[k-distance];
      j.data[stop]    = ~j.data[stop-distance];
      j.data[start-1] = ~j.data[start-1-distance];
      at              = stop + $urandom_range(4, 40);
    end
    return j;
  endfunction

  // Copies of 4 to 7 bytes from the bytes near group first, so that walks compare that region
  // again and again. No nine bytes occur twice, so no match is full and no continuation is read.
  function automatic lz_job short_copy_job(string name, int unsigned effort, int unsigned first,
                                           int unsigned len);
    lz_job j;
    j = deep_job(name, effort, len);
    forever begin
      int unsigned at = 8 * first + 800;
      int unsigned source = 8 * first - 200;
      bit          seen[longint];
      bit          repeated = 0;

      fill_random(j.data, 0, len);
      while (at + 12 < len) begin
        int unsigned piece = $urandom_range(4, 7);
        for (int unsigned k = 0; k < piece; k++) j.data[at+k] = j.data[source+k];
        at += piece + $urandom_range(2, 9);
        source += 10;
        if (source + 10 > 8 * first + 600) source = 8 * first - 200;
      end

      // Draw again if any nine bytes repeat
      for (int unsigned p = 0; p + 9 <= len && !repeated; p++) begin
        longint key = 0;
        for (int unsigned k = 0; k < 8; k++) key = (key << 8) | longint'(j.data[p+k]);
        key = key ^ (longint'(j.data[p+8]) << 56) ^ longint'(j.data[p+8]) * 64'h9E3779B97F4A7C15;
        if (seen.exists(key)) repeated = 1;
        seen[key] = 1;
      end
      if (!repeated) return j;
    end
  endfunction

  // Give every job of a list the model's walk steps, for the cycle budget
  function automatic longint model_steps(lz_job jobs[$]);
    longint steps = 0;
    foreach (jobs[k]) begin
      abz_lz_tok_t toks[$];
      int unsigned ends[$];
      model.run(jobs[k].data, toks, ends, jobs[k].dict, jobs[k].effort);
      steps += longint'(model.walk_steps);
    end
    return steps;
  endfunction

  // Send a list of jobs back to back and report their cycles
  task automatic run_deep_list(string title, lz_job jobs[$]);
    longint start;
    longint steps;
    int     bytes = 0;
    steps = model_steps(jobs);
    foreach (jobs[k]) begin
      bytes += jobs[k].data.size() + jobs[k].dict.size();
      pending.push_back(jobs[k]);
    end
    start = cycle;
    drive_all();
    wait_idle();
    $display("  %s: %0d jobs, %0d bytes in %0d cycles, model walk steps %0d", title, jobs.size(),
             bytes, cycle - start - 5, steps);
  endtask

  // Link use: a pattern at position 0 and one copy of it in group 3 of a 48-byte job
  localparam int unsigned LinkJobBytes = 48;
  localparam int unsigned LinkCopyGroup = 3;

  function automatic bit [31:0] word_at(const ref byte unsigned data[], input int unsigned p);
    return {data[p+3], data[p+2], data[p+1], data[p]};
  endfunction

  // Redraw the job until no position but the copy hashes to the row of position 0, so the
  // copy's walk is the only one that can read the link of group 0 lane 0.
  function automatic lz_job link_use_job(string name, int unsigned lane, int unsigned copy_len,
                                         output int unsigned bound,
                                         output int unsigned compare_len);
    lz_job       j;
    int unsigned start = LinkCopyGroup * Lanes + lane;
    int unsigned last_group = (LinkJobBytes - 1) / Lanes;
    int unsigned stop;

    forever begin
      int unsigned bank;
      int unsigned row;
      int unsigned tag;
      bit          shared = 0;

      j = deep_job(name, 1, LinkJobBytes);
      fill_random(j.data, 0, LinkJobBytes);
      for (int unsigned k = 0; k < copy_len; k++) j.data[start+k] = j.data[k];
      if (start + copy_len < LinkJobBytes) j.data[start+copy_len] = ~j.data[copy_len];

      // Check the row of position 0 against every other hashed position
      abz_lz_model::hash(word_at(j.data, 0), bank, row, tag);
      for (int unsigned p = 1; p + 4 <= LinkJobBytes; p++) begin
        int unsigned other_bank;
        int unsigned other_row;
        int unsigned other_tag;
        if (p == start) continue;
        abz_lz_model::hash(word_at(j.data, p), other_bank, other_row, other_tag);
        if (other_bank == bank && other_row == row) shared = 1;
      end
      if (!shared) break;
    end

    // Work out the copy's bound and its compare against position 0
    stop = LinkCopyGroup * Lanes + ((LinkCopyGroup == last_group) ? Lanes : 2 * Lanes);
    if (stop > LinkJobBytes) stop = LinkJobBytes;
    bound       = stop - start;
    compare_len = 0;
    while (compare_len < bound && j.data[compare_len] == j.data[start+compare_len]) compare_len++;
    return j;
  endfunction

  // Arm a link injection on group 0 of one job and count the events the job gives
  task automatic run_link_use(string name, int unsigned lane, int unsigned copy_len, bit dual,
                              bit used);
    lz_job       jobs[$];
    int unsigned bound;
    int unsigned compare_len;
    int unsigned hash_corr_before = hash_corr_seen;
    int unsigned hash_uncorr_before = hash_uncorr_seen;
    int unsigned win_corr_before = win_corr_seen;
    int unsigned win_uncorr_before = win_uncorr_seen;
    int unsigned corrected;
    int unsigned uncorrectable;

    jobs.push_back(link_use_job(name, lane, copy_len, bound, compare_len));
    if ((compare_len == bound) == used)
      fail($sformatf("%s: copy compares %0d of %0d bytes", name, compare_len, bound));

    // Pulse the request while the unit is idle, so the next group written is group 0 of the job
    @(posedge clk);
    link_inj <= '{single: !dual, dual: dual};
    @(posedge clk);
    link_inj <= '0;
    repeat (2) @(posedge clk);

    run_deep_list(name, jobs);
    corrected     = hash_corr_seen - hash_corr_before;
    uncorrectable = hash_uncorr_seen - hash_uncorr_before;
    $display("  %s: copy at %0d compares %0d of %0d bytes, link events %0d/%0d", name,
             LinkCopyGroup * Lanes + lane, compare_len, bound, corrected, uncorrectable);

    // Check the events against the use of the link
    if (corrected != ((used && !dual) ? 1 : 0))
      fail($sformatf("%s: %0d corrected hash events, link used %0b", name, corrected, used));
    if (uncorrectable != ((used && dual) ? 1 : 0))
      fail($sformatf("%s: %0d uncorrectable hash events, link used %0b", name, uncorrectable,
                     used));
    if (win_corr_seen != win_corr_before || win_uncorr_seen != win_uncorr_before)
      fail($sformatf("%s: window ECC events without a window injection", name));
  endtask

  task automatic run_deep_cases();
    lz_job jobs[$];
    lz_job j;

    cycle_limit = cycle + DeepMaxCycles;

    // Every effort, with and without dictionaries, back to back
    $display("Deep jobs at every effort");
    src_stall_pct = 20;
    out_stall_pct = 20;
    for (int unsigned effort = 1; effort <= EffortMax; effort++) begin
      j = deep_job($sformatf("deep%0d_text", effort), effort, 6000);
      fill_text(j.data, 0, j.data.size());
      fill_random(j.data, 2000, 2100);
      jobs.push_back(j);
      j = deep_job($sformatf("deep%0d_pattern", effort), effort, 3000);
      fill_pattern(j.data, 64);
      jobs.push_back(j);
      j = deep_job($sformatf("deep%0d_zeros", effort), effort, 3000);
      foreach (j.data[i]) j.data[i] = 8'h00;
      jobs.push_back(j);
      foreach (DeepDictSizes[k]) begin
        j = dict_job($sformatf("deep%0d_dict%0d", effort, DeepDictSizes[k]), DeepDictSizes[k],
                     1200 + 100 * k);
        j.effort = effort;
        jobs.push_back(j);
      end
      j = dict_job($sformatf("deep%0d_dict100_empty", effort), 100, 0);
      j.effort = effort;
      jobs.push_back(j);
      j = deep_job($sformatf("deep%0d_short", effort), effort, 3 + effort);
      fill_text(j.data, 0, j.data.size());
      jobs.push_back(j);
    end
    run_deep_list("every effort", jobs);
    jobs.delete();

    // Deep and fast jobs alternating, some behind dictionaries
    $display("Deep and fast jobs alternating");
    for (int k = 0; k < 16; k++) begin
      if (k % 3 == 2) j = dict_job($sformatf("alt%0d_dict", k), 1 + $urandom_range(3000),
                                   $urandom_range(1500));
      else j = new_job($sformatf("alt%0d", k), $urandom_range(1500));
      if (k % 3 != 2) fill_text(j.data, 0, j.data.size());
      j.effort = (k % 2 == 0) ? 0 : 1 + (k / 2) % EffortMax;
      jobs.push_back(j);
    end
    run_deep_list("alternating", jobs);
    jobs.delete();

    // Repeats near the deep limit of 16,368 bytes
    $display("Deep window edge");
    src_stall_pct = 5;
    out_stall_pct = 5;
    for (int unsigned effort = 1; effort <= EffortMax; effort++) begin
      int unsigned distance = DeepReach[effort-1];
      j = far_repeat_job($sformatf("deep%0d_repeat%0d", effort, distance), distance);
      j.effort = effort;
      j.probe_distance = distance;
      jobs.push_back(j);
      distance = DeepDictReach[effort-1];
      j = dict_repeat_job($sformatf("deep%0d_dict_repeat%0d", effort, distance), WindowBytes,
                          distance, 3000);
      j.effort = effort;
      j.probe_distance = distance;
      jobs.push_back(j);
    end
    run_deep_list("window edge", jobs);
    foreach (jobs[k]) begin
      $display("  %s: %0d matches at distance %0d", jobs[k].name, jobs[k].probe_matches,
               jobs[k].probe_distance);
      if (jobs[k].probe_distance <= DeepMaxDist && jobs[k].probe_matches == 0)
        fail($sformatf("%s: no match %0d bytes back", jobs[k].name, jobs[k].probe_distance));
      if (jobs[k].probe_distance > DeepMaxDist && jobs[k].probe_matches != 0)
        fail($sformatf("%s: matches %0d bytes back", jobs[k].name, jobs[k].probe_distance));
    end
    jobs.delete();

    // Matches that end on group boundaries, and groups that share rows and banks
    $display("Deep group boundaries and shared rows");
    src_stall_pct = 20;
    out_stall_pct = 20;
    for (int unsigned effort = 1; effort <= EffortMax; effort++) begin
      jobs.push_back(group_end_job($sformatf("deep%0d_group_ends", effort), effort, 6000));
      jobs.push_back(shared_row_job($sformatf("deep%0d_shared_rows", effort), effort, 4000));
    end
    run_deep_list("group ends and shared rows", jobs);
    jobs.delete();
    $display("  %0d deep matches end on a group boundary", deep_group_end_matches);
    if (deep_group_end_matches == 0) fail("no deep match ends on a group boundary");

    // A job over 64 KiB with repeats across the 65,536 boundary
    $display("Deep job over 64 KiB");
    src_stall_pct = 5;
    out_stall_pct = 5;
    j = deep_job("deep1_repeat64k", 1, 65536 + 9000);
    fill_random(j.data, 0, j.data.size());
    for (int unsigned i = 65536; i < j.data.size(); i++)
      if ((i / 500) % 3 != 2) j.data[i] = j.data[i-((i / 1500) % 2 == 0 ? 65536 : 16000)];
    jobs.push_back(j);
    run_deep_list("over 64 KiB", jobs);
    jobs.delete();

    // ECC in links and window words
    $display("Deep ECC injection");
    src_stall_pct = 10;
    out_stall_pct = 10;
    begin
      int unsigned hash_corr_before = hash_corr_seen;
      int unsigned hash_uncorr_before = hash_uncorr_seen;
      int unsigned win_corr_before = win_corr_seen;
      int unsigned win_uncorr_before = win_uncorr_seen;
      int unsigned stage;

      j = deep_job("deep_link_sbe", 4, 4000);
      fill_text(j.data, 0, j.data.size());
      j.link_inj  = 1;
      j.inj_group = 100;
      j.inj_beats = 8;
      jobs.push_back(j);
      run_deep_list("link single-bit errors", jobs);
      jobs.delete();
      if (hash_corr_seen == hash_corr_before) fail("no corrected link event");

      stage = hash_uncorr_seen;
      j = deep_job("deep_link_dbe", 4, 4000);
      fill_text(j.data, 0, j.data.size());
      j.link_inj  = 1;
      j.inj_dual  = 1;
      j.inj_group = 100;
      j.inj_beats = 8;
      jobs.push_back(j);
      run_deep_list("link double-bit errors", jobs);
      jobs.delete();
      if (hash_uncorr_seen == stage) fail("no uncorrectable link event");

      j = deep_job("deep_win_sbe", 3, 4000);
      fill_text(j.data, 0, j.data.size());
      j.win_inj   = 1;
      j.inj_group = 100;
      j.inj_beats = 8;
      jobs.push_back(j);
      run_deep_list("window single-bit errors", jobs);
      jobs.delete();
      if (win_corr_seen == win_corr_before) fail("no corrected window event in a deep job");

      stage = win_uncorr_seen;
      jobs.push_back(short_copy_job("deep_win_dbe_walk", 2, 100, 4000));
      begin
        abz_lz_tok_t toks[$];
        int unsigned ends[$];
        model.run(jobs[0].data, toks, ends, jobs[0].dict, jobs[0].effort);
        if (model.continuation_groups != 0)
          fail($sformatf("deep_win_dbe_walk: %0d continuation reads in the model",
                         model.continuation_groups));
      end
      jobs[0].win_inj   = 1;
      jobs[0].inj_dual  = 1;
      jobs[0].walk_only = 1;
      jobs[0].inj_group = 100;
      jobs[0].inj_beats = 8;
      run_deep_list("window double-bit errors in walks", jobs);
      jobs.delete();
      if (win_uncorr_seen == stage) fail("no uncorrectable window event in a walk");

      j = deep_job("deep_win_dbe_cont", 1, 4000);
      foreach (j.data[i]) j.data[i] = 8'h5a;
      j.win_inj   = 1;
      j.inj_dual  = 1;
      j.inj_group = 200;
      j.inj_beats = 4;
      jobs.push_back(j);
      j = deep_job("deep_after_ecc", 2, 3000);
      fill_text(j.data, 0, j.data.size());
      jobs.push_back(j);
      run_deep_list("window double-bit error in a continuation", jobs);
      jobs.delete();
      $display("  ECC events in deep jobs: window %0d/%0d, hash %0d/%0d (corrected/uncorrectable)",
               win_corr_seen - win_corr_before, win_uncorr_seen - win_uncorr_before,
               hash_corr_seen - hash_corr_before, hash_uncorr_seen - hash_uncorr_before);
    end

    // Link of group 0 lane 0 flipped, read by one walk only
    $display("Deep link use");
    src_stall_pct = 10;
    out_stall_pct = 10;
    run_link_use("link_bound_sbe", 0, 16, 0, 0);
    run_link_use("link_bound_lane5_sbe", 5, 11, 0, 0);
    run_link_use("link_bound_dbe", 0, 16, 1, 0);
    run_link_use("link_bound_lane5_dbe", 5, 11, 1, 0);
    run_link_use("link_short_sbe", 0, 10, 0, 1);
    run_link_use("link_short_dbe", 0, 10, 1, 1);
  endtask
