  // Literal runs at a cut and at an overflow

  localparam int RunsLits = 40;

  job_done_t runs_done            [int];
  int        runs_next;
  int        runs_first_alone;
  int        runs_pair_lost;
  int        runs_pair_first_over;
  bit        runs_stored_phase;
  bit        runs_stored_over     [9][8];

  // Keep every completion under its case, as jobs end in order
  always @(posedge clk_i) begin
    if (rst_ni && done_valid && done_ready) begin
      runs_done[runs_next] = done;
      runs_next++;
    end
  end

  // Count pairs met at the end of the source, and runs that overflow
  always @(posedge clk_i) begin
    if (rst_ni && u_dut.u_dec.state_q == abz_inflate_pkg::DecDecode &&
        u_dut.u_dec.state_d == abz_inflate_pkg::DecDrain && u_dut.u_dec.step_ready &&
        !u_dut.u_dec.entry_par_err && u_dut.u_dec.src_exhausted &&
        u_dut.u_dec.entry.kind == abz_inflate_pkg::EntLit2 &&
        8'(u_dut.u_dec.entry.nbits) > u_dut.u_dec.nbits_q) begin
      if (u_dut.u_dec.emit) runs_first_alone++;
      else runs_pair_lost++;
    end
    if (rst_ni && !u_dut.u_copy.pre_q && u_dut.u_copy.advance && u_dut.u_copy.item_valid &&
        u_dut.u_copy.item.err == ErrDstOverflow &&
        u_dut.u_copy.tok_i.kind == abz_inflate_pkg::TokLits) begin
      if (runs_stored_phase) begin
        runs_stored_over[u_dut.u_copy.tok_i.nlit][u_dut.u_copy.item.nbytes] = 1'b1;
      end else if (u_dut.u_copy.tok_i.nlit == 4'd2 && u_dut.u_copy.item.nbytes == 4'd0) begin
        runs_pair_first_over++;
      end
    end
  end

  function automatic void runs_hex(string text, output byte unsigned b[]);
    b = new[text.len() / 2];
    foreach (b[i]) b[i] = byte'(text.substr(2 * i, 2 * i + 1).atohex());
  endfunction

  // Add a case with its exact error, output and bytes consumed
  function automatic void runs_add(string name, int framing, byte unsigned src[], int dst_len,
                                   int err, byte unsigned out[], int consumed);
    add(name, framing, src, dst_len, err);
    cases[cases.size()-1].exp_err      = err;
    cases[cases.size()-1].exp_out      = out;
    cases[cases.size()-1].exp_consumed = consumed;
  endfunction

  // Literal/length lengths with the given literal lengths and EOB, on distinct random literals
  function automatic void runs_code(int lit_lens[], int eob_len, output int ll[],
                                    output byte unsigned syms[]);
    byte unsigned pool[256];
    foreach (pool[i]) pool[i] = byte'(i);
    pool.shuffle();
    ll   = new[257];
    syms = new[lit_lens.size()];
    foreach (ll[i]) ll[i] = 0;
    foreach (lit_lens[i]) begin
      syms[i]     = pool[i];
      ll[pool[i]] = lit_lens[i];
    end
    ll[256] = eob_len;
  endfunction

  // One final dynamic block of literals. ends[i] is the bit position just past literal i.
  function automatic void runs_lit_stream(int ll[], byte unsigned lits[], output byte unsigned s[],
                                          output int ends[], output int header_bits);
    bit_writer  w;
    block_coder bc;
    int         dl [];
    int         cl [];
    int         seq[$];
    int         ext[$];
    dl    = new[2];
    dl[0] = 1;
    dl[1] = 1;
    flat_cl(cl);
    bc = new(ll, dl);
    w  = new();
    dyn_header(w, 1'b1, ll, dl, cl, seq, ext);
    header_bits = 8 * w.bytes.size() + w.nacc;
    ends        = new[lits.size()];
    foreach (lits[i]) begin
      bc.lit(w, lits[i]);
      ends[i] = 8 * w.bytes.size() + w.nacc;
    end
    bc.eob(w);
    w.get(s);
  endfunction

  // A block of literals on a code, cut at every byte after its header, then at every
  // destination length from 0 to the whole output
  function automatic void runs_add_lits(string name, int lit_lens[], int eob_len, bit cuts);
    int           ll  [];
    byte unsigned syms[];
    byte unsigned lits[];
    byte unsigned s   [];
    int           ends[];
    int           header_bits;
    runs_code(lit_lens, eob_len, ll, syms);
    lits = new[RunsLits];
    foreach (lits[i]) lits[i] = syms[$urandom_range(0, syms.size() - 1)];
    runs_lit_stream(ll, lits, s, ends, header_bits);

    // Cut the source at every byte
    if (cuts) begin
      for (int n = header_bits / 8; n < s.size(); n++) begin
        byte unsigned t  [];
        byte unsigned out[$];
        byte unsigned o  [];
        t = new[n];
        foreach (t[i]) t[i] = s[i];
        foreach (lits[i]) if (ends[i] <= 8 * n) out.push_back(lits[i]);
        o = new[out.size()];
        foreach (o[i]) o[i] = out[i];
        runs_add($sformatf("runs_cut_%s_%0d", name, n), 0, t, RunsLits + 8, ErrTruncated, o, n);
      end
      return;
    end

    // Fill the destination at every literal
    for (int r = 0; r <= RunsLits; r++) begin
      byte unsigned o[];
      o = new[r];
      foreach (o[i]) o[i] = lits[i];
      if (r == RunsLits) runs_add($sformatf("runs_over_%s_%0d", name, r), 0, s, r, ErrNone, o,
                                  s.size());
      else
        runs_add($sformatf("runs_over_%s_%0d", name, r), 0, s, r, ErrDstOverflow, o,
                 (ends[r] + 7) / 8);
    end
  endfunction

  // A stored block of len bytes, after a fixed block of prefix literals when prefix is not
  // negative, at every destination length from first to the whole output
  function automatic void runs_add_stored(string name, int prefix, int len, int first);
    bit_writer    w;
    block_coder   fc;
    byte unsigned s    [];
    byte unsigned all  [$];
    int           ends [$];
    int           start;
    fc = fixed_coder();
    w  = new();

    // Write the prefix block, whose literals take 8 bits each
    if (prefix >= 0) begin
      w.put(0, 1);
      w.put(1, 2);
      repeat (prefix) begin
        byte unsigned v;
        v = byte'($urandom_range(0, 143));
        fc.lit(w, v);
        all.push_back(v);
        ends.push_back(8 * w.bytes.size() + w.nacc);
      end
      fc.eob(w);
    end

    // Write the stored block
    w.put(1, 1);
    w.put(0, 2);
    w.align();
    w.put(len, 16);
    w.put(~len & 16'hffff, 16);
    start = w.bytes.size();
    for (int i = 0; i < len; i++) begin
      byte unsigned v;
      v = byte'($urandom);
      w.put_byte(v);
      all.push_back(v);
      ends.push_back(8 * (start + i + 1));
    end
    w.get(s);

    for (int r = first; r <= all.size(); r++) begin
      byte unsigned o[];
      o = new[r];
      foreach (o[i]) o[i] = all[i];
      if (r == all.size()) runs_add($sformatf("%s_%0d", name, r), 0, s, r, ErrNone, o, s.size());
      else runs_add($sformatf("%s_%0d", name, r), 0, s, r, ErrDstOverflow, o, (ends[r] + 7) / 8);
    end
  endfunction

  // Hold a case against its exact expectation
  function automatic bit runs_check(int k);
    inf_case   c;
    job_done_t d;
    string     why;
    c   = cases[k];
    why = "";
    if (!runs_done.exists(k)) begin
      fails++;
      $display("FAIL %-28s no completion", c.name);
      return 1'b0;
    end
    d = runs_done[k];
    if (d.tag != tag_t'(k)) why = {why, $sformatf(" tag %0d", d.tag)};
    if (d.err != err_e'(c.exp_err)) begin
      why = {why, $sformatf(" err %s, expected %s", d.err.name(), err_e'(c.exp_err))};
    end
    if (d.bytes_produced != c.exp_out.size()) begin
      why = {why, $sformatf(" produced %0d, expected %0d", d.bytes_produced, c.exp_out.size())};
    end
    if (d.bytes_consumed != c.exp_consumed) begin
      why = {why, $sformatf(" consumed %0d, expected %0d", d.bytes_consumed, c.exp_consumed)};
    end
    if (c.out.size() != c.exp_out.size()) begin
      why = {why, $sformatf(" %0d bytes out, expected %0d", c.out.size(), c.exp_out.size())};
    end else begin
      foreach (c.out[i]) begin
        if (c.out[i] != c.exp_out[i]) begin
          why = {why, $sformatf(" byte %0d differs", i)};
          break;
        end
      end
    end
    if (why == "") return 1'b1;
    fails++;
    $display("FAIL %-28s exact:%s", c.name, why);
    return 1'b0;
  endfunction

  // Run the cases added since first under one source setting, and check them exactly
  task automatic runs_batch(string title, int first, int pct, int gap);
    int exact;
    runs_next = first;
    src_gap   = gap;
    run_batch(first, cases.size(), pct);
    src_gap = 0;
    exact   = 0;
    for (int k = first; k < cases.size(); k++) exact += int'(runs_check(k));
    $display("runs: %s, stalls %0d%%, gap %0d: %0d of %0d cases exact", title, pct, gap, exact,
             cases.size() - first);
  endtask

  task automatic run_runs();
    byte unsigned s           [];
    byte unsigned o           [];
    int           first;
    int           geometric   [] = '{1, 2, 3, 4, 5, 6, 7, 8, 9};
    int           flat        [] = '{4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4};
    int           three_six   [] = '{3, 3, 3, 3, 3, 3, 3, 6, 6, 6, 6, 6, 6, 6};
    int           settings    [4][2] = '{'{0, 0}, '{40, 0}, '{0, 3}, '{90, 0}};
    bit           stored_seen;

    runs_first_alone     = 0;
    runs_pair_lost       = 0;
    runs_pair_first_over = 0;
    foreach (runs_stored_over[n, r]) runs_stored_over[n][r] = 1'b0;

    // Run the gzip member whose source ends 5 bits after a complete 3-bit literal. The 12 bytes
    // are those zlib's inflate gives before it reports the cut.
    first = cases.size();
    runs_hex("1f8b080000000000040305c1b91180300c04c07b02cf10530731a12ccb72f314c5ee5e9531737f0378",
             s);
    runs_hex("4543444240414245cc070000", o);
    runs_add("runs_gzip_cut", 2, s, 46, ErrTruncated, o, 41);

    // Run the dynamic block of 4-bit literals whose 180-bit header puts the first literal's last
    // bit in byte 23
    runs_hex({"05e0db922449922ccb7eab88888888888888e8ff3f2900128b9a4756cf1e20b1a87964f5ec01128b9a",
              "477e"}, s);
    o = new[0];
    runs_add("runs_over_report", 0, s, 0, ErrDstOverflow, o, 23);
    runs_batch("directed", first, 0, 0);

    // Cut blocks of paired literals at every byte
    for (int pass = 0; pass < 2; pass++) begin
      first = cases.size();
      runs_add_lits("geometric", geometric, 9, 1'b1);
      runs_add_lits("flat", flat, 4, 1'b1);
      runs_add_lits("three_six", three_six, 6, 1'b1);
      runs_batch("cuts", first, settings[pass][0], settings[pass][1]);
    end

    // Fill the destination at every literal of the same codes
    for (int pass = 0; pass < 2; pass++) begin
      first = cases.size();
      runs_add_lits("geometric", geometric, 9, 1'b0);
      runs_add_lits("flat", flat, 4, 1'b0);
      runs_add_lits("three_six", three_six, 6, 1'b0);
      runs_batch("literal overflows", first, settings[pass][0], settings[pass][1]);
    end

    // Fill the destination inside stored blocks of 40 and of 1 to 8 bytes, whose data start at
    // every byte offset from 5 to 13
    runs_stored_phase = 1'b1;
    foreach (settings[k]) begin
      first = cases.size();
      runs_add_stored("runs_stored_40", -1, 40, 0);
      for (int prefix = -1; prefix < 8; prefix++) begin
        for (int len = 1; len <= 8; len++) begin
          runs_add_stored($sformatf("runs_stored_p%0d_l%0d", prefix, len), prefix, len,
                          (prefix < 0) ? 0 : prefix);
        end
      end
      runs_batch("stored overflows", first, settings[k][0], settings[k][1]);
    end
    runs_stored_phase = 1'b0;

    // Check that every path was taken
    stored_seen = 1'b1;
    for (int n = 1; n <= 8; n++) begin
      for (int r = 0; r < n; r++) stored_seen &= runs_stored_over[n][r];
    end
    $display("runs: pairs at a cut %0d with the first literal sent, %0d with none", runs_first_alone,
             runs_pair_lost);
    $display("runs: pairs overflowing at their first literal %0d, every stored run and index %0d",
             runs_pair_first_over, stored_seen);
    if (runs_first_alone == 0 || runs_pair_lost == 0 || runs_pair_first_over == 0 ||
        !stored_seen) begin
      fails++;
      $display("FAIL a literal run path was never exercised");
    end
  endtask
