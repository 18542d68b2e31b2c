// Match finder model

class abz_lz_model;

  localparam int unsigned NumRows = HashBanks * HashRows;
  localparam int unsigned MaxCandDist = 16384;
  localparam int unsigned BlockMaxGroups = BlockMaxBytes / Lanes;

  // Hash rows; a way is valid when its generation equals the current job
  protected int unsigned way_pos[NumRows][HashWays];
  protected int unsigned way_tag[NumRows][HashWays];
  protected int unsigned way_gen[NumRows][HashWays];
  protected int unsigned job_gen = 0;

  // Job being matched, the dictionary ahead of the data in seq
  protected byte unsigned seq[];
  protected int unsigned origin;
  protected int unsigned n;
  protected int unsigned num_groups;
  protected int unsigned block_first_group;
  protected int unsigned block_starts[$];

  // Chain depth of a deep job (0 in the fast mode), the job's first position and the link of
  // every position (0 for none)
  protected int unsigned depth;
  protected int first_pos;
  protected int unsigned links[];

  // Match count of the block cut; a testbench lowers it together with the RTL parameter
  int unsigned cut_matches = 16373;

  // File descriptor for a per-group trace of candidate lengths, 0 for none
  int trace_fd = 0;

  // Statistics of the last job
  int unsigned hashed_positions;
  int unsigned lost_positions;
  int unsigned continuation_groups;
  int unsigned match_count;
  int unsigned walk_steps;  // longest walk of each data group, summed

  // Rule events over every job since construction, for coverage
  int unsigned events[string];

  // Hash the four bytes from one position, first byte in the low bits
  static function void hash(input bit [31:0] x, output int unsigned bank, output int unsigned row,
                            output int unsigned tag);
    bit [31:0] m;
    m    = x * 32'h9E3779B1;
    bank = 32'(m[31:28]);
    row  = 32'(m[27:18]);
    tag  = 32'(m[17:10] ^ x[31:24]);
  endfunction

  protected function void note(string name);
    if (!events.exists(name)) events[name] = 0;
    events[name]++;
  endfunction

  // Matches of the current block that start before position limit
  protected function int unsigned starts_before(longint limit);
    int unsigned count = 0;
    for (int i = block_starts.size() - 1; i >= 0; i--) begin
      if (longint'(block_starts[i]) < limit) begin
        count = i + 1;
        break;
      end
    end
    return count;
  endfunction

  // Whether the current block ends after group h
  protected function bit block_ends_after(int unsigned h);
    if (h + 1 >= num_groups) return 1;
    if (h - block_first_group + 1 >= BlockMaxGroups) return 1;
    return starts_before(8 * (longint'(h) - 2)) >= cut_matches;
  endfunction

  // Byte at position p, negative in the dictionary
  protected function byte unsigned at(int unsigned p);
    return seq[origin+p];
  endfunction

  // Hash the lanes of the group at base, from lane first, and claim one row per bank
  protected function void claim_rows(
      input int base, input int unsigned first, output int unsigned lane_bank[Lanes],
      output int unsigned lane_row[Lanes], output int unsigned lane_tag[Lanes],
      output bit lane_served[Lanes], output int unsigned bank_row[HashBanks],
      output int bank_insert[HashBanks]);
    bit bank_claimed[HashBanks];

    foreach (bank_claimed[b]) begin
      bank_claimed[b] = 0;
      bank_row[b]     = 0;
      bank_insert[b]  = -1;
    end
    for (int unsigned i = 0; i < Lanes; i++) begin
      int p = base + int'(i);
      lane_bank[i]   = 0;
      lane_row[i]    = 0;
      lane_tag[i]    = 0;
      lane_served[i] = 0;
      if (i < first || longint'(p) + 4 > longint'(n)) continue;
      hashed_positions++;
      hash({at(p + 3), at(p + 2), at(p + 1), at(p)}, lane_bank[i], lane_row[i], lane_tag[i]);
      if (!bank_claimed[lane_bank[i]]) begin
        bank_claimed[lane_bank[i]] = 1;
        bank_row[lane_bank[i]]     = lane_row[i];
      end
      lane_served[i] = (bank_row[lane_bank[i]] == lane_row[i]);
      if (lane_served[i] && bank_insert[lane_bank[i]] >= 0) note("shared row");
      if (lane_served[i]) begin
        bank_insert[lane_bank[i]] = i;
      end else begin
        lost_positions++;
        note("lost position");
      end
    end
  endfunction

  // Insert the highest served position of each row
  protected function void insert_rows(input int base, input int unsigned bank_row[HashBanks],
                                      input int bank_insert[HashBanks],
                                      input int unsigned lane_tag[Lanes]);
    foreach (bank_insert[b]) begin
      int unsigned index;
      if (bank_insert[b] < 0) continue;
      index             = b * HashRows + bank_row[b];
      way_pos[index][1] = way_pos[index][0];
      way_tag[index][1] = way_tag[index][0];
      way_gen[index][1] = way_gen[index][0];
      way_pos[index][0] = 32'(16'(base + bank_insert[b]));
      way_tag[index][0] = lane_tag[bank_insert[b]];
      way_gen[index][0] = job_gen;
    end
  endfunction

  // Serve every hashed lane of a deep group and give each its link
  protected function void link_lanes(input int base, input int unsigned first,
                                     output bit lane_hashed[Lanes],
                                     output int unsigned lane_index[Lanes],
                                     output int unsigned lane_tag[Lanes]);
    for (int unsigned i = 0; i < Lanes; i++) begin
      int          p = base + int'(i);
      int unsigned bank;
      int unsigned row;
      int unsigned link = 0;

      lane_hashed[i] = 0;
      lane_index[i]  = 0;
      lane_tag[i]    = 0;
      if (i < first || longint'(p) + 4 > longint'(n)) continue;
      hashed_positions++;
      hash({at(p + 3), at(p + 2), at(p + 1), at(p)}, bank, row, lane_tag[i]);
      lane_hashed[i] = 1;
      lane_index[i]  = bank * HashRows + row;

      // Link to the highest lower lane on the row, else to way 0 as earlier groups left it
      for (int lower = int'(i) - 1; lower >= int'(first); lower--) begin
        if (lane_hashed[lower] && lane_index[lower] == lane_index[i]) begin
          link = i - lower;
          note("deep link within the group");
          break;
        end
        if (lane_hashed[lower] && lane_index[lower] / HashRows == bank) note("deep bank conflict");
      end
      if (link == 0 && way_gen[lane_index[i]][0] == job_gen) begin
        link = 32'(16'(p - int'(way_pos[lane_index[i]][0])));
        if (link == 0) note("deep link 64 KiB old");
        else if (link > DeepMaxDist) note("deep link over 16,368");
        else note("deep link from way 0");
      end
      if (link > DeepMaxDist) link = 0;
      links[origin+p] = link;
    end
  endfunction

  // Insert the highest lane of each row that a deep group uses
  protected function void insert_lanes(input int base, input bit lane_hashed[Lanes],
                                       input int unsigned lane_index[Lanes],
                                       input int unsigned lane_tag[Lanes]);
    for (int unsigned i = 0; i < Lanes; i++) begin
      bit highest = lane_hashed[i];
      for (int unsigned upper = i + 1; upper < Lanes; upper++)
        if (lane_hashed[upper] && lane_index[upper] == lane_index[i]) highest = 0;
      if (!highest) continue;
      way_pos[lane_index[i]][1] = way_pos[lane_index[i]][0];
      way_tag[lane_index[i]][1] = way_tag[lane_index[i]][0];
      way_gen[lane_index[i]][1] = way_gen[lane_index[i]][0];
      way_pos[lane_index[i]][0] = 32'(16'(base + int'(i)));
      way_tag[lane_index[i]][0] = lane_tag[i];
      way_gen[lane_index[i]][0] = job_gen;
    end
  endfunction

  // Walk the chain of position p from way 0 of its row, comparing up to bound bytes
  protected function void walk(input int p, input int unsigned index, input int unsigned tag,
                               input int unsigned bound, output int unsigned best,
                               output int unsigned best_dist, output int unsigned steps);
    int unsigned d;
    int unsigned step;

    best      = 0;
    best_dist = 0;
    steps     = 0;
    if (way_gen[index][0] != job_gen) return;
    d = 32'(16'(p - int'(way_pos[index][0])));
    for (step = 1; step <= depth; step++) begin
      int c;
      if (d == 0 || d > DeepMaxDist || p - int'(d) < first_pos) begin
        note((step == 1) ? "deep walk without a start" : "deep walk ended by distance");
        return;
      end
      c = p - int'(d);
      steps = step;

      // Compare unless way 0's tag differs
      if (step > 1 || way_tag[index][0] == tag) begin
        int unsigned len = 0;
        while (len < bound && at(c + int'(len)) == at(p + int'(len))) len++;
        if (len > best) begin
          if (step > 1 && best >= MinMatch) note("deep longer candidate further back");
          best      = len;
          best_dist = d;
        end else if (len == best && len >= MinMatch) begin
          note("deep tie kept at the nearer candidate");
        end
        if (len == bound) begin
          note("deep walk ended by a full compare");
          return;
        end
      end else begin
        note("deep way 0 tag differs");
      end

      // Follow the link of the candidate
      if (links[origin+c] == 0) begin
        note("deep walk ended without a link");
        return;
      end
      d += links[origin+c];
    end
    note("deep walk ended at the depth");
  endfunction

  // Find matches and cut blocks. A dictionary is primed ahead of the data: it ends at position
  // -1, its groups are hashed and inserted as data groups are, and its pad lanes are idle. A
  // non-zero effort runs the deep mode, which serves every hashed position and walks its chain.
  function void run(input byte unsigned data[], ref abz_lz_tok_t toks[$],
                    ref int unsigned block_ends[$], input byte unsigned dict[] = {},
                    input int unsigned effort = 0);
    // Selection state carried between groups
    bit          open_valid = 0;
    int unsigned open_start = 0;
    int unsigned open_dist = 0;
    int unsigned open_len = 0;
    int unsigned open_next = 0;
    bit          defer_valid = 0;
    int unsigned defer_pos = 0;
    int unsigned defer_len = 0;
    int unsigned defer_dist = 0;
    bit          defer_full = 0;
    int unsigned cursor = 0;
    bit          continuation    [];

    int unsigned dict_groups = (dict.size() + Lanes - 1) / Lanes;
    int unsigned pad = Lanes * dict_groups - dict.size();

    if (effort > EffortMax) begin
      $error("abz_lz_model: effort %0d is over %0d", effort, EffortMax);
      effort = EffortMax;
    end
    depth = (effort == 0) ? 0 : 2 << effort;

    toks.delete();
    block_ends.delete();
    origin = dict.size();
    seq    = new[origin + data.size()];
    foreach (dict[i]) seq[i] = dict[i];
    foreach (data[i]) seq[origin+i] = data[i];
    n                 = data.size();
    num_groups        = (n == 0) ? 1 : (n + 7) / 8;
    block_first_group = 0;
    block_starts.delete();
    job_gen++;
    hashed_positions    = 0;
    lost_positions      = 0;
    continuation_groups = 0;
    match_count         = 0;
    walk_steps         = 0;
    first_pos           = -int'(origin);
    links               = new[origin + data.size()];
    continuation        = new[num_groups + 2];
    foreach (continuation[i]) continuation[i] = 0;

    // Prime the rows with the dictionary groups
    for (int unsigned h = 0; h < dict_groups; h++) begin
      int          base = -Lanes * int'(dict_groups - h);
      int unsigned lane_bank  [    Lanes];
      int unsigned lane_row   [    Lanes];
      int unsigned lane_tag   [    Lanes];
      bit          lane_served[    Lanes];
      int unsigned bank_row   [HashBanks];
      int          bank_insert[HashBanks];

      bit          lane_hashed[    Lanes];
      int unsigned lane_index [    Lanes];

      if (depth != 0) begin
        link_lanes(base, (h == 0) ? pad : 0, lane_hashed, lane_index, lane_tag);
        insert_lanes(base, lane_hashed, lane_index, lane_tag);
      end else begin
        claim_rows(base, (h == 0) ? pad : 0, lane_bank, lane_row, lane_tag, lane_served,
                   bank_row, bank_insert);
        insert_rows(base, bank_row, bank_insert, lane_tag);
      end
      if (trace_fd != 0) $fwrite(trace_fd, "G %0d dictionary\n", base / Lanes);
    end

    for (int unsigned g = 0; g < num_groups; g++) begin
      int unsigned base = 8 * g;
      bit          end_after;
      bit          next_last;
      int unsigned limit;
      int unsigned cand_len     [Lanes + 1];
      int unsigned cand_dist    [Lanes + 1];
      int unsigned lane_bank    [    Lanes];
      int unsigned lane_row     [    Lanes];
      int unsigned lane_tag     [    Lanes];
      bit          lane_served  [    Lanes];
      int unsigned bank_row     [HashBanks];
      int          bank_insert  [HashBanks];
      bit          lane_hashed  [    Lanes];
      int unsigned lane_index   [    Lanes];

      // Block limits seen by this group
      end_after = block_ends_after(g);
      next_last = !end_after && block_ends_after(g + 1);
      limit     = end_after ? base + 8 : base + 16;
      if (limit > n) limit = n;
      if (continuation[g]) begin
        continuation_groups++;
        note("continuation read");
      end

      for (int unsigned i = 0; i <= Lanes; i++) begin
        cand_len[i]  = 0;
        cand_dist[i] = 0;
      end

      // Link every hashed lane, walk the chains of the data lanes and insert
      if (depth != 0) begin
        int unsigned longest = 0;
        link_lanes(int'(base), 0, lane_hashed, lane_index, lane_tag);
        for (int unsigned i = 0; i < Lanes; i++) begin
          int unsigned steps;
          if (!lane_hashed[i]) continue;
          if (i == 0 && continuation[g]) begin
            note("deep lane 0 reads the continuation");
            continue;
          end
          walk(int'(base + i), lane_index[i], lane_tag[i], limit - (base + i), cand_len[i],
               cand_dist[i], steps);
          if (steps > longest) longest = steps;
        end
        walk_steps += longest;
        insert_lanes(int'(base), lane_hashed, lane_index, lane_tag);
      end

      // Claim one row per bank, lowest position first
      if (depth == 0)
        claim_rows(int'(base), 0, lane_bank, lane_row, lane_tag, lane_served, bank_row,
                   bank_insert);

      // Look up candidates in the rows as left by earlier groups
      for (int unsigned i = 0; i < Lanes && depth == 0; i++) begin
        int unsigned p = base + i;
        int unsigned index;
        if (!lane_served[i] || (i == 0 && continuation[g])) continue;
        index = lane_bank[i] * HashRows + lane_row[i];
        for (int unsigned w = 0; w < HashWays; w++) begin
          int unsigned d;
          if (way_gen[index][w] != job_gen || way_tag[index][w] != lane_tag[i]) continue;
          d = 32'(16'(p - way_pos[index][w]));
          if (d == 0) note("row entry 64 KiB old");
          if (d < 1 || d > MaxCandDist) continue;
          if (w == 1) note("candidate from way 1");
          cand_dist[i] = d;
          while (p + cand_len[i] < limit && at(p - d + cand_len[i]) == at(p + cand_len[i])) begin
            cand_len[i]++;
          end
          break;
        end
      end

      // Insert the highest served position of each row
      if (depth == 0) insert_rows(int'(base), bank_row, bank_insert, lane_tag);

      // Trace the candidate lengths
      if (trace_fd != 0) begin
        $fwrite(trace_fd, "G %0d cont %0d L", g, continuation[g]);
        for (int unsigned i = 0; i < Lanes; i++)
        $fwrite(trace_fd, " %0d/%0d", cand_len[i], cand_dist[i]);
        $fwrite(trace_fd, "\n");
      end

      // Extend the open match
      if (open_valid && open_next == g) begin
        int unsigned stop = (limit < open_start + MaxMatch) ? limit : open_start + MaxMatch;
        int unsigned k = 0;
        while (base + k < stop && at(base + k - open_dist) == at(base + k)) k++;
        open_len += k;
        if (k == 16 && open_len < MaxMatch && !next_last) begin
          open_next = g + 2;
          note("open match extended");
        end else begin
          if (open_len == MaxMatch) note("open match closed at 258");
          else if (k == 16 || limit < base + 16) note("open match closed at a block end");
          else note("open match closed by compare");
          push_match(toks, open_start, open_len, open_dist);
          open_valid = 0;
          cursor     = base + k;
        end
      end

      // Resolve a match deferred from the last lane of the previous group
      if (defer_valid) begin
        defer_valid = 0;
        if (cand_len[0] > defer_len) begin
          note("deferred match replaced");
          push_literal(toks, defer_pos);
          take(toks, base, cand_len[0], cand_dist[0], g, end_after, next_last, cursor, open_valid,
               open_start, open_len, open_dist, open_next);
        end else begin
          note(defer_full ? "full deferred match taken" : "deferred match taken");
          take(toks, defer_pos, defer_len, defer_dist, g - 1, 0, !defer_full, cursor, open_valid,
               open_start, open_len, open_dist, open_next);
        end
      end

      // Walk the group
      while (!open_valid && cursor < base + 8 && cursor < n) begin
        int unsigned i = cursor - base;
        if (cand_len[i] < MinMatch) begin
          push_literal(toks, cursor);
          cursor++;
        end else if (i == Lanes - 1) begin
          defer_valid = 1;
          defer_pos   = cursor;
          defer_len   = cand_len[i];
          defer_dist  = cand_dist[i];
          defer_full  = (cand_len[i] == 9) && !end_after && !next_last;
          break;
        end else if (cand_len[i+1] > cand_len[i]) begin
          note("lazy step");
          push_literal(toks, cursor);
          take(toks, cursor + 1, cand_len[i+1], cand_dist[i+1], g, end_after, next_last, cursor,
               open_valid, open_start, open_len, open_dist, open_next);
        end else begin
          take(toks, cursor, cand_len[i], cand_dist[i], g, end_after, next_last, cursor, open_valid,
               open_start, open_len, open_dist, open_next);
        end
      end

      // Schedule the continuation read of group g + 2
      continuation[g+2] = (open_valid && open_next == g + 2) || (defer_valid && defer_full);

      // Cut the block
      if (end_after) begin
        if (g + 1 < num_groups) begin
          if (g - block_first_group + 1 >= BlockMaxGroups) note("block cut at 64 KiB");
          else note("block cut on the match count");
        end
        block_ends.push_back((base + 8 < n) ? base + 8 : n);
        block_first_group = g + 1;
        block_starts.delete();
      end
    end

    if (open_valid || defer_valid) $error("abz_lz_model: match left open at the end of the job");
  endfunction

  // Take a match at q of group g: open it if it is full, otherwise emit it
  protected function void take(
      ref abz_lz_tok_t toks[$], input int unsigned q, input int unsigned len,
      input int unsigned distance, input int unsigned g, input bit end_after, input bit next_last,
      ref int unsigned cursor, ref bit open_valid, ref int unsigned open_start,
      ref int unsigned open_len, ref int unsigned open_dist, ref int unsigned open_next);
    block_starts.push_back(q);
    match_count++;
    if (len == 8 * g + 16 - q && !end_after && !next_last) begin
      open_valid = 1;
      open_start = q;
      open_len   = len;
      open_dist  = distance;
      open_next  = g + 2;
      cursor     = 8 * g + 16;
    end else begin
      push_match(toks, q, len, distance);
      cursor = q + len;
    end
  endfunction

  protected function void push_literal(ref abz_lz_tok_t toks[$], input int unsigned p);
    abz_lz_tok_t tok;
    tok.pos      = p;
    tok.len      = 0;
    tok.distance = 0;
    toks.push_back(tok);
  endfunction

  protected function void push_match(ref abz_lz_tok_t toks[$], input int unsigned p,
                                     input int unsigned len, input int unsigned distance);
    abz_lz_tok_t tok;
    tok.pos      = p;
    tok.len      = len;
    tok.distance = distance;
    toks.push_back(tok);
  endfunction

  // Check tokens against the limits every match finder output must meet
  static function void check_tokens(input byte unsigned data[], input abz_lz_tok_t tokens[$],
                                    input int unsigned ends[$], ref string errors[$],
                                    input byte unsigned dict[] = {});
    int unsigned pos = 0;
    int unsigned block = 0;
    int unsigned block_matches = 0;
    int unsigned group_starts      [int unsigned];

    if (ends.size() == 0 || ends[$] != data.size()) begin
      errors.push_back("block ends do not finish at the end of the job");
      return;
    end
    foreach (tokens[t]) begin
      abz_lz_tok_t tok = tokens[t];
      if (tok.pos != pos) begin
        errors.push_back($sformatf("token %0d at %0d, expected %0d", t, tok.pos, pos));
        return;
      end
      while (block < ends.size() && pos >= ends[block]) begin
        block_matches = 0;
        block++;
      end
      if (tok.len != 0) begin
        if (tok.len < MinMatch || tok.len > MaxMatch || tok.distance < 1
            || tok.distance > MaxCandDist || tok.distance > tok.pos + dict.size()) begin
          errors.push_back(
              $sformatf("match at %0d has length %0d distance %0d", tok.pos, tok.len, tok.distance
              ));
          return;
        end
        if (tok.pos + tok.len > ends[block]) begin
          errors.push_back($sformatf(
                           "match at %0d runs past the block end %0d", tok.pos, ends[block]));
          return;
        end
        for (int unsigned k = 0; k < tok.len; k++) begin
          longint from = longint'(tok.pos) + longint'(k) - longint'(tok.distance);
          byte unsigned earlier = (from < 0) ? dict[dict.size()+from] : data[from];
          if (data[tok.pos+k] != earlier) begin
            errors.push_back($sformatf("match at %0d differs at byte %0d", tok.pos, k));
            return;
          end
        end
        block_matches++;
        if (block_matches > BlockMaxTokens) begin
          errors.push_back(
              $sformatf("block ending at %0d holds over %0d matches", ends[block], BlockMaxTokens));
          return;
        end
        if (!group_starts.exists(tok.pos / Lanes)) group_starts[tok.pos/Lanes] = 0;
        group_starts[tok.pos/Lanes]++;
        if (group_starts[tok.pos/Lanes] > MaxMatchStarts) begin
          errors.push_back(
              $sformatf("group %0d holds over %0d match starts", tok.pos / Lanes, MaxMatchStarts));
          return;
        end
        pos += tok.len;
      end else begin
        pos++;
      end
    end
    if (pos != data.size())
      errors.push_back($sformatf("tokens cover %0d of %0d bytes", pos, data.size()));
    for (int unsigned b = 0; b < ends.size(); b++) begin
      int unsigned start = (b == 0) ? 0 : ends[b-1];
      if (ends[b] - start > BlockMaxBytes || (ends[b] <= start && data.size() != 0)
          || (b + 1 < ends.size() && ends[b] % Lanes != 0))
        errors.push_back($sformatf("block %0d spans %0d to %0d", b, start, ends[b]));
    end
  endfunction

  // Turn tokens into the match finder's group transfers
  static function void to_groups(input byte unsigned data[], input abz_lz_tok_t tokens[$],
                                 input int unsigned ends[$], input tag_t tag,
                                 ref lz_group_t groups[$]);
    int unsigned num = (data.size() == 0) ? 1 : (data.size() + 7) / 8;
    int unsigned block = 0;
    int unsigned t = 0;
    groups.delete();
    for (int unsigned g = 0; g < num; g++) begin
      lz_group_t   grp;
      int unsigned slot = 0;
      grp     = '0;
      grp.tag = tag;
      for (int unsigned i = 0; i < Lanes && 8 * g + i < data.size(); i++) begin
        grp.bytes[8*i+:8] = data[8*g+i];
        grp.nbytes++;
      end
      while (t < tokens.size() && tokens[t].pos < 8 * g + 8) begin
        int unsigned lane = tokens[t].pos - 8 * g;
        if (tokens[t].len == 0) begin
          grp.lit_mask[lane] = 1'b1;
        end else if (slot < MaxMatchStarts) begin
          grp.starts[slot].valid    = 1'b1;
          grp.starts[slot].lane     = LaneW'(lane);
          grp.starts[slot].len      = MatchLenW'(tokens[t].len);
          grp.starts[slot].distance = MatchDistW'(tokens[t].distance);
          slot++;
        end
        t++;
      end
      while (block < ends.size() && ends[block] <= 8 * g) block++;
      grp.job_last   = (g == num - 1);
      grp.block_last = grp.job_last || (block < ends.size() && ends[block] <= 8 * g + 8);
      grp.err        = ErrNone;
      groups.push_back(grp);
    end
  endfunction

endclass
