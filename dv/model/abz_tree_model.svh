// Huffman tree and header model

class abz_tree_model;

  // Results of the last header() call
  int unsigned hdr_bits;
  int unsigned hlit;
  int unsigned hdist;
  int unsigned hclen;
  int unsigned cl_len[19];
  int unsigned max_depth_seen;
  bit limited;
  int unsigned limited_codes = 0;

  // Results of the last block() call, as the code bank holds them
  int unsigned block_ll_len[286];
  int unsigned block_dist_len[30];
  code_t ll_entry[286];
  code_t dist_entry[30];
  bit [HdrWordW-1:0] hdr_words[$];
  int unsigned fixed_bits;
  int unsigned dyn_bits;

  // Merge node with stored children, kept apart from the hardware's replay on purpose
  typedef struct {
    longint unsigned key;
    int unsigned weight;
    int unsigned depth;
    int left;
    int right;
    int symbol;
  } node_t;

  static function longint unsigned make_key(int unsigned weight, int unsigned depth,
                                            int unsigned symbol);
    return (longint'(weight) << 14) | (longint'(depth) << 9) | longint'(symbol);
  endfunction

  // Code lengths of one alphabet under the tree rule and the length limit
  function void lengths(input int unsigned freq[], input int unsigned limit,
                        ref int unsigned lens[]);
    int unsigned used      [ $];
    node_t       nodes     [ $];
    int          leaf_queue[ $];
    int          node_queue[ $];
    int unsigned depth     [];
    int unsigned bl_count  [];
    int unsigned n;
    int unsigned rank;
    int          pending   [ $];
    longint      excess;

    lens = new[freq.size()];
    foreach (lens[i]) lens[i] = 0;
    foreach (freq[i]) if (freq[i] != 0) used.push_back(i);
    n       = used.size();
    limited = 0;
    if (n == 0) return;
    if (n == 1) begin
      lens[used[0]] = 1;
      return;
    end

    // Sort the leaves on the composite key (count, then symbol)
    used.sort() with (make_key(freq[item], 0, item));
    foreach (used[i]) begin
      node_t leaf;
      leaf.weight = freq[used[i]];
      leaf.depth  = 0;
      leaf.symbol = used[i];
      leaf.left   = -1;
      leaf.right  = -1;
      leaf.key    = make_key(leaf.weight, 0, used[i]);
      nodes.push_back(leaf);
      leaf_queue.push_back(i);
    end

    // Merge from the two queues, smaller key first
    for (int unsigned step = 0; step < n - 1; step++) begin
      int    taken  [2];
      node_t parent;
      for (int k = 0; k < 2; k++) begin
        if (node_queue.size() == 0) taken[k] = leaf_queue.pop_front();
        else if (leaf_queue.size() == 0) taken[k] = node_queue.pop_front();
        else if (nodes[leaf_queue[0]].key < nodes[node_queue[0]].key)
          taken[k] = leaf_queue.pop_front();
        else taken[k] = node_queue.pop_front();
      end
      parent.weight = nodes[taken[0]].weight + nodes[taken[1]].weight;
      parent.depth = 1 + ((nodes[taken[0]].depth > nodes[taken[1]].depth) ?
                          nodes[taken[0]].depth : nodes[taken[1]].depth);
      parent.symbol = -1;
      parent.left = taken[0];
      parent.right = taken[1];
      parent.key = make_key(parent.weight, parent.depth, 0);
      nodes.push_back(parent);
      node_queue.push_back(nodes.size() - 1);
    end

    // Walk down from the root to find the leaf depths
    depth                 = new[nodes.size()];
    depth[nodes.size()-1] = 0;
    pending.push_back(nodes.size() - 1);
    bl_count = new[64];
    foreach (bl_count[i]) bl_count[i] = 0;
    max_depth_seen = 0;
    while (pending.size() != 0) begin
      int index = pending.pop_back();
      if (nodes[index].left < 0) begin
        bl_count[depth[index]]++;
        if (depth[index] > max_depth_seen) max_depth_seen = depth[index];
      end else begin
        depth[nodes[index].left]  = depth[index] + 1;
        depth[nodes[index].right] = depth[index] + 1;
        pending.push_back(nodes[index].left);
        pending.push_back(nodes[index].right);
      end
    end

    // Move deep leaves up to the limit
    for (int unsigned d = limit + 1; d < 64; d++) begin
      if (bl_count[d] != 0 && !limited) begin
        limited = 1;
        limited_codes++;
      end
      bl_count[limit] += bl_count[d];
      bl_count[d] = 0;
    end

    // Split the deepest short leaf until the Kraft sum is one again
    excess = -(longint'(1) << limit);
    for (int unsigned d = 1; d <= limit; d++) excess += longint'(bl_count[d]) << (limit - d);
    while (excess > 0) begin
      int unsigned d = limit - 1;
      while (d > 0 && bl_count[d] == 0) d--;
      if (d == 0) begin
        $error("abz_tree_model: no leaf left to split");
        return;
      end
      bl_count[d]--;
      bl_count[d+1] += 2;
      bl_count[limit]--;
      excess--;
    end

    // Hand out lengths by rank, shortest to the highest rank
    rank = n;
    for (int unsigned d = 1; d <= limit; d++) begin
      repeat (bl_count[d]) begin
        rank--;
        lens[used[rank]] = d;
      end
    end
  endfunction

  // Run-length code one length sequence into symbols and extra values
  static function void run_length(input int unsigned seq[], ref int unsigned syms[$],
                                  ref int unsigned extras[$]);
    int unsigned i = 0;
    syms.delete();
    extras.delete();
    while (i < seq.size()) begin
      int unsigned value = seq[i];
      int unsigned run = 1;
      while (i + run < seq.size() && seq[i+run] == value) run++;
      i += run;
      if (value == 0) begin
        while (run >= 11) begin
          int unsigned count = (run < 138) ? run : 138;
          syms.push_back(18);
          extras.push_back(count - 11);
          run -= count;
        end
        if (run >= 3) begin
          syms.push_back(17);
          extras.push_back(run - 3);
          run = 0;
        end
      end else begin
        syms.push_back(value);
        extras.push_back(0);
        run--;
        while (run >= 3) begin
          int unsigned count = (run < 6) ? run : 6;
          syms.push_back(16);
          extras.push_back(count - 3);
          run -= count;
        end
      end
      repeat (run) begin
        syms.push_back(value);
        extras.push_back(0);
      end
    end
  endfunction

  static function int unsigned cl_extra_bits(int unsigned sym);
    case (sym)
      16: return 2;
      17: return 3;
      18: return 7;
      default: return 0;
    endcase
  endfunction

  // Dynamic lengths and header bits of one block
  function void header(input int unsigned ll_freq[286], input int unsigned dist_freq[30],
                       ref bit hdr[$], ref int unsigned ll_len[286], ref int unsigned dist_len[30]);
    int unsigned freq           [];
    int unsigned lens           [];
    int unsigned ll_count = 257;
    int unsigned dist_count = 1;
    int unsigned seq            [];
    int unsigned syms           [$ ];
    int unsigned extras         [$ ];
    int unsigned cl_freq        [];
    int unsigned cl_lens        [];
    int unsigned cl_codes       [];
    int unsigned sent;

    // Literal/length and distance lengths
    freq = new[286];
    foreach (freq[i]) freq[i] = ll_freq[i];
    lengths(freq, MaxCodeBits, lens);
    foreach (ll_len[i]) ll_len[i] = lens[i];
    freq = new[30];
    foreach (freq[i]) freq[i] = dist_freq[i];
    lengths(freq, MaxCodeBits, lens);
    foreach (dist_len[i]) dist_len[i] = lens[i];

    // Counts sent
    foreach (ll_len[i]) if (ll_len[i] != 0 && i + 1 > ll_count) ll_count = i + 1;
    foreach (dist_len[i]) if (dist_len[i] != 0 && i + 1 > dist_count) dist_count = i + 1;
    hlit  = ll_count - 257;
    hdist = dist_count - 1;

    // Run-length code both sequences as one
    seq   = new[ll_count + dist_count];
    for (int unsigned i = 0; i < ll_count; i++) seq[i] = ll_len[i];
    for (int unsigned i = 0; i < dist_count; i++) seq[ll_count+i] = dist_len[i];
    run_length(seq, syms, extras);

    // Code-length code
    cl_freq = new[19];
    foreach (cl_freq[i]) cl_freq[i] = 0;
    foreach (syms[i]) cl_freq[syms[i]]++;
    lengths(cl_freq, MaxClCodeBits, cl_lens);
    abz_canonical_codes(cl_lens, cl_codes);
    foreach (cl_len[i]) cl_len[i] = cl_lens[i];
    sent = 19;
    while (sent > 4 && cl_lens[ClOrder[sent-1]] == 0) sent--;
    hclen = sent - 4;

    // Assemble the header bits
    hdr.delete();
    push_bits(hdr, hlit, 5);
    push_bits(hdr, hdist, 5);
    push_bits(hdr, hclen, 4);
    for (int unsigned i = 0; i < sent; i++) push_bits(hdr, cl_lens[ClOrder[i]], 3);
    foreach (syms[i]) begin
      push_code(hdr, cl_codes[syms[i]], cl_lens[syms[i]]);
      push_bits(hdr, extras[i], cl_extra_bits(syms[i]));
    end
    hdr_bits = hdr.size();
  endfunction

  static function void push_bits(ref bit bits[$], input int unsigned value,
                                 input int unsigned count);
    for (int unsigned i = 0; i < count; i++) bits.push_back(value[i]);
  endfunction

  static function void push_code(ref bit bits[$], input int unsigned code, input int unsigned len);
    for (int i = int'(len) - 1; i >= 0; i--) bits.push_back(code[i]);
  endfunction

  // Code table entries: length and bit-reversed code
  static function void code_entries(input int unsigned lens[], ref code_t entries[]);
    int unsigned codes[];
    abz_canonical_codes(lens, codes);
    entries = new[lens.size()];
    foreach (lens[i]) begin
      entries[i].len  = CodeLenW'(lens[i]);
      entries[i].code = MaxCodeBits'(abz_reverse_bits(codes[i], lens[i]));
    end
  endfunction

  // Everything the tree builder writes to a code bank for one block
  function void block(input int unsigned ll_freq[286], input int unsigned dist_freq[30]);
    bit              hdr           [ $];
    int unsigned     lens          [];
    code_t           entries       [];
    longint unsigned fixed_sum = 3;
    longint unsigned dyn_sum;

    header(ll_freq, dist_freq, hdr, block_ll_len, block_dist_len);

    // Code tables
    lens = new[286];
    foreach (lens[i]) lens[i] = block_ll_len[i];
    code_entries(lens, entries);
    foreach (ll_entry[i]) ll_entry[i] = entries[i];
    lens = new[30];
    foreach (lens[i]) lens[i] = block_dist_len[i];
    code_entries(lens, entries);
    foreach (dist_entry[i]) dist_entry[i] = entries[i];

    // Header words, first bit in bit 0
    hdr_words.delete();
    foreach (hdr[i]) begin
      if (i % HdrWordW == 0) hdr_words.push_back('0);
      hdr_words[i/HdrWordW][i%HdrWordW] = hdr[i];
    end

    // Exact sizes
    dyn_sum = 3 + longint'(hdr.size());
    foreach (ll_freq[s]) begin
      int unsigned extra = (s > EobSym) ? LenExtra[s-257] : 0;
      int unsigned fixed_cost = abz_fixed_ll_len(s) + extra;
      int unsigned dyn_cost = block_ll_len[s] + extra;
      fixed_sum += longint'(ll_freq[s]) * longint'(fixed_cost);
      dyn_sum += longint'(ll_freq[s]) * longint'(dyn_cost);
    end
    foreach (dist_freq[d]) begin
      int unsigned fixed_cost = 5 + DistExtra[d];
      int unsigned dyn_cost = block_dist_len[d] + DistExtra[d];
      fixed_sum += longint'(dist_freq[d]) * longint'(fixed_cost);
      dyn_sum += longint'(dist_freq[d]) * longint'(dyn_cost);
    end
    fixed_bits = 32'(fixed_sum);
    dyn_bits   = 32'(dyn_sum);
  endfunction

endclass
