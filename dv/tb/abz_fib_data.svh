// Full-alphabet data with Fibonacci-like symbol counts

// Builds a job whose first block (cut at 64 KiB) uses all 286 literal/length symbols with a
// Fibonacci chain of counts on top of 277 symbols used once. Bytes are placed token by token so
// that, under the match rules, each planned literal has no candidate and each planned match finds
// the planned source. The plan is approximate; the reference model decides the real tokens.
class abz_fib_data;
  localparam int unsigned BlockBytes = 65536;
  localparam int unsigned MaxSourceBack = 1024;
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
  int unsigned newest[int unsigned];
  bit inserted[$];
  int unsigned groups_done;
  int avoid_next;
  int unsigned last_len;
  int unsigned skipped;

  // Chain counts, smallest first; the top entry absorbs the spare bytes
  int unsigned chain[8] = '{332, 333, 700, 1083, 1888, 3133, 5304, 10300};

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
      commit(bytes, 1, source);
      avoid_next = data[source+len];
      last_len = len;
      return 1;
    end
    return 0;
  endfunction

  // Build the job: a block of exactly 64 KiB and a short tail
  function void build(ref bytes_t out);
    byte unsigned order[256];
    int unsigned literal_left[256];
    int unsigned length_left[259];
    int unsigned singles[$];
    int unsigned literals_total;
    int unsigned matches_total;
    int unsigned run;
    int unsigned next_report;
    data.delete();
    role.delete();
    newest.delete();
    lazy_source.delete();
    inserted.delete();
    groups_done = 0;
    avoid_next = -1;
    last_len = 0;
    skipped = 0;

    // Five literal values carry chain counts, the other 251 appear once at the start
    foreach (order[i]) order[i] = byte'(i);
    for (int i = 255; i > 0; i--) begin
      int j;
      byte unsigned swap;
      j = rng.range(0, i);
      swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
    for (int i = 5; i < 256; i++) begin
      if (!put_literal(order[i])) skipped++;
    end

    // Chain entries 0, 4 and 7 are matches of 6, 5 and 4 bytes, the others literals
    foreach (literal_left[i]) literal_left[i] = 0;
    foreach (length_left[i]) length_left[i] = 0;
    literal_left[order[4]] = chain[1];
    literal_left[order[3]] = chain[2];
    literal_left[order[2]] = chain[3];
    literal_left[order[1]] = chain[5];
    literal_left[order[0]] = chain[6];
    length_left[6] = chain[0];
    length_left[5] = chain[4];
    length_left[4] = chain[7];
    literals_total = chain[1] + chain[2] + chain[3] + chain[5] + chain[6];
    matches_total = chain[0] + chain[4] + chain[7];

    // One match of every other length code except 3, which comes at the block end
    for (int code = 1; code < 29; code++) begin
      if (abz_model_pkg::LenBase[code] >= 4 && abz_model_pkg::LenBase[code] <= 6) continue;
      singles.push_back(abz_model_pkg::LenBase[code]);
    end

    // Place tokens, never three literals in a row so every literal word takes in copied
    // bytes, and a literal after every long match so that a continuation read never takes
    // the candidate of a match start
    run = 0;
    next_report = 16384;
    while (data.size() < BlockBytes - 48 && literals_total + matches_total + singles.size() != 0) begin
      bit want_match;
      bit placed;
      placed = 0;
      want_match = run >= 2 || (literals_total == 0) ||
                   (matches_total + singles.size() != 0 &&
                    rng.range(0, literals_total + matches_total - 1) >= literals_total);
      if (last_len >= 9) want_match = 0;
      for (int turn = 0; turn < 2 && !placed; turn++) begin
        if (want_match && matches_total + singles.size() != 0) begin
          int unsigned len;
          int single_index;
          single_index = -1;
          if (singles.size() != 0 && data.size() > 400 && (rng.chance(3) || matches_total == 0)) begin
            single_index = rng.range(0, singles.size() - 1);
            len = singles[single_index];
          end else if (matches_total != 0) begin
            int unsigned pick;
            pick = rng.range(0, matches_total - 1);
            len = pick < length_left[4] ? 4 : pick < length_left[4] + length_left[5] ? 5 : 6;
          end else begin
            len = 0;
          end
          if (len != 0 && data.size() + len <= BlockBytes - 40 && put_match(len, 80)) begin
            placed = 1;
            run = 0;
            if (single_index >= 0) singles.delete(single_index);
            else begin
              length_left[len]--;
              matches_total--;
            end
          end
        end else if (!want_match && literals_total != 0) begin
          for (int t = 0; t < 6 && !placed; t++) begin
            int unsigned pick;
            int unsigned value;
            pick = rng.range(0, literals_total - 1);
            value = 0;
            while (pick >= literal_left[value]) begin
              pick -= literal_left[value];
              value++;
            end
            if (put_literal(byte'(value))) begin
              placed = 1;
              run++;
              literal_left[value]--;
              literals_total--;
            end
          end
        end
        want_match = !want_match;
      end

      // Neither kind fits here: spend one byte of a value used once
      if (!placed) begin
        for (int t = 0; t < 20 && !placed; t++) placed = put_literal(order[rng.range(5, 255)]);
        if (!placed) begin
          byte_q_t bytes;
          bytes.push_back(rng.byte_val());
          commit(bytes, 0, 0);
          avoid_next = -1;
          last_len = 0;
        end
        run++;
        skipped++;
      end
      if (data.size() >= next_report) begin
        abz_info($sformatf("fibonacci data: %0d bytes, %0d literals and %0d matches left, %0d fillers", data.size(),
                           literals_total, matches_total + singles.size(), skipped));
        next_report += 16384;
      end
    end
    skipped += literals_total + matches_total + singles.size();

    // Literals up to lane 5 of the last group, then the one match of length 3
    while (data.size() < BlockBytes - 3) begin
      bit placed;
      placed = 0;
      for (int t = 0; t < 200 && !placed; t++) placed = put_literal(t < 100 ? order[rng.range(0, 4)] : rng.byte_val());
      if (!placed) begin
        byte_q_t bytes;
        bytes.push_back(rng.byte_val());
        commit(bytes, 0, 0);
        skipped++;
      end
    end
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
      if (!placed) skipped++;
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
endclass
