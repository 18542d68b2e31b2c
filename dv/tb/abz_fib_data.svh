// Full-alphabet data with Fibonacci-like symbol counts

// Builds a job whose first block (cut at 64 KiB) uses all 286 literal/length symbols: a Fibonacci
// chain of counts (1, 1, 2, 3, 5, 8, 13, 21, 34) on the end-of-block symbol and the longest length
// codes, under 277 symbols of about 30 to 150 each. Bytes are placed token by token so that, under
// the match rules, each planned literal has no candidate and each planned match finds its source.
// The plan is approximate; the reference model decides the real tokens.
class abz_fib_data;
  localparam int unsigned BlockBytes = 65536;
  localparam int unsigned MaxSourceBack = 4096;
  localparam int unsigned Window = 16384;

  typedef enum {
    RoleCovered,
    RoleLiteral,
    RoleStart,
    RoleLazy
  } role_e;

  abz_rng rng;
  byte unsigned data[$];
  role_e role[$];
  int unsigned lazy_source[int unsigned];
  int unsigned planned_len[int unsigned];
  int unsigned newest[int unsigned];
  bit inserted[$];
  int unsigned groups_done;
  int avoid_next;
  int unsigned last_len;
  int unsigned skipped;

  // Counts of length codes 285 down to 279, a Fibonacci chain under the end-of-block symbol and
  // the match of 3 (both used once). Codes 258 to 278 and the literals sit well above it.
  int unsigned chain[7] = '{2, 3, 5, 8, 13, 21, 34};
  localparam int unsigned SpreadMatches = 30;

  function new(abz_rng rng);
    this.rng = rng;
  endfunction

  // Four bytes from a position as the hash rule reads them
  function int unsigned gram(int unsigned pos, const ref byte unsigned tail[$]);
    int unsigned x;
    x = 0;
    for (int k = 0; k < 4; k++) begin
      int unsigned at;
      at = pos + k;
      x |= 32'(at < data.size() ? data[at] : tail[at-data.size()]) << (8 * k);
    end
    return x;
  endfunction

  function int unsigned row_of(int unsigned x, output int unsigned bank);
    int unsigned row;
    int unsigned tag;
    abz_model_pkg::abz_lz_model::hash(x, bank, row, tag);
    return bank * 1024 + row;
  endfunction

  // Served and inserted flags of every group whose four-byte words are all known
  function void close_groups();
    while (8 * groups_done + 11 <= data.size()) begin
      byte_q_t empty;
      int claim[16];
      int unsigned rows[8];
      bit served[8];
      foreach (claim[b]) claim[b] = -1;
      for (int lane = 0; lane < 8; lane++) begin
        int unsigned bank;
        rows[lane] = row_of(gram(8 * groups_done + lane, empty), bank);
        if (claim[bank] < 0) claim[bank] = rows[lane];
        served[lane] = claim[bank] == rows[lane];
      end
      for (int lane = 0; lane < 8; lane++) begin
        bit highest;
        highest = served[lane];
        for (int upper = lane + 1; upper < 8; upper++) if (served[upper] && rows[upper] == rows[lane]) highest = 0;
        inserted.push_back(highest);
      end
      groups_done++;
    end
  endfunction

  // Check bytes before placing them: fresh words at literals, the planned candidate at a
  // start and at the position after it, and a bank for the start that no lower lane took
  function bit fits(const ref byte unsigned bytes[$], input bit is_match, input int unsigned source);
    int unsigned pos;
    int unsigned first;
    pos = data.size();
    first = pos >= 3 ? pos - 3 : 0;
    for (int unsigned q = first; q + 4 <= pos + bytes.size(); q++) begin
      role_e at_role;
      int unsigned x;
      bit seen;
      x = gram(q, bytes);
      seen = newest.exists(x) && q - newest[x] <= Window;
      if (q < pos) at_role = role[q];
      else if (!is_match) at_role = RoleLiteral;
      else at_role = q == pos ? RoleStart : q == pos + 1 ? RoleLazy : RoleCovered;
      case (at_role)
        RoleLiteral: if (seen) return 0;
        RoleLazy: if (seen && newest[x] != (q < pos ? lazy_source[q] : source + 1)) return 0;
        default: ;
      endcase
    end
    if (is_match) begin
      int claim[16];
      int unsigned bank;
      int unsigned row;
      foreach (claim[b]) claim[b] = -1;
      for (int unsigned q = pos & ~32'd7; q < pos; q++) begin
        int unsigned lane_bank;
        int unsigned lane_row;
        lane_row = row_of(gram(q, bytes), lane_bank);
        if (claim[lane_bank] < 0) claim[lane_bank] = lane_row;
      end
      row = row_of(gram(pos, bytes), bank);
      if (claim[bank] >= 0 && claim[bank] != row) return 0;
    end
    return 1;
  endfunction

  function void commit(const ref byte unsigned bytes[$], input bit is_match, input int unsigned source);
    int unsigned pos;
    byte_q_t empty;
    pos = data.size();
    foreach (bytes[i]) begin
      data.push_back(bytes[i]);
      if (!is_match) role.push_back(RoleLiteral);
      else if (i == 0) role.push_back(RoleStart);
      else if (i == 1) role.push_back(RoleLazy);
      else role.push_back(RoleCovered);
    end
    if (is_match) lazy_source[pos+1] = source + 1;
    for (int unsigned q = pos >= 3 ? pos - 3 : 0; q + 4 <= data.size(); q++) newest[gram(q, empty)] = q;
    close_groups();
  endfunction

  function bit is_newest(int unsigned pos);
    byte_q_t empty;
    int unsigned x;
    x = gram(pos, empty);
    return newest.exists(x) && newest[x] == pos;
  endfunction

  // A literal of the given value, if its word stays fresh
  function bit put_literal(byte unsigned value);
    byte_q_t bytes;
    if (avoid_next == int'(value)) return 0;
    bytes.push_back(value);
    if (!fits(bytes, 0, 0)) return 0;
    commit(bytes, 0, 0);
    avoid_next = -1;
    last_len = 0;
    return 1;
  endfunction

  // A match of the given length from a recent source that the hash rows still hold
  function bit put_match(int unsigned len, int unsigned tries = 300);
    int unsigned pos;
    pos = data.size();
    if (pos < len + 16) return 0;
    for (int t = 0; t < tries; t++) begin
      int unsigned source;
      int unsigned lowest;
      byte_q_t bytes;
      byte_q_t empty;
      lowest = pos > MaxSourceBack ? pos - MaxSourceBack : 0;
      source = rng.range(lowest, pos - len - 1);
      if (source / 8 >= groups_done || source / 8 >= pos / 8) continue;
      if (!inserted[source] || !is_newest(source)) continue;
      if (avoid_next == int'(data[source])) continue;
      for (int k = 0; k < len; k++) bytes.push_back(data[source+k]);
      if (!fits(bytes, 1, source)) continue;
      planned_len[pos] = len;
      commit(bytes, 1, source);
      avoid_next = data[source+len];
      last_len = len;
      return 1;
    end
    return 0;
  endfunction

  // Build the job: a block of exactly 64 KiB and a short tail
  function void build(ref bytes_t out);
    int unsigned planned[$];
    int unsigned match_bytes;
    int unsigned next_report;
    data.delete();
    role.delete();
    newest.delete();
    lazy_source.delete();
    planned_len.delete();
    inserted.delete();
    groups_done = 0;
    avoid_next = -1;
    last_len = 0;
    skipped = 0;

    // Length codes 258 to 278 about 45 times each, 279 to 285 on the chain
    for (int code = 1; code < 29; code++) begin
      int unsigned count;
      // Take the middle of each code's range, so a match that ends one byte early keeps its code
      count = code + 257 < 279 ? SpreadMatches : chain[285-code-257];
      repeat (count) planned.push_back(abz_model_pkg::LenBase[code] + ((1 << abz_model_pkg::LenExtra[code]) - 1) / 2);
    end
    for (int i = planned.size() - 1; i > 0; i--) begin
      int j;
      int unsigned swap;
      j = rng.range(0, i);
      swap = planned[i];
      planned[i] = planned[j];
      planned[j] = swap;
    end
    match_bytes = 0;
    foreach (planned[i]) match_bytes += planned[i];

    // Random literals between the matches, at least one after each match so that a
    // continuation read never takes the candidate of a match start
    while (data.size() < 512) void'(put_random_literal());
    next_report = 16384;
    while (planned.size() != 0 && data.size() < BlockBytes - 300) begin
      int unsigned gap;
      int unsigned literal_bytes;
      literal_bytes = BlockBytes - 300 - data.size() > match_bytes ? BlockBytes - 300 - data.size() - match_bytes : 0;
      gap = 1 + rng.range(0, 2 * literal_bytes / planned.size());
      repeat (gap) void'(put_random_literal());

      // A long match at lane 7 would lose to the next position, whose candidate length is not
      // capped at 9, so it starts one byte later
      if (planned[0] >= 10 && data.size() % 8 == 7) void'(put_random_literal());
      if (put_match(planned[0], 400)) begin
        match_bytes -= planned[0];
        void'(planned.pop_front());
      end else begin
        // Try this one again later, behind the others
        planned.push_back(planned.pop_front());
        skipped++;
        if (skipped > 20000) break;
      end
      if (data.size() >= next_report) begin
        abz_info($sformatf("fibonacci data: %0d bytes, %0d matches left", data.size(), planned.size()));
        next_report += 16384;
      end
    end
    if (planned.size() != 0) abz_info($sformatf("fibonacci data: %0d planned matches not placed", planned.size()));

    // Literals up to lane 5 of the last group, then the one match of 3
    while (data.size() < BlockBytes - 3) void'(put_random_literal());
    begin
      bit placed;
      placed = 0;
      for (int t = 0; t < 4000 && !placed; t++) begin
        int unsigned source;
        byte_q_t bytes;
        source = rng.range(data.size() - MaxSourceBack, data.size() - 8);
        if (!inserted[source] || !is_newest(source)) continue;
        if (avoid_next == int'(data[source])) continue;
        for (int k = 0; k < 4; k++) bytes.push_back(data[source+k]);
        if (!fits(bytes, 1, source)) continue;
        commit(bytes, 1, source);
        placed = 1;
      end
      if (!placed) abz_info("fibonacci data: no source for the match of 3");
    end

    // A short second block of fresh bytes
    repeat (96) begin
      byte_q_t bytes;
      bytes.push_back(rng.byte_val());
      commit(bytes, 0, 0);
    end
    out = new[data.size()];
    foreach (out[i]) out[i] = data[i];
  endfunction

  // A random literal whose word stays fresh, or any byte after many tries
  function bit put_random_literal();
    for (int t = 0; t < 50; t++) begin
      if (put_literal(rng.byte_val())) return 1;
    end
    begin
      byte_q_t bytes;
      bytes.push_back(rng.byte_val());
      commit(bytes, 0, 0);
      avoid_next = -1;
      last_len = 0;
    end
    return 0;
  endfunction
endclass
