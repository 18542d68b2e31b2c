// Hash and table testbench

module tb_lz_table;
  import abz_pkg::*;
  import abz_lz_match_pkg::*;

  localparam int unsigned Depth = StWrd + 1;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int   errors = 0;

  always #5 clk_i = ~clk_i;

  function automatic void fail(string what);
    errors++;
    if (errors < 20) $display("ERROR: %s", what);
  endfunction

  // Expected lookup of one group
  typedef struct {
    lane_cand_t  cand [Lanes];
    lane_chain_t chain[Lanes];
    int unsigned passes;
  } expect_t;

  // One row as the rules leave it
  typedef struct {
    bit              valid;
    bit [PosW-1:0]   pos0;
    bit [7:0]        tag0;
    bit              valid1;
    bit [PosW-1:0]   pos1;
    bit [7:0]        tag1;
  } row_t;

  lz_ctl_t groups  [$];
  expect_t expected[$];

  // Pipeline of group control words, as the match finder keeps them
  lz_ctl_t     ctl_q     [Depth];
  logic        adv;
  logic        adv_want;
  lane_req_t   [Lanes-1:0] lane_req;
  bank_req_t   [HashBanks-1:0] bank_req;
  lane_cand_t  [Lanes-1:0] cand;
  lane_chain_t [Lanes-1:0] chain;
  logic        stall;
  ecc_inj_t    inj = '0;
  ecc_evt_t    evt;

  abz_lz_hash u_hash (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .adv_i     (adv),
      .hash_ctl_i(ctl_q[StHash]),
      .next_ctl_i(ctl_q[StIn]),
      .lane_req_o(lane_req),
      .bank_req_o(bank_req)
  );

  abz_lz_table u_table (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .adv_i     (adv),
      .arb_ctl_i (ctl_q[StArb]),
      .ram_ctl_i (ctl_q[StRam]),
      .cand_ctl_i(ctl_q[StCand]),
      .lane_req_i(lane_req),
      .bank_req_i(bank_req),
      .inj_i     (inj),
      .cand_o    (cand),
      .chain_o   (chain),
      .stall_o   (stall),
      .evt_o     (evt)
  );

  assign adv = adv_want && !stall;

  // Make the bytes of a job from a few words, so that rows repeat and banks collide
  function automatic void add_job(int unsigned groups_n, int unsigned effort, int unsigned alphabet,
                                  logic [JobSeqW-1:0] job);
    byte unsigned data[$];
    int unsigned  n;
    n = groups_n * Lanes - $urandom_range(0, Lanes - 1);
    for (int unsigned i = 0; i < n; i++) begin
      if (alphabet == 0) data.push_back(8'($urandom));
      else data.push_back(8'h41 + 8'($urandom_range(0, alphabet - 1)));
    end
    for (int unsigned g = 0; g * Lanes < n || g == 0; g++) begin
      lz_ctl_t c;
      int unsigned nb;
      c        = '0;
      c.valid  = 1'b1;
      c.first  = (g == 0);
      c.head   = (g == 0);
      c.job    = job;
      c.effort = effort_t'(effort);
      c.gidx   = GroupIdxW'(g);
      nb       = (n - g * Lanes < Lanes) ? n - g * Lanes : Lanes;
      c.nbytes = (LaneW + 1)'(nb);
      c.last   = ((g + 1) * Lanes >= n);
      for (int unsigned k = 0; k < nb; k++) c.bytes[8*k+:8] = data[g*Lanes+k];
      groups.push_back(c);
    end
    predict(data, effort);
  endfunction

  // Apply the rules of the table to a whole job
  function automatic void predict(byte unsigned data[$], int unsigned effort);
    row_t rows[int];
    int unsigned n;
    n = data.size();
    for (int unsigned g = 0; g * Lanes < n || g == 0; g++) begin
      expect_t     e;
      bit          eligible[Lanes];
      int unsigned bank    [Lanes];
      int unsigned row     [Lanes];
      bit [7:0]    tag     [Lanes];
      bit          served  [Lanes];
      int          bank_row[int];
      int          row_pass[int];
      int          bank_rows[int];

      for (int lane = 0; lane < Lanes; lane++) begin
        int unsigned p;
        bit [31:0]   x;
        bit [31:0]   m;
        p = g * Lanes + lane;
        eligible[lane] = (p + 4 <= n);
        x = 0;
        if (eligible[lane]) x = {data[p+3], data[p+2], data[p+1], data[p]};
        m = x * 32'h9E3779B1;
        bank[lane] = m[31:28];
        row[lane]  = m[27:18];
        tag[lane]  = m[17:10] ^ x[31:24];
      end

      // Serve by the first row of each bank, or every lane in deep mode
      e.passes = 1;
      for (int lane = 0; lane < Lanes; lane++) begin
        int key;
        served[lane] = 1'b0;
        if (!eligible[lane]) continue;
        key = bank[lane] * 1024 + row[lane];
        if (!bank_row.exists(bank[lane])) bank_row[bank[lane]] = row[lane];
        if (!row_pass.exists(key)) begin
          if (!bank_rows.exists(bank[lane])) bank_rows[bank[lane]] = 0;
          row_pass[key] = bank_rows[bank[lane]];
          bank_rows[bank[lane]]++;
          if (effort != 0 && bank_rows[bank[lane]] > e.passes) e.passes = bank_rows[bank[lane]];
        end
        served[lane] = (effort != 0) || (bank_row[bank[lane]] == row[lane]);
      end

      // Look up the rows as the groups before left them
      for (int lane = 0; lane < Lanes; lane++) begin
        row_t          r;
        bit [PosW-1:0] pos;
        bit [PosW-1:0] d0;
        bit [PosW-1:0] d1;
        bit            ok0;
        bit            ok1;
        int            key;
        e.cand[lane]  = '0;
        e.chain[lane] = '0;
        if (!served[lane]) continue;
        key = bank[lane] * 1024 + row[lane];
        r   = '{default: 0};
        if (rows.exists(key)) r = rows[key];
        pos = PosW'(g * Lanes + lane);
        d0  = pos - r.pos0;
        d1  = pos - r.pos1;
        ok0 = r.valid && r.tag0 == tag[lane] && d0 != 0 && d0 <= WindowBytes;
        ok1 = r.valid && r.valid1 && r.tag1 == tag[lane] && d1 != 0 && d1 <= WindowBytes;
        if (ok0) e.cand[lane] = '{valid: 1'b1, pos: WinAddrW'(r.pos0), distance: MatchDistW'(d0)};
        else if (ok1) e.cand[lane] = '{valid: 1'b1, pos: WinAddrW'(r.pos1), distance: MatchDistW'(d1)};
        if (effort != 0) begin
          e.chain[lane].head_valid  = r.valid;
          e.chain[lane].head_tag_ok = r.valid && r.tag0 == tag[lane];
          e.chain[lane].head_dist   = r.valid ? d0 : '0;
          if (r.valid && d0 != 0 && d0 <= DeepMaxDist) e.chain[lane].link = LinkW'(d0);
          for (int lower = 0; lower < lane; lower++) begin
            if (eligible[lower] && bank[lower] == bank[lane] && row[lower] == row[lane]) begin
              e.chain[lane].link = LinkW'(lane - lower);
            end
          end
        end
      end

      // Insert the highest served lane of each row
      for (int lane = Lanes - 1; lane >= 0; lane--) begin
        int   key;
        bit   higher;
        row_t r;
        if (!served[lane]) continue;
        higher = 1'b0;
        for (int other = lane + 1; other < Lanes; other++) begin
          if (served[other] && bank[other] == bank[lane] && row[other] == row[lane]) higher = 1'b1;
        end
        if (higher) continue;
        key = bank[lane] * 1024 + row[lane];
        r   = '{default: 0};
        if (rows.exists(key)) r = rows[key];
        rows[key] = '{valid: 1'b1, pos0: PosW'(g * Lanes + lane), tag0: tag[lane], valid1: r.valid,
                      pos1: r.pos0, tag1: r.tag0};
      end
      expected.push_back(e);
    end
  endfunction

  // Move the pipeline, taking the next group or a bubble between jobs
  int unsigned adv_pct = 100;
  int unsigned bubble_pct = 0;
  int unsigned stall_cycles = 0;
  int unsigned multi_groups = 0;
  int unsigned checked = 0;
  expect_t     in_flight[$];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adv_want <= 1'b0;
      for (int stage = 0; stage < Depth; stage++) ctl_q[stage] <= '0;
    end else begin
      adv_want <= ($urandom_range(99) < adv_pct);
    end
    if (rst_ni && stall) stall_cycles++;
    if (rst_ni && adv) begin
      lz_ctl_t next;
      next = '0;
      if (groups.size() != 0 && ((ctl_q[StIn].valid && !ctl_q[StIn].last)
                                 || $urandom_range(99) >= bubble_pct)) begin
        next = groups.pop_front();
      end
      ctl_q[StIn] <= next;
      for (int stage = 1; stage < Depth; stage++) ctl_q[stage] <= ctl_q[stage-1];
    end
  end

  // Check the lookup of each group at the window stage, on every cycle it waits there
  lz_ctl_t wrd_seen;
  expect_t wrd_expect;
  bit      wrd_have = 1'b0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (ctl_q[StWrd].valid && (!wrd_have || wrd_seen !== ctl_q[StWrd])) begin
        wrd_seen   = ctl_q[StWrd];
        wrd_expect = expected.pop_front();
        wrd_have   = 1'b1;
        checked++;
        if (wrd_expect.passes > 1) multi_groups++;
      end else if (!ctl_q[StWrd].valid) begin
        wrd_have = 1'b0;
      end
      if (ctl_q[StWrd].valid) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          // The position and distance of a lane without a candidate are left as they fall
          if (cand[lane].valid !== wrd_expect.cand[lane].valid
              || (cand[lane].valid && cand[lane] !== wrd_expect.cand[lane])) begin
            fail($sformatf("group %0d job %0d lane %0d: candidate %p, expected %p", ctl_q[StWrd].gidx,
                           ctl_q[StWrd].job, lane, cand[lane], wrd_expect.cand[lane]));
          end
          if (chain[lane] !== wrd_expect.chain[lane]) begin
            fail($sformatf("group %0d job %0d effort %0d lane %0d: chain %p, expected %p",
                           ctl_q[StWrd].gidx, ctl_q[StWrd].job, ctl_q[StWrd].effort, lane, chain[lane],
                           wrd_expect.chain[lane]));
          end
        end
      end
      if (evt.corrected) corrected++;
      if (evt.uncorrectable) fail("an uncorrectable ECC event after single-bit injections only");
    end
  end

  // Flip one bit of a row now and then, which the lookups must not notice
  int unsigned inj_pct = 0;
  int unsigned injected = 0;
  int unsigned corrected = 0;

  always @(posedge clk_i) begin
    inj <= '0;
    if (rst_ni && $urandom_range(999) < inj_pct) begin
      inj <= '{single: 1'b1, dual: 1'b0};
      injected++;
    end
  end

  initial begin
    logic [JobSeqW-1:0] job;
    int unsigned        jobs;
    int unsigned        total;
    job  = '0;
    jobs = 0;

    // Jobs of every effort, text-like and random, and one past 64 KiB
    for (int i = 0; i < 60; i++) begin
      int unsigned alphabet;
      alphabet = (i % 4 == 3) ? 0 : 2 + (i % 5);
      add_job($urandom_range(1, 300), i % 5, alphabet, job);
      job++;
      jobs++;
    end
    add_job(8400, 2, 3, job);
    job++;
    jobs++;
    add_job(8400, 0, 3, job);
    jobs++;
    total = expected.size();
    $display("== lz_table: %0d groups in %0d jobs", total, jobs);

    repeat (4) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);

    // Run back to back first, then with gaps in the advance and bubbles between jobs, and last
    // with single-bit errors in the rows
    fork
      begin
        while (groups.size() > total * 2 / 3) @(posedge clk_i);
        adv_pct    = 60;
        bubble_pct = 30;
        $display("== lz_table: advancing 60%% of cycles");
        while (groups.size() > total / 3) @(posedge clk_i);
        inj_pct = 5;
        $display("== lz_table: injecting single-bit errors");
      end
    join_none
    while (checked < total) @(posedge clk_i);
    repeat (10) @(posedge clk_i);

    $display("== lz_table: %0d groups checked, %0d with several passes, %0d stall cycles", checked,
             multi_groups, stall_cycles);
    $display("== lz_table: %0d single-bit injections, %0d corrected events", injected, corrected);
    if (multi_groups == 0) fail("no group needed a second pass");
    if (corrected == 0) fail("no injected row was read back");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Stop a hung run
  longint unsigned cycles = 0;
  always @(posedge clk_i) begin
    cycles++;
    if (cycles > 5000000) begin
      $display("TEST FAILED: no end after %0d cycles, %0d groups checked", cycles, checked);
      $finish;
    end
  end

endmodule
