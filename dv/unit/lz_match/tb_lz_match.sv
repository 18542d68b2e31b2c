// Match finder unit testbench

module tb_lz_match;

  import abz_pkg::*;
  import abz_model_pkg::*;

  localparam int unsigned MaxCycles = 800_000;

  // One job as driven and as expected
  class lz_job;
    string        name;
    byte unsigned data         [];
    byte unsigned dict         [];
    bit           dict_zero_last;
    bit           dict_err;
    bit           inj_in_dict;
    int unsigned  dict_matches;
    int unsigned  dict_edge_matches;
    tag_t         tag;
    bit           zero_last;
    bit           src_err;
    int unsigned  err_beat;
    bit           hash_inj;
    bit           win_inj;
    bit           link_inj;
    bit           inj_dual;
    int unsigned  inj_group;
    int unsigned  inj_beats;
    bit           walk_only;
    int unsigned  effort;
    int unsigned  probe_distance;
    int unsigned  probe_matches;
    bit           check_model;
    int unsigned  far_matches;
    int unsigned  edge_matches;
    lz_group_t    expect_groups[$ ];
    abz_lz_tok_t  toks         [$ ];
    int unsigned  block_ends   [$ ];
    bit           save;
    addr_t        ctx_addr;
    bit           save_ecc;
    int unsigned  save_len;
    byte unsigned save_bytes   [];
    bit           save_seen;
    lz_job        behind;
  endclass

  logic      clk;
  logic      rst_n;
  logic      job_valid;
  logic      job_ready;
  cjob_t     job;
  logic      src_valid;
  logic      src_ready;
  beat_t     src;
  logic      grp_valid;
  logic      grp_ready;
  lz_group_t grp;
  ecc_inj_t  win_inj;
  ecc_inj_t  hash_inj;
  ecc_inj_t  link_inj;
  ecc_evt_t  win_evt;
  ecc_evt_t  hash_evt;
  logic      dict_sum_valid;
  logic      dict_sum_used;
  logic      dict_sum_fail;
  logic [31:0] dict_sum;
  logic      ctx_req_valid;
  logic      ctx_req_ready;
  ctx_req_t  ctx_req;
  logic      ctx_valid;
  logic      ctx_ready;
  beat_t     ctx;
  logic      save_valid;
  logic      save_ready;
  abz_lz_match_pkg::save_res_t save_res;

  abz_lz_match dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .job_valid_i   (job_valid),
      .job_ready_o   (job_ready),
      .job_i         (job),
      .src_valid_i   (src_valid),
      .src_ready_o   (src_ready),
      .src_i         (src),
      .grp_valid_o   (grp_valid),
      .grp_ready_i   (grp_ready),
      .grp_o         (grp),
      .dict_sum_valid_o(dict_sum_valid),
      .dict_sum_used_o(dict_sum_used),
      .dict_sum_fail_o(dict_sum_fail),
      .dict_sum_o    (dict_sum),
      .ctx_req_valid_o(ctx_req_valid),
      .ctx_req_ready_i(ctx_req_ready),
      .ctx_req_o     (ctx_req),
      .ctx_valid_o   (ctx_valid),
      .ctx_ready_i   (ctx_ready),
      .ctx_o         (ctx),
      .save_valid_o  (save_valid),
      .save_ready_i  (save_ready),
      .save_o        (save_res),
      .win_ecc_inj_i (win_inj),
      .hash_ecc_inj_i(hash_inj),
      .link_ecc_inj_i(link_inj),
      .win_ecc_evt_o (win_evt),
      .hash_ecc_evt_o(hash_evt)
  );

  // A second instance with a low match threshold, to test that block cut at a small size
  localparam int unsigned SmallCut = 60;

  logic      cut_job_valid;
  logic      cut_job_ready;
  cjob_t     cut_job;
  logic      cut_src_valid;
  logic      cut_src_ready;
  beat_t     cut_src;
  logic      cut_grp_valid;
  lz_group_t cut_grp;
  ecc_evt_t  cut_win_evt;
  ecc_evt_t  cut_hash_evt;
  lz_group_t cut_groups    [$];

  abz_lz_match #(
      .CutMatches(SmallCut)
  ) dut_cut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .job_valid_i   (cut_job_valid),
      .job_ready_o   (cut_job_ready),
      .job_i         (cut_job),
      .src_valid_i   (cut_src_valid),
      .src_ready_o   (cut_src_ready),
      .src_i         (cut_src),
      .grp_valid_o   (cut_grp_valid),
      .grp_ready_i   (1'b1),
      .grp_o         (cut_grp),
      .dict_sum_valid_o(),
      .dict_sum_used_o(),
      .dict_sum_fail_o(),
      .dict_sum_o    (),
      .ctx_req_valid_o(),
      .ctx_req_ready_i(1'b1),
      .ctx_req_o     (),
      .ctx_valid_o   (),
      .ctx_ready_i   (1'b1),
      .ctx_o         (),
      .save_valid_o  (),
      .save_ready_i  (1'b1),
      .save_o        (),
      .win_ecc_inj_i ('0),
      .hash_ecc_inj_i('0),
      .link_ecc_inj_i('0),
      .win_ecc_evt_o (cut_win_evt),
      .hash_ecc_evt_o(cut_hash_evt)
  );

  always @(posedge clk) begin
    if (rst_n && cut_grp_valid) cut_groups.push_back(cut_grp);
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  abz_lz_model model;
  lz_job       pending             [ $];
  lz_job       sent                [ $];
  lz_job       sent_dict           [ $];
  int unsigned errors;
  longint      cycle;
  int unsigned src_stall_pct;
  int unsigned out_stall_pct;
  int unsigned jobs_done;
  int unsigned groups_out;
  int unsigned win_uncorr_seen;
  int unsigned win_corr_seen;
  int unsigned hash_uncorr_seen;
  int unsigned hash_corr_seen;
  bit          window_offset_seen  [32];
  bit          short_dist_seen     [ 9];
  int unsigned max_len_matches;
  int unsigned crossing_matches;
  int unsigned block_edge_matches;
  int unsigned lost_lanes;
  int unsigned shared_lanes;
  int unsigned cont_reads;
  int unsigned lane7_starts;
  int unsigned model_mismatch_jobs;
  int unsigned deep_group_end_matches;

  // Fail with a message, keeping count
  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Stop a hung run. The deep cases move the limit on when they start.
  longint cycle_limit = MaxCycles;

  initial begin
    cycle = 0;
    wait (cycle >= cycle_limit);
    $display("ERROR: watchdog expired after %0d cycles", cycle);
    $display("TEST FAILED");
    $finish;
  end

  // Fill helpers
  function automatic void fill_random(ref byte unsigned data[], input int unsigned from,
                                      input int unsigned to);
    for (int unsigned i = from; i < to; i++) data[i] = 8'($urandom);
  endfunction

  function automatic void fill_text(ref byte unsigned data[], input int unsigned from,
                                    input int unsigned to);
    string words[16] = '{
        "the ",
        "match ",
        "finder ",
        "window ",
        "hash ",
        "bank ",
        "row ",
        "lazy ",
        "deflate ",
        "block ",
        "of ",
        "and ",
        "a ",
        "token ",
        "group ",
        "\n"
    };
    int unsigned i = from;
    while (i < to) begin
      string w;
      w = words[$urandom_range(15)];
      for (int k = 0; k < w.len() && i < to; k++) data[i++] = w[k];
    end
  endfunction

  // Repeat a random pattern, so every row and window word is read again a few groups later
  function automatic void fill_pattern(ref byte unsigned data[], input int unsigned period);
    fill_random(data, 0, period);
    for (int unsigned i = period; i < data.size(); i++) data[i] = data[i-period];
  endfunction

  function automatic lz_job new_job(string name, int unsigned len);
    lz_job j = new();
    j.name        = name;
    j.data        = new[len];
    j.tag         = tag_t'($urandom);
    j.check_model = 1;
    return j;
  endfunction

  // Work out the expected groups from the reference model
  function automatic void predict(lz_job j);
    string problems[$];
    model.run(j.data, j.toks, j.block_ends, j.dict, j.effort);
    abz_lz_model::check_tokens(j.data, j.toks, j.block_ends, problems, j.dict);
    foreach (problems[k])
    fail($sformatf("%s: model output breaks a limit: %s", j.name, problems[k]));
    abz_lz_model::to_groups(j.data, j.toks, j.block_ends, j.tag, j.expect_groups);
  endfunction

  // Dictionary sums expected from the match finder, one per job in job order
  typedef struct {
    string       name;
    bit          used;
    bit          fail;
    bit          check;
    int unsigned adler;
  } dict_sum_t;

  dict_sum_t   sums_expected[$];
  int unsigned sums_seen;

  always @(posedge clk) begin
    if (rst_n && dict_sum_valid) begin
      sums_seen++;
      if (sums_expected.size() == 0) begin
        fail("dictionary sum with no job outstanding");
      end else begin
        dict_sum_t e;
        e = sums_expected.pop_front();
        if (dict_sum_used != e.used)
          fail($sformatf("%s: dictionary sum used %0b, expected %0b", e.name, dict_sum_used, e.used));
        else if (dict_sum_fail != e.fail)
          fail($sformatf("%s: dictionary sum fail %0b, expected %0b", e.name, dict_sum_fail, e.fail));
        else if (e.check && dict_sum != e.adler)
          fail($sformatf("%s: dictionary Adler-32 %08h, expected %08h", e.name, dict_sum, e.adler));
      end
    end
  end

  // History a save job leaves, from its own bytes: the last min(16,376 + k, H + n) bytes of its
  // dictionary and data, where k is the byte count of the job's last group. A job that fails at
  // the match finder saves nothing.
  function automatic void expect_save(lz_job j);
    int unsigned n;
    int unsigned k;
    int unsigned whole;
    int unsigned first;
    n     = j.data.size();
    k     = (n == 0) ? 0 : ((n % Lanes == 0) ? Lanes : n % Lanes);
    whole = j.dict.size() + n;
    j.save_len = (whole < WindowBytes - Lanes + k) ? whole : WindowBytes - Lanes + k;
    if (j.src_err || j.dict_err || (j.win_inj && j.inj_dual && !j.inj_in_dict && !j.walk_only))
      j.save_len = 0;
    j.save_bytes = new[j.save_len];
    first        = whole - j.save_len;
    for (int unsigned i = 0; i < j.save_len; i++) begin
      int unsigned p;
      p = first + i;
      j.save_bytes[i] = (p < j.dict.size()) ? j.dict[p] : j.data[p-j.dict.size()];
    end
    save_reqs.push_back(j);
    save_results.push_back(j);
  endfunction

  // Check every save request, its bytes and its result, in job order
  lz_job        save_reqs     [$];
  lz_job        save_results  [$];
  lz_job        save_cur;
  byte unsigned save_got      [$];
  int unsigned  ctx_stall_pct;
  int unsigned  saves_done;
  int unsigned  save_offsets  [int unsigned];

  always @(posedge clk) begin
    // Draw no random number while the port runs free, so earlier sections keep their stalls
    ctx_req_ready <= (ctx_stall_pct == 0) || ($urandom_range(99) >= ctx_stall_pct);
    ctx_ready     <= (ctx_stall_pct == 0) || ($urandom_range(99) >= ctx_stall_pct);
    save_ready    <= (ctx_stall_pct == 0) || ($urandom_range(99) >= ctx_stall_pct);
  end

  always @(posedge clk) begin
    if (rst_n && ctx_req_valid && ctx_req_ready) begin
      if (save_cur != null) fail("save request before the last beat of the one before");
      if (save_reqs.size() == 0) begin
        fail("save request with no save job outstanding");
      end else begin
        save_cur = save_reqs.pop_front();
        save_got.delete();
        if (ctx_req.tag != save_cur.tag || ctx_req.addr != save_cur.ctx_addr
            || int'(ctx_req.len) != save_cur.save_len)
          fail($sformatf("%s: save request tag %0h addr %0h len %0d, expected %0h %0h %0d",
                         save_cur.name, ctx_req.tag, ctx_req.addr, ctx_req.len, save_cur.tag,
                         save_cur.ctx_addr, save_cur.save_len));
        save_offsets[(dut.u_save.off_q)] = 1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && ctx_valid && ctx_ready) begin
      if (save_cur == null) begin
        fail("save beat with no request");
      end else begin
        for (int unsigned b = 0; b < ctx.nbytes; b++) save_got.push_back(ctx.data[8*b+:8]);
        if (!ctx.last && ctx.nbytes != BeatCntW'(BeatBytes))
          fail($sformatf("%s: save beat of %0d bytes before the last", save_cur.name, ctx.nbytes));
        if (ctx.err != ErrNone) fail($sformatf("%s: save beat with an error", save_cur.name));
        if (ctx.last) begin
          if (save_got.size() != save_cur.save_len) begin
            fail($sformatf("%s: %0d history bytes saved, expected %0d", save_cur.name,
                           save_got.size(), save_cur.save_len));
          end else if (!save_cur.save_ecc) begin
            int unsigned wrong;
            wrong = 0;
            foreach (save_got[i]) begin
              if (save_got[i] != save_cur.save_bytes[i]) begin
                if (wrong == 0)
                  fail($sformatf("%s: history byte %0d of %0d is %02h, expected %02h",
                                 save_cur.name, i, save_cur.save_len, save_got[i],
                                 save_cur.save_bytes[i]));
                if (wrong < 12) $display("   byte %0d: %02h, expected %02h", i, save_got[i], save_cur.save_bytes[i]);
                wrong++;
              end
            end
            if (wrong != 0) $display("   %0d bytes differ, offset %0d", wrong, dut.u_save.off_q);
          end
          save_cur.save_seen = 1;
          save_cur = null;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && save_valid && save_ready) begin
      if (save_results.size() == 0) begin
        fail("save result with no save job outstanding");
      end else begin
        lz_job j;
        j = save_results.pop_front();
        saves_done++;
        if (!j.save_seen) fail($sformatf("%s: save result before its last beat", j.name));
        if (int'(save_res.hist_len) != j.save_len)
          fail($sformatf("%s: saved length %0d, expected %0d", j.name, save_res.hist_len,
                         j.save_len));
        if (save_res.ecc_err != j.save_ecc)
          fail($sformatf("%s: save ECC error %0b, expected %0b", j.name, save_res.ecc_err,
                         j.save_ecc));
        if (!j.save_ecc && save_res.hist_adler32 != abz_checksum::adler32(j.save_bytes))
          fail($sformatf("%s: history Adler-32 %08h, expected %08h", j.name,
                         save_res.hist_adler32, abz_checksum::adler32(j.save_bytes)));
      end
    end
  end

  // Arm a window injection for the next group written
  task automatic inject_window(bit dual);
    win_inj <= '{single: !dual, dual: dual};
    @(posedge clk);
    win_inj <= '0;
  endtask

  // Send one stream of beats, with an error on the last beat or on beat err_beat
  task automatic send_stream(lz_job j, input byte unsigned bytes[], input bit zero_last,
                             input bit err_at_end, input bit src_err, input int unsigned err_beat,
                             input err_e err_code, input bit inject);
    int unsigned n = bytes.size();
    int unsigned nbeats = (n + BeatBytes - 1) / BeatBytes;
    int unsigned beats_out;
    bit          extra_empty;
    extra_empty = (n == 0) || (zero_last && (n % BeatBytes == 0));
    beats_out   = nbeats + (extra_empty ? 1 : 0);
    if (src_err) beats_out = err_beat + 1;
    for (int unsigned b = 0; b < beats_out; b++) begin
      beat_t beat;
      beat = '0;
      while ($urandom_range(
          99
      ) < src_stall_pct) begin
        src_valid <= 1'b0;
        @(posedge clk);
      end
      if (src_err && b == err_beat) begin
        beat.err  = err_code;
        beat.last = 1'b1;
      end else begin
        for (int unsigned k = 0; k < BeatBytes && b * BeatBytes + k < n; k++) begin
          beat.data[8*k+:8] = bytes[b*BeatBytes+k];
          beat.nbytes++;
        end
        beat.last = (b == beats_out - 1);
        if (err_at_end && beat.last) beat.err = err_code;
      end
      src_valid <= 1'b1;
      src       <= beat;
      @(posedge clk);
      while (!src_ready) @(posedge clk);
      // Hold a deep job's injection from its beat on for inj_beats beats
      if (inject && j.inj_beats != 0) begin
        bit     armed = (b >= j.inj_group / 4) && (b < j.inj_group / 4 + j.inj_beats);
        ecc_inj_t request = '{single: !j.inj_dual, dual: j.inj_dual};
        hash_inj <= (armed && j.hash_inj) ? request : '0;
        win_inj  <= (armed && j.win_inj) ? request : '0;
        link_inj <= (armed && j.link_inj) ? request : '0;
      end

      // Pulse an injection for one cycle once its beat is in
      if (inject && (j.hash_inj || j.win_inj) && j.inj_beats == 0 && (b == j.inj_group / 4)) begin
        src_valid <= 1'b0;
        if (j.hash_inj) hash_inj <= '{single: !j.inj_dual, dual: j.inj_dual};
        if (j.win_inj) win_inj <= '{single: !j.inj_dual, dual: j.inj_dual};
        @(posedge clk);
        hash_inj <= '0;
        win_inj  <= '0;
      end
    end
    src_valid <= 1'b0;
  endtask

  // Drive jobs and their beats, the dictionary ahead of the source
  lz_job last_driven;

  task automatic drive_job(lz_job j);
    if (j.check_model) predict(j);
    if (last_driven != null && last_driven.save) j.behind = last_driven;
    last_driven = j;
    sent.push_back(j);
    sums_expected.push_back('{
        name: j.name,
        used: j.dict.size() != 0,
        fail: j.dict_err,
        check: j.dict.size() != 0 && !j.dict_err,
        adler: abz_checksum::adler32(j.dict)
    });
    job_valid     <= 1'b1;
    job.tag       <= j.tag;
    job.framing   <= FrameRaw;
    job.verify    <= 1'b0;
    job.src_len   <= LenW'(j.data.size());
    job.dict.addr <= '0;
    job.dict.len  <= DictLenW'(j.dict.size());
    job.effort    <= effort_t'(j.effort);
    job.stream    <= '0;
    if (j.save) begin
      job.stream.more     <= 1'b1;
      job.stream.save     <= 1'b1;
      job.stream.ctx_addr <= j.ctx_addr;
      expect_save(j);
    end
    @(posedge clk);
    while (!job_ready) @(posedge clk);
    job_valid <= 1'b0;

    if (j.dict.size() != 0) begin
      send_stream(j, j.dict, j.dict_zero_last, j.dict_err, 0, 0, ErrDictRead, j.inj_in_dict);
    end
    send_stream(j, j.data, j.zero_last, 0, j.src_err, j.err_beat, ErrSrcRead, !j.inj_in_dict);
    hash_inj <= '0;
    win_inj  <= '0;
    link_inj <= '0;
  endtask

  task automatic drive_all();
    while (pending.size() != 0) drive_job(pending.pop_front());
  endtask

  // Random ready on the output
  always @(posedge clk) begin
    grp_ready <= ($urandom_range(99) >= out_stall_pct);
  end

  // Count events
  always @(posedge clk) begin
    if (rst_n) begin
      if (win_evt.uncorrectable) win_uncorr_seen++;
      if (win_evt.corrected) win_corr_seen++;
      if (hash_evt.uncorrectable) hash_uncorr_seen++;
      if (hash_evt.corrected) hash_corr_seen++;
    end
  end

  // Sample coverage from inside the pipeline
  always @(posedge clk) begin
    if (rst_n && dut.adv) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (dut.u_window.rd_d[lane].valid) begin
          window_offset_seen[dut.u_window.rd_d[lane].addr[4:0]] = 1;
        end
        if (dut.u_hash.hash_q[lane].eligible && !dut.u_hash.served[lane]) lost_lanes++;
        for (int lower = 0; lower < lane; lower++) begin
          if (dut.u_hash.served[lane] && dut.u_hash.served[lower]
              && dut.u_hash.hash_q[lower].bank == dut.u_hash.hash_q[lane].bank) begin
            shared_lanes++;
            break;
          end
        end
      end
      if (dut.cont_req.valid) cont_reads++;
    end
  end

  // Trace the candidate lengths of every group when asked, for debugging against the rules
  int trace_fd = 0;
  initial begin
    string path;
    if ($value$plusargs("lz_trace=%s", path)) trace_fd = $fopen(path, "w");
  end

  always @(posedge clk) begin
    if (trace_fd != 0 && rst_n && dut.adv && dut.ctl_q[7].valid) begin
      $fwrite(trace_fd, "G %0d %0d cont %0d L", dut.ctl_q[7].job, dut.ctl_q[7].gidx, dut.cont);
      for (int lane = 0; lane < Lanes; lane++) begin
        $fwrite(trace_fd, " %0d/%0d", dut.lens[lane].len, dut.lens[lane].distance);
      end
      $fwrite(trace_fd, " at %0d\n", cycle);
    end
  end

  // Write a job's bytes to a file so it can be replayed outside the simulator
  function automatic void dump_job(lz_job j);
    int fd;
    if (trace_fd == 0) return;
    fd = $fopen($sformatf("%s.bin", j.name), "wb");
    foreach (j.data[i]) $fwrite(fd, "%c", j.data[i]);
    $fclose(fd);
  endfunction

  // Check every group against the input, the limits and the model
  lz_job        cur;
  int unsigned  pos;
  int unsigned  covered;
  int unsigned  block_start;
  int unsigned  block_matches;
  int unsigned  grp_index;
  byte unsigned rebuilt       [$];

  always @(posedge clk) begin
    if (rst_n && grp_valid && grp_ready) begin
      groups_out++;
      if (cur == null) begin
        if (sent.size() == 0) begin
          fail("group with no job outstanding");
        end else begin
          cur           = sent.pop_front();
          pos           = 0;
          covered       = 0;
          block_start   = 0;
          block_matches = 0;
          grp_index     = 0;
          rebuilt.delete();
          foreach (cur.dict[k]) rebuilt.push_back(cur.dict[k]);
        end
      end
      if (cur != null) check_group(grp);
    end
  end

  function automatic void check_group(lz_group_t g);
    bit exp_err = cur.src_err || cur.dict_err
        || (cur.win_inj && cur.inj_dual && !cur.inj_in_dict && !cur.walk_only);
    bit exact = !cur.hash_inj && !(cur.link_inj && cur.inj_dual) && !cur.walk_only;
    int unsigned dict_len = cur.dict.size();
    int unsigned max_distance = (cur.effort != 0) ? DeepMaxDist : WindowBytes;
    if (grp_index == 0 && cur.behind != null && !cur.behind.save_seen)
      fail($sformatf("%s: started before the save of %s was read", cur.name, cur.behind.name));
    if (g.tag != cur.tag) fail($sformatf("%s: tag %0h, expected %0h", cur.name, g.tag, cur.tag));
    if (g.err != ErrNone) begin
      if (!exp_err) fail($sformatf("%s: unexpected error %s", cur.name, g.err.name()));
      if (cur.dict_err && (g.err != ErrDictRead || pos != 0 || grp_index != 0))
        fail($sformatf("%s: error %s after %0d bytes", cur.name, g.err.name(), pos));
      else if (cur.src_err && !cur.dict_err && g.err != ErrSrcRead)
        fail($sformatf("%s: error %s", cur.name, g.err.name()));
      if (cur.win_inj && g.err != ErrEccUncorr)
        fail($sformatf("%s: error %s", cur.name, g.err.name()));
      if (g.nbytes != 0 || !g.job_last || !g.block_last || g.lit_mask != 0 || g.starts[0].valid)
        fail($sformatf("%s: malformed error group", cur.name));
      $display("  %s: ended with %s after %0d bytes", cur.name, g.err.name(), pos);
      finish_job(1);
      return;
    end

    // Compare with the model while the job is predictable
    if (cur.check_model && exact && !exp_err) begin
      if (grp_index >= cur.expect_groups.size()) begin
        fail($sformatf("%s: more groups than the model", cur.name));
      end else if (g != cur.expect_groups[grp_index]) begin
        lz_group_t e = cur.expect_groups[grp_index];
        if (model_mismatch_jobs < 4 || grp_index == 0) begin
          fail($sformatf(
               "%s: group %0d differs from the model\n   got lit %b starts %0d:%0d/%0d %0d:%0d/%0d %0d:%0d/%0d bl %0b jl %0b\n   exp lit %b starts %0d:%0d/%0d %0d:%0d/%0d %0d:%0d/%0d bl %0b jl %0b",
               cur.name,
               grp_index,
               g.lit_mask,
               g.starts[0].lane,
               g.starts[0].len,
               g.starts[0].distance,
               g.starts[1].lane,
               g.starts[1].len,
               g.starts[1].distance,
               g.starts[2].lane,
               g.starts[2].len,
               g.starts[2].distance,
               g.block_last,
               g.job_last,
               e.lit_mask,
               e.starts[0].lane,
               e.starts[0].len,
               e.starts[0].distance,
               e.starts[1].lane,
               e.starts[1].len,
               e.starts[1].distance,
               e.starts[2].lane,
               e.starts[2].len,
               e.starts[2].distance,
               e.block_last,
               e.job_last
               ));
        end
        cur.check_model = 0;
        model_mismatch_jobs++;
        dump_job(cur);
      end
    end

    // Check the bytes and rebuild the input from the tokens
    if (pos + g.nbytes > cur.data.size()) begin
      fail($sformatf("%s: group runs past the job end", cur.name));
    end
    for (int unsigned i = 0; i < Lanes; i++) begin
      int unsigned p;
      bit          is_start;
      lz_match_t   m;
      p        = pos + i;
      is_start = 0;
      m        = '0;
      for (int s = 0; s < MaxMatchStarts; s++) begin
        if (g.starts[s].valid && g.starts[s].lane == LaneW'(i)) begin
          if (is_start) fail($sformatf("%s: two starts at %0d", cur.name, p));
          is_start = 1;
          m        = g.starts[s];
        end
      end
      if (i >= g.nbytes) begin
        if (g.lit_mask[i] || is_start) fail($sformatf("%s: token past the group bytes", cur.name));
        continue;
      end
      if (g.bytes[8*i+:8] != cur.data[p]) fail($sformatf("%s: byte %0d differs", cur.name, p));
      if (p < covered) begin
        if (g.lit_mask[i] || is_start)
          fail($sformatf("%s: token at %0d inside a match", cur.name, p));
        continue;
      end
      if (g.lit_mask[i] && is_start) fail($sformatf("%s: literal and start at %0d", cur.name, p));
      if (g.lit_mask[i]) begin
        rebuilt.push_back(g.bytes[8*i+:8]);
        covered = p + 1;
      end else if (is_start) begin
        if (m.len < MinMatch || m.len > MaxMatch || m.distance == 0 || m.distance > max_distance
            || m.distance > p + dict_len) begin
          fail(
              $sformatf(
              "%s: match at %0d len %0d distance %0d breaks a limit", cur.name, p, m.len, m.distance
              ));
          continue;
        end
        for (int unsigned k = 0; k < m.len; k++) begin
          byte unsigned copied;
          int unsigned  from;
          from   = dict_len + p + k - 32'(m.distance);
          copied = rebuilt[from];
          rebuilt.push_back(copied);
          if (p + k >= cur.data.size() || copied != cur.data[p+k]) begin
            fail($sformatf(
                 "%s: match at %0d len %0d distance %0d is not real at byte %0d",
                 cur.name,
                 p,
                 m.len,
                 m.distance,
                 k
                 ));
            break;
          end
        end
        covered = p + m.len;
        block_matches++;
        if (m.distance > WindowBytes - Lanes) cur.far_matches++;
        if (m.distance == WindowBytes) cur.edge_matches++;
        if (m.distance == cur.probe_distance) cur.probe_matches++;
        if (cur.effort != 0 && (p + m.len) % Lanes == 0) deep_group_end_matches++;
        if (m.distance > p) cur.dict_matches++;
        if (m.distance > p && m.distance == WindowBytes) cur.dict_edge_matches++;
        if (m.distance <= 8) short_dist_seen[m.distance] = 1;
        if (m.len == MaxMatch) max_len_matches++;
        if (i + m.len > Lanes) crossing_matches++;
        if (i == Lanes - 1) lane7_starts++;
      end else begin
        fail($sformatf("%s: position %0d has no token", cur.name, p));
        covered = p + 1;
        rebuilt.push_back(cur.data[p]);
      end
    end
    pos += g.nbytes;
    grp_index++;

    if (g.block_last) begin
      if (covered > pos) fail($sformatf("%s: match runs past the block end %0d", cur.name, pos));
      if (covered == pos && pos != block_start) block_edge_matches++;
      if (pos - block_start > BlockMaxBytes)
        fail($sformatf("%s: block of %0d bytes", cur.name, pos - block_start));
      if (block_matches > BlockMaxTokens)
        fail($sformatf("%s: block of %0d matches", cur.name, block_matches));
      block_start   = pos;
      block_matches = 0;
    end
    if (g.job_last) begin
      if (exp_err) fail($sformatf("%s: expected an error", cur.name));
      if (pos != cur.data.size())
        fail($sformatf("%s: %0d of %0d bytes", cur.name, pos, cur.data.size()));
      if (rebuilt.size() != dict_len + cur.data.size())
        fail($sformatf("%s: rebuilt %0d bytes", cur.name, rebuilt.size()));
      finish_job(0);
    end
  endfunction

  function automatic void finish_job(bit ended_by_error);
    if (!ended_by_error && cur.check_model && !cur.hash_inj && !cur.walk_only
        && !(cur.link_inj && cur.inj_dual) && grp_index != cur.expect_groups.size()) begin
      fail($sformatf("%s: %0d groups, model %0d", cur.name, grp_index, cur.expect_groups.size()));
    end
    jobs_done++;
    cur = null;
  endfunction

  // Run one job through the low-threshold instance and check where its blocks end
  task automatic run_cut_test(int unsigned len);
    byte unsigned data        [];
    byte unsigned rebuilt     [$ ];
    int unsigned  starts      [$ ];
    int unsigned  block_first;
    int unsigned  blocks;
    int unsigned  covered;
    data = new[len];
    fill_text(data, 0, len);
    cut_groups.delete();
    cut_job         = '0;
    cut_job.src_len = LenW'(len);
    cut_job_valid <= 1'b1;
    @(posedge clk);
    while (!cut_job_ready) @(posedge clk);
    cut_job_valid <= 1'b0;
    for (int unsigned b = 0; b * BeatBytes < len; b++) begin
      beat_t beat;
      beat = '0;
      for (int unsigned k = 0; k < BeatBytes && b * BeatBytes + k < len; k++) begin
        beat.data[8*k+:8] = data[b*BeatBytes+k];
        beat.nbytes++;
      end
      beat.last = ((b + 1) * BeatBytes >= len);
      cut_src_valid <= 1'b1;
      cut_src       <= beat;
      @(posedge clk);
      while (!cut_src_ready) @(posedge clk);
    end
    cut_src_valid <= 1'b0;
    while (cut_groups.size() == 0 || !cut_groups[$].job_last) @(posedge clk);

    block_first = 0;
    blocks      = 0;
    covered     = 0;
    foreach (cut_groups[g]) begin
      lz_group_t   grp;
      int unsigned earlier;
      bit          expect_cut;
      grp     = cut_groups[g];
      earlier = 0;
      foreach (starts[k]) if (g >= 2 && starts[k] < 8 * (g - 2)) earlier++;
      expect_cut = grp.job_last || (g - block_first == BlockMaxBytes / Lanes - 1)
                 || (earlier >= SmallCut);
      if (grp.block_last != expect_cut) begin
        fail($sformatf(
             "cut test: group %0d block_last %0b, rule gives %0b (%0d matches before)",
             g,
             grp.block_last,
             expect_cut,
             earlier
             ));
      end
      for (int unsigned i = 0; i < grp.nbytes; i++) begin
        int unsigned p;
        p = 8 * g + i;
        if (grp.lit_mask[i]) begin
          rebuilt.push_back(data[p]);
          covered = p + 1;
        end
        for (int s = 0; s < MaxMatchStarts; s++) begin
          if (grp.starts[s].valid && grp.starts[s].lane == LaneW'(i)) begin
            for (int unsigned k = 0; k < grp.starts[s].len; k++) begin
              byte unsigned copied;
              int unsigned  from;
              from   = p + k - 32'(grp.starts[s].distance);
              copied = rebuilt[from];
              rebuilt.push_back(copied);
            end
            starts.push_back(p);
            covered = p + grp.starts[s].len;
          end
        end
      end
      if (grp.block_last) begin
        if (covered > 8 * g + grp.nbytes) fail("cut test: match runs past a block end");
        blocks++;
        block_first = g + 1;
        starts.delete();
      end
    end
    if (rebuilt.size() != len)
      fail($sformatf("cut test: rebuilt %0d of %0d bytes", rebuilt.size(), len));
    foreach (rebuilt[i]) begin
      if (rebuilt[i] != data[i]) begin
        fail($sformatf("cut test: byte %0d differs", i));
        break;
      end
    end
    $display("  %0d bytes in %0d blocks with a cut at %0d matches", len, blocks, SmallCut);
    if (blocks < 3) fail("cut test: too few blocks");
  endtask

  // Copy short pieces from a fixed distance back, so matches at that distance start in every lane
  function automatic lz_job far_repeat_job(string name, int unsigned distance);
    lz_job       j;
    int unsigned at;
    j  = new_job(name, distance + 12000);
    fill_random(j.data, 0, j.data.size());
    at = distance;
    while (at < j.data.size()) begin
      int unsigned len;
      len = $urandom_range(40, 4);
      for (int unsigned k = 0; k < len && at + k < j.data.size(); k++) begin
        j.data[at+k] = j.data[at+k-distance];
      end
      at += len + $urandom_range(30, 1);
    end
    return j;
  endfunction

  // Give a job a dictionary and copy pieces of it into the data, from anywhere in the dictionary
  function automatic lz_job dict_job(string name, int unsigned dict_len, int unsigned len);
    lz_job       j;
    int unsigned at;
    j      = new_job(name, len);
    j.dict = new[dict_len];
    fill_text(j.dict, 0, dict_len);
    fill_random(j.dict, 0, dict_len / 3);
    fill_random(j.data, 0, len);
    at = 0;
    while (at < len) begin
      int unsigned piece;
      int unsigned from;
      piece = $urandom_range(30, 3);
      from  = $urandom_range(dict_len - 1);
      for (int unsigned k = 0; k < piece && at + k < len; k++) begin
        j.data[at+k] = (from + k < dict_len) ? j.dict[from+k] : j.data[at+k];
      end
      at += piece + $urandom_range(12);
    end
    return j;
  endfunction

  // Copy short pieces from a fixed distance back across the dictionary and the data
  function automatic lz_job dict_repeat_job(string name, int unsigned dict_len,
                                            int unsigned distance, int unsigned len);
    lz_job        j;
    byte unsigned whole[];
    int unsigned  at;
    j     = new_job(name, len);
    whole = new[dict_len + len];
    fill_random(whole, 0, whole.size());
    at = dict_len;
    while (at < whole.size()) begin
      int unsigned piece;
      piece = $urandom_range(40, 4);
      for (int unsigned k = 0; k < piece && at + k < whole.size(); k++) begin
        whole[at+k] = whole[at+k-distance];
      end
      at += piece + $urandom_range(30, 1);
    end
    j.dict = new[dict_len];
    foreach (j.dict[k]) j.dict[k] = whole[k];
    foreach (j.data[k]) j.data[k] = whole[dict_len+k];
    return j;
  endfunction

  task automatic wait_idle();
    while (sent.size() != 0 || cur != null || save_results.size() != 0) @(posedge clk);
    repeat (5) @(posedge clk);
  endtask

  // Measure the rate of one job with no stalls
  task automatic measure(lz_job j, output real rate);
    longint      start;
    int unsigned groups_before;
    src_stall_pct = 0;
    out_stall_pct = 0;
    groups_before = groups_out;
    pending.push_back(j);
    start = cycle;
    drive_all();
    wait_idle();
    rate = real'(groups_out - groups_before) / real'(cycle - start - 5);
  endtask

  initial begin
    lz_job       j;
    real         rate;
    int unsigned period;

    model         = new();
    errors        = 0;
    rst_n         = 1'b1;
    job_valid     = 1'b0;
    job           = '0;
    src_valid     = 1'b0;
    src           = '0;
    cut_job_valid = 1'b0;
    cut_job       = '0;
    cut_src_valid = 1'b0;
    cut_src       = '0;
    win_inj       = '0;
    hash_inj      = '0;
    link_inj      = '0;
    src_stall_pct = 0;
    out_stall_pct = 0;
    ctx_stall_pct = 0;

    // Drop rst_n before the first clock edge, so that flops with a random initial state see a
    // falling edge
    #2;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Short jobs, back to back
    $display("Short jobs");
    foreach (int_sizes[k]) begin
      j = new_job($sformatf("short%0d", int_sizes[k]), int_sizes[k]);
      fill_text(j.data, 0, int_sizes[k]);
      j.zero_last = (k % 2 == 0);
      pending.push_back(j);
    end
    drive_all();
    wait_idle();

    // Periodic runs with distances 1 to 8
    $display("Runs with distances 1 to 8");
    src_stall_pct = 20;
    out_stall_pct = 20;
    for (period = 1; period <= 8; period++) begin
      j = new_job($sformatf("period%0d", period), 600 + period * 37);
      fill_random(j.data, 0, period);
      for (int unsigned i = period; i < j.data.size(); i++) j.data[i] = j.data[i-period];
      pending.push_back(j);
    end
    drive_all();
    wait_idle();

    // Candidates at every window offset, and matches of every phase
    $display("Candidate offsets");
    j = new_job("offsets", 6000);
    fill_random(j.data, 0, 6000);
    for (int unsigned k = 0; k < 40; k++) begin
      for (int unsigned i = 0; i < 40; i++) j.data[1000+k*120+i] = j.data[k*3+i];
    end
    pending.push_back(j);

    // Long runs give matches of 258 bytes
    j = new_job("zeros", 5000);
    foreach (j.data[i]) j.data[i] = 8'h00;
    pending.push_back(j);
    j = new_job("text4k", 4096);
    fill_text(j.data, 0, 4096);
    pending.push_back(j);
    drive_all();
    wait_idle();

    // Random stalls on both sides
    $display("Random stalls");
    src_stall_pct = 50;
    out_stall_pct = 50;
    for (int k = 0; k < 4; k++) begin
      j = new_job($sformatf("stall%0d", k), 3000 + k * 517);
      fill_text(j.data, 0, j.data.size());
      fill_random(j.data, 1000, 1100);
      pending.push_back(j);
    end
    drive_all();
    wait_idle();

    // Several blocks, a repeat at exactly 64 KiB, and matches up to the block edges
    $display("Long jobs");
    src_stall_pct = 5;
    out_stall_pct = 5;
    j             = new_job("repeat64k", 65536 + 40000);
    fill_random(j.data, 0, 65536);
    for (int unsigned i = 65536; i < j.data.size(); i++) j.data[i] = j.data[i-65536];
    pending.push_back(j);
    j = new_job("text150k", 150000);
    fill_text(j.data, 0, 150000);
    pending.push_back(j);
    j = new_job("zeros70k", 70000);
    foreach (j.data[i]) j.data[i] = 8'h00;
    pending.push_back(j);
    drive_all();
    wait_idle();

    // Repeats at the window edge: 16,384 bytes back is found, 16,385 is not
    $display("Window edge");
    src_stall_pct = 10;
    out_stall_pct = 10;
    begin
      lz_job edge_in;
      lz_job edge_out;
      edge_in  = far_repeat_job("repeat16384", WindowBytes);
      edge_out = far_repeat_job("repeat16385", WindowBytes + 1);
      pending.push_back(edge_in);
      pending.push_back(edge_out);
      drive_all();
      wait_idle();
      $display("  repeat at 16,384: %0d matches at distance 16,384", edge_in.edge_matches);
      $display("  repeat at 16,385: %0d matches beyond distance 16,376", edge_out.far_matches);
      if (edge_in.edge_matches == 0) fail("no match 16,384 bytes back");
      if (edge_out.far_matches != 0) fail("matches near the window edge in the 16,385-byte repeat");
    end

    // ECC injection
    $display("ECC injection");
    src_stall_pct = 10;
    out_stall_pct = 10;
    j             = new_job("hash_sbe", 4000);
    fill_pattern(j.data, 64);
    j.hash_inj  = 1;
    j.inj_group = 200;
    pending.push_back(j);
    j = new_job("win_sbe", 4000);
    fill_pattern(j.data, 64);
    j.win_inj   = 1;
    j.inj_group = 200;
    pending.push_back(j);
    j = new_job("hash_dbe", 4000);
    fill_pattern(j.data, 64);
    j.hash_inj  = 1;
    j.inj_dual  = 1;
    j.inj_group = 200;
    pending.push_back(j);
    j = new_job("win_dbe", 4000);
    foreach (j.data[i]) j.data[i] = 8'h5a;
    j.win_inj   = 1;
    j.inj_dual  = 1;
    j.inj_group = 200;
    pending.push_back(j);
    j = new_job("after_ecc", 3000);
    fill_text(j.data, 0, 3000);
    pending.push_back(j);
    drive_all();
    wait_idle();
    if (hash_corr_seen == 0) fail("no corrected hash event");
    if (win_corr_seen == 0) fail("no corrected window event");
    if (hash_uncorr_seen == 0) fail("no uncorrectable hash event");
    if (win_uncorr_seen == 0) fail("no uncorrectable window event");

    // Source error in mid-job
    $display("Source error");
    j = new_job("src_err", 3000);
    fill_text(j.data, 0, 3000);
    j.src_err  = 1;
    j.err_beat = 40;
    pending.push_back(j);
    j = new_job("src_err_first", 500);
    fill_text(j.data, 0, 500);
    j.src_err  = 1;
    j.err_beat = 0;
    pending.push_back(j);
    j = new_job("after_src_err", 2000);
    fill_text(j.data, 0, 2000);
    pending.push_back(j);
    drive_all();
    wait_idle();

    // Dictionaries of every pad count and of the largest sizes, with data that repeats them
    $display("Dictionaries");
    src_stall_pct = 10;
    out_stall_pct = 10;
    foreach (dict_sizes[k]) begin
      j = dict_job($sformatf("dict%0d", dict_sizes[k]), dict_sizes[k], 1500 + 37 * k);
      j.zero_last = (k % 3 == 0);
      pending.push_back(j);
      sent_dict.push_back(j);
    end
    drive_all();
    wait_idle();
    begin
      int unsigned total;
      total = 0;
      foreach (sent_dict[k]) total += sent_dict[k].dict_matches;
      $display("  %0d matches reach into a dictionary", total);
      if (total == 0) fail("no match reaches into a dictionary");
    end
    sent_dict.delete();

    // Repeats of the dictionary 16,384 bytes back are found, 16,385 bytes back are not
    $display("Dictionary window edge");
    begin
      lz_job edge_in;
      lz_job edge_out;
      edge_in  = dict_repeat_job("dict_repeat16384", WindowBytes, WindowBytes, 6000);
      edge_out = dict_repeat_job("dict_repeat16385", WindowBytes, WindowBytes + 1, 6000);
      pending.push_back(edge_in);
      pending.push_back(edge_out);
      drive_all();
      wait_idle();
      $display("  repeat at 16,384: %0d matches at distance 16,384 into the dictionary",
               edge_in.dict_edge_matches);
      $display("  repeat at 16,385: %0d matches beyond distance 16,376", edge_out.far_matches);
      if (edge_in.dict_edge_matches == 0) fail("no match 16,384 bytes back into the dictionary");
      if (edge_out.far_matches != 0) fail("matches near the window edge in the 16,385-byte repeat");
    end

    // Empty sources behind a dictionary, and jobs with and without one back to back
    $display("Dictionaries with empty sources, back to back");
    src_stall_pct = 20;
    out_stall_pct = 20;
    foreach (dict_sizes[k]) begin
      j = dict_job($sformatf("dict%0d_empty", dict_sizes[k]), dict_sizes[k], 0);
      pending.push_back(j);
    end
    for (int k = 0; k < 12; k++) begin
      if (k % 2 == 0) begin
        j = dict_job($sformatf("mixed%0d_dict", k), 1 + $urandom_range(2000), $urandom_range(900));
        j.dict_zero_last = (k % 4 == 0);
      end else begin
        j = new_job($sformatf("mixed%0d_plain", k), $urandom_range(900));
        fill_text(j.data, 0, j.data.size());
      end
      pending.push_back(j);
    end
    j = dict_job("dict4096_full_beats", 4096, 700);
    j.dict_zero_last = 1;
    pending.push_back(j);
    drive_all();
    wait_idle();

    // Dictionary read errors, one with a source error behind it, and source errors after a
    // dictionary
    $display("Dictionary errors");
    j = dict_job("dict_err", 3000, 2000);
    j.dict_err = 1;
    pending.push_back(j);
    j = dict_job("dict_err_short", 5, 300);
    j.dict_err = 1;
    pending.push_back(j);
    j            = dict_job("dict_err_src_err", 100, 2000);
    j.dict_err   = 1;
    j.src_err    = 1;
    j.err_beat   = 10;
    pending.push_back(j);
    j          = dict_job("dict_src_err", 500, 2000);
    j.src_err  = 1;
    j.err_beat = 5;
    pending.push_back(j);
    j          = dict_job("dict_src_err_first", 16384, 300);
    j.src_err  = 1;
    j.err_beat = 0;
    pending.push_back(j);
    j = dict_job("after_dict_err", 200, 1000);
    pending.push_back(j);
    drive_all();
    wait_idle();

    // A double-bit window error in a dictionary word that no data compare reads fails nothing
    $display("Window error in a dictionary");
    j = new_job("dict_win_dbe", 2000);
    j.dict = new[4096];
    fill_pattern(j.dict, 64);
    fill_random(j.data, 0, 2000);
    j.win_inj     = 1;
    j.inj_dual    = 1;
    j.inj_in_dict = 1;
    j.inj_group   = 200;
    pending.push_back(j);
    begin
      int unsigned uncorr_before;
      uncorr_before = win_uncorr_seen;
      drive_all();
      wait_idle();
      if (win_uncorr_seen != uncorr_before) fail("a dictionary group used a window word");
    end
    if (sums_expected.size() != 0) fail("dictionary sums missing");

    // History saves of every k, short and at the limit, under backpressure on the context port
    $display("History saves");
    src_stall_pct = 10;
    out_stall_pct = 10;
    ctx_stall_pct = 30;
    for (int k = 0; k < 8; k++) begin
      j = new_job($sformatf("save%0d", 200 + k), 200 + k);
      fill_text(j.data, 0, j.data.size());
      j.save     = 1;
      j.ctx_addr = addr_t'(64'h1_0000_0000 + 64'(k) * 64'h1_0000);
      pending.push_back(j);
      j = new_job($sformatf("save%0d_full", 20000 + k), 20000 + k);
      fill_text(j.data, 0, j.data.size());
      fill_random(j.data, 4000, 5000);
      j.save     = 1;
      j.ctx_addr = addr_t'(64'h2_0000_0000 + 64'(k) * 64'h1_0000);
      pending.push_back(j);
      j = dict_job($sformatf("save_dict16384_%0d", 3 + k), WindowBytes, 3 + k);
      j.save     = 1;
      j.ctx_addr = addr_t'(64'h3_0000_0000 + 64'(k) * 64'h1_0000);
      pending.push_back(j);
    end
    drive_all();
    wait_idle();

    $display("History saves at the edges");
    foreach (save_sizes[k]) begin
      j = new_job($sformatf("save_edge%0d", save_sizes[k]), save_sizes[k]);
      fill_random(j.data, 0, j.data.size());
      j.save      = 1;
      j.ctx_addr  = addr_t'(64'h4_0000_0000 + 64'(k) * 64'h1_0000);
      j.zero_last = (k % 2 == 1);
      pending.push_back(j);
    end
    j = dict_job("save_dict_empty", WindowBytes, 0);
    j.save     = 1;
    j.ctx_addr = addr_t'(64'h5_0000_0000);
    pending.push_back(j);
    j = dict_job("save_dict100_empty", 100, 0);
    j.save     = 1;
    j.ctx_addr = addr_t'(64'h5_0001_0000);
    pending.push_back(j);
    drive_all();
    wait_idle();

    // Dictionaries of every length mod 8 start the history at every byte of a window row
    $display("History saves at every row offset");
    for (int k = 0; k < 64; k++) begin
      j = dict_job($sformatf("save_phase%0d", k), 8 * $urandom_range(60) + k % 8 + 1,
                   $urandom_range(300));
      j.save     = 1;
      j.ctx_addr = addr_t'(64'h5_0002_0000 + 64'(k) * 64'h1_0000);
      pending.push_back(j);
    end
    drive_all();
    wait_idle();

    // A stream of three jobs, each primed with the history the one before leaves, with plain and
    // dictionary jobs right behind saves
    $display("Stream of saved and primed jobs");
    ctx_stall_pct = 60;
    begin
      lz_job first;
      lz_job second;
      lz_job third;
      first = new_job("stream0", 9000);
      fill_text(first.data, 0, first.data.size());
      fill_random(first.data, 0, 3000);
      first.save     = 1;
      first.ctx_addr = addr_t'(64'h6_0000_0000);
      pending.push_back(first);
      j = new_job("behind_stream0", 700);
      fill_text(j.data, 0, j.data.size());
      pending.push_back(j);
      drive_all();
      wait_idle();

      second      = new_job("stream1", 6000);
      second.dict = first.save_bytes;
      fill_random(second.data, 0, second.data.size());
      for (int unsigned at = 0; at + 40 < second.data.size(); at += 60) begin
        int unsigned from;
        from = $urandom_range(second.dict.size() - 40);
        for (int unsigned q = 0; q < 40; q++) second.data[at+q] = second.dict[from+q];
      end
      second.save     = 1;
      second.ctx_addr = addr_t'(64'h6_0001_0000);
      pending.push_back(second);
      j = dict_job("behind_stream1", 3000, 800);
      pending.push_back(j);
      drive_all();
      wait_idle();

      third      = new_job("stream2", 16387);
      third.dict = second.save_bytes;
      fill_text(third.data, 0, third.data.size());
      third.save     = 1;
      third.ctx_addr = addr_t'(64'h6_0002_0000);
      pending.push_back(third);
      j = new_job("behind_stream2", 5);
      fill_text(j.data, 0, j.data.size());
      pending.push_back(j);
      drive_all();
      wait_idle();
      $display("  %0d and %0d matches reach into the primed histories", second.dict_matches,
               third.dict_matches);
      if (second.dict_matches == 0) fail("no match reaches into a primed history");
    end

    // Saves of jobs that fail at the match finder send an empty history
    $display("Saves of failed jobs");
    ctx_stall_pct = 20;
    j = new_job("save_src_err", 3000);
    fill_text(j.data, 0, 3000);
    j.src_err  = 1;
    j.err_beat = 30;
    j.save     = 1;
    j.ctx_addr = addr_t'(64'h7_0000_0000);
    pending.push_back(j);
    j          = dict_job("save_dict_err", 2000, 1000);
    j.dict_err = 1;
    j.save     = 1;
    j.ctx_addr = addr_t'(64'h7_0001_0000);
    pending.push_back(j);
    j = new_job("save_win_dbe", 4000);
    foreach (j.data[i]) j.data[i] = 8'h5a;
    j.win_inj   = 1;
    j.inj_dual  = 1;
    j.inj_group = 200;
    j.save      = 1;
    j.ctx_addr  = addr_t'(64'h7_0002_0000);
    pending.push_back(j);
    j = new_job("after_failed_saves", 1500);
    fill_text(j.data, 0, 1500);
    pending.push_back(j);
    drive_all();
    wait_idle();

    // Check window words as the save reads them: a corrected word and an uncorrectable one in the
    // history, and an uncorrectable one that shares a row with the history but lies outside it
    $display("ECC in saved words");
    begin
      int unsigned corr_before;
      int unsigned uncorr_before;
      corr_before   = win_corr_seen;
      uncorr_before = win_uncorr_seen;
      j = new_job("save_sbe", 4000);
      fill_random(j.data, 0, j.data.size());
      j.save     = 1;
      j.ctx_addr = addr_t'(64'h8_0000_0000);
      inject_window(0);
      pending.push_back(j);
      drive_all();
      wait_idle();
      if (win_corr_seen == corr_before) fail("no corrected event from a saved word");

      j = new_job("save_dbe", 4000);
      fill_random(j.data, 0, j.data.size());
      j.save     = 1;
      j.save_ecc = 1;
      j.ctx_addr = addr_t'(64'h8_0001_0000);
      inject_window(1);
      pending.push_back(j);
      drive_all();
      wait_idle();
      if (win_uncorr_seen == uncorr_before) fail("no uncorrectable event from a saved word");

      // The one-group job takes the error, and the save job behind it wraps the window so that
      // its first or last row holds that group's word
      j = new_job("dbe_victim", 8);
      fill_random(j.data, 0, j.data.size());
      inject_window(1);
      pending.push_back(j);
      j = new_job("save_beside_dbe", WindowBytes - Lanes);
      fill_random(j.data, 0, j.data.size());
      j.save     = 1;
      j.ctx_addr = addr_t'(64'h8_0002_0000);
      pending.push_back(j);
      uncorr_before = win_uncorr_seen;
      drive_all();
      wait_idle();
      if (win_uncorr_seen != uncorr_before) fail("the save counted a word outside the history");
    end
    ctx_stall_pct = 0;
    if (save_reqs.size() != 0 || save_results.size() != 0) fail("saves missing");
    begin
      int unsigned offsets;
      offsets = 0;
      foreach (save_offsets[o]) offsets++;
      $display("  %0d saves, %0d of 32 history start offsets in a window row", saves_done, offsets);
      if (offsets < 24) fail("too few history start offsets");
    end

    // Match-count cut at a small threshold
    $display("Match-count block cut");
    run_cut_test(6000);

    // Reset in mid-job, then a job offered in the first cycle after reset
    $display("Reset in mid-traffic");
    src_stall_pct = 10;
    out_stall_pct = 10;
    j             = new_job("reset_victim", 20000);
    fill_text(j.data, 0, 20000);
    fork
      drive_job(j);
      repeat (900) @(posedge clk);
    join_any
    disable fork;
    rst_n     <= 1'b0;
    job_valid <= 1'b0;
    src_valid <= 1'b0;
    repeat (3) @(posedge clk);
    sent.delete();
    sums_expected.delete();
    save_reqs.delete();
    save_results.delete();
    save_cur    = null;
    last_driven = null;
    cur = null;
    rst_n <= 1'b1;
    j = new_job("after_reset", 5000);
    fill_text(j.data, 0, 5000);
    pending.push_back(j);
    drive_all();
    wait_idle();

    // Throughput with no stalls
    $display("Throughput");
    j = new_job("rate_text64k", 65536);
    fill_text(j.data, 0, 65536);
    measure(j, rate);
    $display("  text, 64 KiB job: %0.3f groups per cycle", rate);
    j = new_job("rate_random64k", 65536);
    fill_random(j.data, 0, 65536);
    measure(j, rate);
    $display("  random, 64 KiB job: %0.3f groups per cycle", rate);
    begin
      longint      start;
      int unsigned groups_before;
      start         = cycle;
      groups_before = groups_out;
      for (int k = 0; k < 16; k++) begin
        j = new_job($sformatf("b2b%0d", k), 1024);
        fill_text(j.data, 0, 1024);
        pending.push_back(j);
      end
      drive_all();
      wait_idle();
      $display("  16 back-to-back 1 KiB jobs: %0.3f groups per cycle",
               real'(groups_out - groups_before) / real'(cycle - start - 5));
    end

    // Priming adds one cycle for each dictionary group
    begin
      longint start;
      longint cycles;
      src_stall_pct = 0;
      out_stall_pct = 0;
      for (int k = 0; k < 4; k++) begin
        j = dict_job($sformatf("rate_dict%0d", k), WindowBytes, 4096);
        pending.push_back(j);
      end
      start = cycle;
      drive_all();
      wait_idle();
      cycles = cycle - start - 5;
      $display("  4 back-to-back 4 KiB jobs with 16 KiB dictionaries: %0d cycles, %0d per job",
               cycles, cycles / 4);
      if (cycles > 4 * (WindowBytes + 4096) / Lanes + 100)
        fail("priming takes more than one cycle a dictionary group");

      // The same jobs saving their full histories, the stream case
      for (int k = 0; k < 4; k++) begin
        j = dict_job($sformatf("rate_save%0d", k), WindowBytes, 4096);
        j.save     = 1;
        j.ctx_addr = addr_t'(64'h9_0000_0000 + 64'(k) * 64'h1_0000);
        pending.push_back(j);
      end
      start = cycle;
      drive_all();
      wait_idle();
      $display("  the same jobs saving 16,384-byte histories: %0d cycles, %0d more per job",
               cycle - start - 5, (cycle - start - 5 - cycles) / 4);
      if ((cycle - start - 5 - cycles) / 4 > WindowBytes / BeatBytes + 40)
        fail("a full save takes more than one cycle a row and its fixed cost");
    end

    // Coverage summary
    begin
      int unsigned offsets;
      int unsigned dists;
      offsets = 0;
      dists   = 0;
      foreach (window_offset_seen[k]) offsets += window_offset_seen[k];
      for (int d = 1; d <= 8; d++) dists += short_dist_seen[d];
      $display("Coverage: window offsets mod 32 %0d/32, distances 1-8 %0d/8, 258-byte matches %0d",
               offsets, dists, max_len_matches);
      $display("          group-crossing matches %0d, matches ending at a block end %0d",
               crossing_matches, block_edge_matches);
      $display(
          "          lost lanes %0d, shared-row lanes %0d, continuation reads %0d, lane-7 starts %0d",
          lost_lanes, shared_lanes, cont_reads, lane7_starts);
      $display("          ECC events: window %0d/%0d, hash %0d/%0d (corrected/uncorrectable)",
               win_corr_seen, win_uncorr_seen, hash_corr_seen, hash_uncorr_seen);
      if (offsets != 32) fail("not every window offset was read");
      if (dists != 8) fail("not every distance from 1 to 8 was seen");
      if (max_len_matches == 0) fail("no 258-byte match");
      if (lost_lanes == 0 || shared_lanes == 0) fail("bank conflicts or shared rows not reached");
    end

    // Deep match mode
    run_deep_cases();

    $display("Jobs %0d, groups %0d, model mismatches %0d, cycles %0d", jobs_done, groups_out,
             model_mismatch_jobs, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  `include "tb_lz_match_deep.svh"

  int unsigned int_sizes[12] = '{0, 1, 3, 4, 7, 8, 9, 31, 32, 33, 64, 100};
  int unsigned dict_sizes[14] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 13, 4096, 16383, 16384, 40};
  int unsigned save_sizes[12] = '{0, 1, 8, 31, 32, 33, 16376, 16383, 16384, 16385, 16387, 16392};

endmodule
