// Decompressor unit testbench


module tb_inflate #(
    parameter int unsigned TabLanes  = abz_inflate_pkg::TabBanks,
    parameter int unsigned SortLanes = abz_inflate_pkg::TabSortLanes,
    parameter int unsigned ClLanes   = abz_inflate_pkg::ClPerCycle
);

  import abz_pkg::*;
  import abz_zlib_dpi_pkg::*;
  import tb_inflate_dict_pkg::*;

  localparam int unsigned WatchdogCycles = 20_000_000;
  localparam int AnyError = -1;
  localparam int FromZlib = -2;

  // ---------------------------------------------------------------------------
  // Bit stream writer, DEFLATE bit order
  // ---------------------------------------------------------------------------
  class bit_writer;
    byte unsigned bytes[$];
    int unsigned  acc;
    int           nacc;

    function new();
      acc  = 0;
      nacc = 0;
    endfunction

    // Append n bits, least significant first
    function void put(int unsigned value, int n);
      for (int i = 0; i < n; i++) begin
        acc = acc | (((value >> i) & 1) << nacc);
        nacc++;
        if (nacc == 8) begin
          bytes.push_back(byte'(acc));
          acc  = 0;
          nacc = 0;
        end
      end
    endfunction

    // Append a Huffman code, most significant bit first
    function void put_code(int unsigned code, int len);
      for (int i = len - 1; i >= 0; i--) put((code >> i) & 1, 1);
    endfunction

    function void align();
      if (nacc != 0) put(0, 8 - nacc);
    endfunction

    function void put_byte(byte unsigned value);
      put(value, 8);
    endfunction

    // Append an empty stored block that is not the final one
    function void put_empty_stored();
      put(0, 3);
      align();
      put(0, 16);
      put(16'hffff, 16);
    endfunction

    function void get(output byte unsigned out[]);
      align();
      out = new[bytes.size()];
      foreach (bytes[i]) out[i] = bytes[i];
    endfunction
  endclass

  // Canonical codes from lengths
  function automatic void canonical(input int lens[], output int codes[]);
    int count    [16];
    int next_code[16];
    codes = new[lens.size()];
    foreach (count[i]) count[i] = 0;
    foreach (lens[i]) if (lens[i] != 0) count[lens[i]]++;
    next_code[0] = 0;
    next_code[1] = 0;
    for (int l = 2; l < 16; l++) next_code[l] = (next_code[l-1] + count[l-1]) << 1;
    foreach (lens[i]) begin
      codes[i] = 0;
      if (lens[i] != 0) begin
        codes[i] = next_code[lens[i]];
        next_code[lens[i]]++;
      end
    end
  endfunction

  localparam int LenBase[29] = '{
      3,
      4,
      5,
      6,
      7,
      8,
      9,
      10,
      11,
      13,
      15,
      17,
      19,
      23,
      27,
      31,
      35,
      43,
      51,
      59,
      67,
      83,
      99,
      115,
      131,
      163,
      195,
      227,
      258
  };
  localparam int LenExtra[29] = '{
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      1,
      1,
      1,
      1,
      2,
      2,
      2,
      2,
      3,
      3,
      3,
      3,
      4,
      4,
      4,
      4,
      5,
      5,
      5,
      5,
      0
  };
  localparam int DistBase[30] = '{
      1,
      2,
      3,
      4,
      5,
      7,
      9,
      13,
      17,
      25,
      33,
      49,
      65,
      97,
      129,
      193,
      257,
      385,
      513,
      769,
      1025,
      1537,
      2049,
      3073,
      4097,
      6145,
      8193,
      12289,
      16385,
      24577
  };
  localparam int DistExtra[30] = '{
      0,
      0,
      0,
      0,
      1,
      1,
      2,
      2,
      3,
      3,
      4,
      4,
      5,
      5,
      6,
      6,
      7,
      7,
      8,
      8,
      9,
      9,
      10,
      10,
      11,
      11,
      12,
      12,
      13,
      13
  };
  localparam int ClOrder[19] = '{16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15};

  // Huffman block encoder over given code lengths
  class block_coder;
    int ll_lens [];
    int d_lens  [];
    int ll_codes[];
    int d_codes [];

    function new(int ll[], int d[]);
      ll_lens = ll;
      d_lens  = d;
      canonical(ll_lens, ll_codes);
      canonical(d_lens, d_codes);
    endfunction

    function void sym(bit_writer w, int s);
      w.put_code(ll_codes[s], ll_lens[s]);
    endfunction

    function void lit(bit_writer w, int value);
      sym(w, value);
    endfunction

    function void eob(bit_writer w);
      sym(w, 256);
    endfunction

    function void dist_sym(bit_writer w, int s);
      w.put_code(d_codes[s], d_lens[s]);
    endfunction

    function void match(bit_writer w, int len, int distance);
      int lc;
      int dc;
      lc = 28;
      for (int i = 0; i < 29; i++)
      if (LenBase[i] <= len && (i == 28 || LenBase[i+1] > len)) begin
        lc = i;
        break;
      end
      if (len == 258) lc = 28;
      sym(w, 257 + lc);
      w.put(len - LenBase[lc], LenExtra[lc]);
      dc = 29;
      for (int i = 0; i < 30; i++)
      if (DistBase[i] <= distance && (i == 29 || DistBase[i+1] > distance)) begin
        dc = i;
        break;
      end
      dist_sym(w, dc);
      w.put(distance - DistBase[dc], DistExtra[dc]);
    endfunction
  endclass

  function automatic block_coder fixed_coder();
    int         ll    [];
    int         d     [];
    block_coder coder;
    ll = new[288];
    d  = new[32];
    foreach (ll[i]) ll[i] = (i < 144) ? 8 : ((i < 256) ? 9 : ((i < 280) ? 7 : 8));
    foreach (d[i]) d[i] = 5;
    coder = new(ll, d);
    return coder;
  endfunction

  // Dynamic header: lengths sent as plain code-length symbols, or as a given sequence
  function automatic void dyn_header(bit_writer w, bit bfinal, int ll[], int d[], int cl[],
                                     int seq_sym[$], int seq_extra[$]);
    int cl_codes[];
    int hclen;
    int all     [$ ];
    w.put(bfinal, 1);
    w.put(2, 2);
    w.put(ll.size() - 257, 5);
    w.put(d.size() - 1, 5);
    hclen = 4;
    for (int i = 0; i < 19; i++) if (cl[ClOrder[i]] != 0) hclen = (i + 1 > hclen) ? i + 1 : hclen;
    w.put(hclen - 4, 4);
    for (int i = 0; i < hclen; i++) w.put(cl[ClOrder[i]], 3);
    canonical(cl, cl_codes);
    if (seq_sym.size() == 0) begin
      foreach (ll[i]) all.push_back(ll[i]);
      foreach (d[i]) all.push_back(d[i]);
      foreach (all[i]) w.put_code(cl_codes[all[i]], cl[all[i]]);
    end else begin
      foreach (seq_sym[i]) begin
        w.put_code(cl_codes[seq_sym[i]], cl[seq_sym[i]]);
        if (seq_sym[i] == 16) w.put(seq_extra[i], 2);
        if (seq_sym[i] == 17) w.put(seq_extra[i], 3);
        if (seq_sym[i] == 18) w.put(seq_extra[i], 7);
      end
    end
  endfunction

  function automatic void flat_cl(output int cl[]);
    cl = new[19];
    foreach (cl[i]) cl[i] = (i < 16) ? 4 : 0;
  endfunction

  function automatic void rle_cl(output int cl[]);
    cl = new[19];
    foreach (cl[i]) cl[i] = (i < 13) ? 4 : 5;
  endfunction

  // ---------------------------------------------------------------------------
  // Test cases
  // ---------------------------------------------------------------------------
  class inf_case;
    string        name;
    int           framing;
    byte unsigned src        [];
    int           dst_len;
    int           expect_err;
    bit           perf;
    int           inject;
    err_e         src_err;
    byte unsigned dict       [];
    bit           dict_fail;
    stream_t      stream;
    // model of a stream job
    bit           is_stream;
    int           exp_err;
    byte unsigned exp_out    [];
    int           exp_consumed;
    int unsigned  exp_crc;
    int unsigned  exp_adler;
    stream_end_t  exp_end;
    byte unsigned exp_hist   [];
    bit           save_damaged;
    // zlib's verdict
    int           z_rc;
    byte unsigned z_out      [];
    int           z_consumed;
    // results
    byte unsigned out        [$ ];
    int           cycles;
    int           phase      [13];
    // forced restart of a build
    string        restart_unit;
    string        restart_state;
    int           restart_wait;

    function new(string name, int framing, byte unsigned src[], int dst_len, int expect_err);
      this.name       = name;
      this.framing    = framing;
      this.src        = src;
      this.dst_len    = dst_len;
      this.expect_err = expect_err;
      this.perf       = 1'b0;
      this.inject     = 0;
      this.src_err    = ErrNone;
      this.dict_fail  = 1'b0;
      this.stream     = '0;
      this.stream.adler32 = 32'd1;
      this.is_stream  = 1'b0;
      this.save_damaged = 1'b0;
      this.exp_err    = ErrNone;
      this.restart_unit = "";
    endfunction
  endclass

  inf_case cases         [$];
  int      fails;
  int      verdict_total;
  int      verdict_match;

  // Compress with zlib
  function automatic void zdeflate(int framing, int level, byte unsigned data[],
                                   output byte unsigned out[]);
    int rc;
    rc = deflate_bytes(framing, level, data, out);
    if (rc < 0) $fatal(1, "zlib deflate failed with %0d", rc);
  endfunction

  function automatic void add(string name, int framing, byte unsigned src[], int dst_len,
                              int expect_err = FromZlib);
    inf_case c;
    c = new(name, framing, src, dst_len, expect_err);
    cases.push_back(c);
  endfunction

  function automatic void add_data(string name, int framing, int level, byte unsigned data[]);
    byte unsigned s[];
    zdeflate(framing, level, data, s);
    add(name, framing, s, data.size());
  endfunction

  // Data patterns
  function automatic void text_data(int n, output byte unsigned d[]);
    string words[16] = '{
        "the ",
        "engine ",
        "block ",
        "of ",
        "data ",
        "and ",
        "stream ",
        "deflate ",
        "window ",
        "history ",
        "token ",
        "match ",
        "\n",
        "queue ",
        "a ",
        "compress "
    };
    int pos;
    d   = new[n];
    pos = 0;
    while (pos < n) begin
      string wd;
      wd = words[$urandom_range(0, 15)];
      if ($urandom_range(0, 9) == 0) wd = $sformatf("%0d ", $urandom_range(0, 99999));
      for (int i = 0; i < wd.len() && pos < n; i++) d[pos++] = wd[i];
    end
  endfunction

  function automatic void random_data(int n, output byte unsigned d[]);
    d = new[n];
    foreach (d[i]) d[i] = byte'($urandom);
  endfunction

  function automatic void skewed_data(int n, output byte unsigned d[]);
    d = new[n];
    foreach (d[i]) d[i] = byte'($urandom_range(0, 3) == 0 ? $urandom : $urandom_range(97, 104));
  endfunction

  function automatic void binary_data(int n, output byte unsigned d[]);
    d = new[n];
    foreach (d[i]) begin
      if (i % 16 < 4) d[i] = byte'(i >> (8 * (i % 4)));
      else if (i % 16 < 8) d[i] = 8'h00;
      else d[i] = byte'($urandom_range(0, 7) == 0 ? $urandom : 8'h48 + (i % 5));
    end
  endfunction

  // Words of 3 to 6 bytes from a fixed set, with a random byte after every third
  function automatic void short_match_data(int n, output byte unsigned d[]);
    byte unsigned words[1500][$];
    int           pos;
    foreach (words[k]) begin
      repeat ($urandom_range(3, 6)) words[k].push_back(byte'($urandom));
    end
    d   = new[n];
    pos = 0;
    while (pos < n) begin
      int k;
      k = $urandom_range(0, 1499);
      foreach (words[k][i]) if (pos < n) d[pos++] = words[k][i];
      if ($urandom_range(0, 2) == 0 && pos < n) d[pos++] = byte'($urandom);
    end
  endfunction

  // Geometric bytes for codes up to 14 bits, then 7- to 9-bit literals whose pair sums pass 15
  function automatic void long_then_short_data(int n, output byte unsigned d[]);
    d = new[n];
    foreach (d[i]) begin
      if (i < n / 2)
        d[i] = byte'($clog2($urandom_range(1, 32'h7fff_ffff)) * 8 + $urandom_range(0, 7));
      else if ($urandom_range(0, 1) == 0) d[i] = byte'($urandom_range(0, 127));
      else d[i] = byte'($urandom);
    end
  endfunction

  // Wrap a raw stream in zlib framing
  function automatic void zlib_wrap(byte unsigned raw[], byte unsigned data[], byte cmf,
                                    byte flg_hi, output byte unsigned s[]);
    int unsigned  adler;
    int unsigned  hdr;
    byte unsigned flg;
    hdr   = {cmf, flg_hi & 8'he0};
    flg   = (flg_hi & 8'he0) | byte'(31 - (hdr % 31)) % 31;
    adler = adler32_bytes(data);
    s     = new[raw.size() + 6];
    s[0]  = cmf;
    s[1]  = flg;
    foreach (raw[i]) s[i+2] = raw[i];
    for (int i = 0; i < 4; i++) s[raw.size()+2+i] = byte'(adler >> (24 - 8 * i));
  endfunction

  // Wrap a raw stream in a gzip member with chosen optional fields
  function automatic void gzip_wrap(byte unsigned raw[], byte unsigned data[], byte flags, int xlen,
                                    int name_len, int comment_len, bit bad_hcrc,
                                    output byte unsigned s[]);
    byte unsigned h   [ $];
    byte unsigned hb  [];
    int unsigned  crc;
    h = '{8'h1f, 8'h8b, 8'h08, flags, 8'h12, 8'h34, 8'h56, 8'h78, 8'h00, 8'h03};
    if (flags & 8'h04) begin
      h.push_back(byte'(xlen));
      h.push_back(byte'(xlen >> 8));
      for (int i = 0; i < xlen; i++) h.push_back(byte'($urandom));
    end
    if (flags & 8'h08) begin
      for (int i = 0; i < name_len; i++) h.push_back(byte'($urandom_range(1, 255)));
      h.push_back(8'h00);
    end
    if (flags & 8'h10) begin
      for (int i = 0; i < comment_len; i++) h.push_back(byte'($urandom_range(1, 255)));
      h.push_back(8'h00);
    end
    if (flags & 8'h02) begin
      hb = new[h.size()];
      foreach (h[i]) hb[i] = h[i];
      crc = crc32_bytes(hb);
      if (bad_hcrc) crc = crc ^ 32'h1;
      h.push_back(byte'(crc));
      h.push_back(byte'(crc >> 8));
    end
    foreach (raw[i]) h.push_back(raw[i]);
    crc = crc32_bytes(data);
    for (int i = 0; i < 4; i++) h.push_back(byte'(crc >> (8 * i)));
    for (int i = 0; i < 4; i++) h.push_back(byte'(data.size() >> (8 * i)));
    s = new[h.size()];
    foreach (h[i]) s[i] = h[i];
  endfunction

  // ---------------------------------------------------------------------------
  // Directed streams
  // ---------------------------------------------------------------------------
  function automatic void build_directed();
    bit_writer    w;
    block_coder   fc;
    block_coder   bc;
    byte unsigned s  [];
    byte unsigned d  [];
    byte unsigned raw[];
    int           ll [];
    int           dl [];
    int           cl [];
    int           seq[$ ];
    int           ext[$ ];

    fc = fixed_coder();

    // Fixed block with literals and matches
    w  = new();
    w.put(1, 1);
    w.put(1, 2);
    for (int i = 0; i < 20; i++) fc.lit(w, 8'h41 + i);
    fc.match(w, 3, 1);
    fc.match(w, 258, 20);
    fc.match(w, 10, 7);
    fc.lit(w, 255);
    fc.lit(w, 0);
    fc.eob(w);
    w.get(s);
    add("fixed_tokens", 0, s, 400, ErrNone);

    // Stored block of 0 bytes, then a fixed block
    w = new();
    w.put_empty_stored();
    w.put(1, 1);
    w.put(1, 2);
    fc.lit(w, 8'h5a);
    fc.eob(w);
    w.get(s);
    add("stored_empty", 0, s, 8, ErrNone);

    // Stored blocks at the 65,535-byte limit
    random_data(140000, d);
    zdeflate(0, 0, d, s);
    add("stored_65535", 0, s, d.size());

    // Distance 1 runs and distance 32,768
    d = new[5000];
    foreach (d[i]) d[i] = (i < 2500) ? 8'h61 : 8'h00;
    add_data("dist1_runs", 1, 6, d);
    w = new();
    w.put(1, 1);
    w.put(1, 2);
    random_data(32768, d);
    foreach (d[i]) fc.lit(w, d[i]);
    fc.match(w, 258, 32768);
    fc.match(w, 100, 32768);
    fc.match(w, 3, 1);
    fc.eob(w);
    w.get(s);
    add("dist_32768", 0, s, 32768 + 361, ErrNone);

    // Codes of every length 1 to 15, litlen and distance, in one dynamic block
    ll = new[286];
    dl = new[30];
    foreach (ll[i]) ll[i] = 0;
    foreach (dl[i]) dl[i] = 0;
    for (int l = 1; l <= 13; l++) ll[8'h40+l] = l;
    ll[265]   = 14;
    ll[8'h4f] = 15;
    ll[256]   = 15;
    for (int l = 1; l <= 14; l++) dl[l-1] = l;
    dl[14] = 15;
    dl[29] = 15;
    flat_cl(cl);
    bc = new(ll, dl);
    w  = new();
    seq.delete();
    ext.delete();
    dyn_header(w, 1, ll, dl, cl, seq, ext);
    begin
      int produced;
      produced = 0;
      for (int l = 1; l <= 13; l++) begin
        bc.lit(w, 8'h40 + l);
        produced++;
      end
      bc.lit(w, 8'h4f);
      produced++;
      while (produced < 33000) begin
        bc.match(w, 11, 1 + (produced % 7));
        produced += 11;
      end
      for (int k = 0; k < 30; k++) begin
        if (dl[k] != 0) begin
          bc.match(w, 12, DistBase[k] + (1 << DistExtra[k]) - 1);
          bc.lit(w, 8'h4f);
          produced += 13;
        end
      end
      bc.eob(w);
      w.get(s);
      add("all_code_lengths", 0, s, produced, ErrNone);
    end

    // Code-length repeats 16, 17 and 18
    ll = new[260];
    foreach (ll[i]) ll[i] = 0;
    for (int i = 97; i < 104; i++) ll[i] = 3;
    ll[256] = 3;
    dl      = new[4];
    dl      = '{2, 2, 2, 2};
    rle_cl(cl);
    seq = '{18, 18, 3, 16, 18, 17, 17, 3, 17, 2, 16};
    ext = '{75, 0, 0, 3, 127, 7, 1, 0, 0, 0, 0};
    bc  = new(ll, dl);
    w   = new();
    dyn_header(w, 1, ll, dl, cl, seq, ext);
    for (int i = 0; i < 50; i++) bc.lit(w, 97 + (i % 7));
    bc.eob(w);
    w.get(s);
    add("cl_repeats", 0, s, 90, ErrNone);
    seq.delete();
    ext.delete();

    // Dynamic, fixed, stored, dynamic and fixed blocks in one stream
    begin
      block_coder dyn_a;
      block_coder dyn_b;
      int         produced;
      ll = new[266];
      foreach (ll[i]) ll[i] = 0;
      for (int i = 0; i < 6; i++) ll[8'h30+i] = 3;
      ll[256] = 3;
      ll[265] = 3;
      dl      = new[2];
      dl      = '{1, 1};
      flat_cl(cl);
      dyn_a = new(ll, dl);
      w     = new();
      dyn_header(w, 0, ll, dl, cl, seq, ext);
      for (int i = 0; i < 30; i++) dyn_a.lit(w, 8'h30 + (i % 6));
      dyn_a.match(w, 12, 2);
      dyn_a.eob(w);
      produced = 42;
      w.put(0, 1);
      w.put(1, 2);
      for (int i = 0; i < 20; i++) fc.lit(w, 8'h61 + i);
      fc.match(w, 50, 41);
      fc.eob(w);
      produced += 70;
      w.put(0, 1);
      w.put(0, 2);
      w.align();
      w.put(5, 16);
      w.put(16'hfffa, 16);
      for (int i = 0; i < 5; i++) w.put_byte(8'h7a);
      produced += 5;
      ll = new[257];
      foreach (ll[i]) ll[i] = 0;
      ll[8'h41] = 1;
      ll[8'h42] = 2;
      ll[256]   = 2;
      dl        = new[1];
      dl[0]     = 0;
      dyn_b     = new(ll, dl);
      dyn_header(w, 0, ll, dl, cl, seq, ext);
      for (int i = 0; i < 9; i++) dyn_b.lit(w, (i % 3 == 0) ? 8'h42 : 8'h41);
      dyn_b.eob(w);
      produced += 9;
      w.put(1, 1);
      w.put(1, 2);
      fc.match(w, 258, 100);
      fc.lit(w, 8'h21);
      fc.eob(w);
      produced += 259;
      w.get(s);
      add("mixed_blocks", 0, s, produced, ErrNone);
    end

    // A repeat that runs from the literal/length lengths into the distance lengths
    ll = new[257];
    foreach (ll[i]) ll[i] = 0;
    ll[8'h61] = 2;
    ll[8'h62] = 2;
    ll[255]   = 2;
    ll[256]   = 2;
    dl        = new[4];
    dl        = '{2, 2, 2, 2};
    rle_cl(cl);
    seq = '{18, 18, 2, 2, 18, 18, 2, 16};
    ext = '{75, 0, 0, 0, 127, 7, 0, 2};
    bc  = new(ll, dl);
    w   = new();
    dyn_header(w, 1, ll, dl, cl, seq, ext);
    for (int i = 0; i < 30; i++) bc.lit(w, (i % 3 == 0) ? 8'h61 : ((i % 3 == 1) ? 8'h62 : 8'hff));
    bc.eob(w);
    w.get(s);
    add("repeat_across_sets", 0, s, 30, ErrNone);
    seq.delete();
    ext.delete();

    // Single literal/length code of length 1 (only end-of-block)
    ll = new[257];
    dl = new[1];
    foreach (ll[i]) ll[i] = 0;
    ll[256] = 1;
    dl[0]   = 0;
    flat_cl(cl);
    bc = new(ll, dl);
    w  = new();
    seq.delete();
    ext.delete();
    dyn_header(w, 1, ll, dl, cl, seq, ext);
    bc.eob(w);
    w.get(s);
    add("ll_single_code", 0, s, 10, ErrNone);
    w = new();
    dyn_header(w, 1, ll, dl, cl, seq, ext);
    w.put(1, 1);
    w.get(s);
    add("ll_single_unused", 0, s, 10, ErrLitLenSym);

    // Single distance code, then its unused code; no distance codes with a match
    ll = new[258];
    dl = new[1];
    foreach (ll[i]) ll[i] = 0;
    ll[8'h61] = 1;
    ll[256]   = 2;
    ll[257]   = 2;
    dl[0]     = 1;
    bc        = new(ll, dl);
    w         = new();
    dyn_header(w, 1, ll, dl, cl, seq, ext);
    bc.lit(w, 8'h61);
    bc.match(w, 3, 1);
    bc.eob(w);
    w.get(s);
    add("dist_single_code", 0, s, 10, ErrNone);
    w = new();
    dyn_header(w, 1, ll, dl, cl, seq, ext);
    bc.lit(w, 8'h61);
    bc.sym(w, 257);
    w.put(1, 1);
    w.get(s);
    add("dist_single_unused", 0, s, 10, ErrDistSym);
    dl[0] = 0;
    bc    = new(ll, dl);
    w     = new();
    dyn_header(w, 1, ll, dl, cl, seq, ext);
    bc.lit(w, 8'h61);
    bc.eob(w);
    w.get(s);
    add("dist_none_literals", 0, s, 10, ErrNone);
    w = new();
    dyn_header(w, 1, ll, dl, cl, seq, ext);
    bc.lit(w, 8'h61);
    bc.sym(w, 257);
    w.put(0, 8);
    w.get(s);
    add("dist_none_match", 0, s, 10, ErrDistSym);

    // Stream checks
    s = '{8'h07};
    add("btype3", 0, s, 10, ErrBlockType);
    s = '{8'h01, 8'h05, 8'h00, 8'h05, 8'h00, 8'h61, 8'h62, 8'h63, 8'h64, 8'h65};
    add("stored_nlen", 0, s, 10, ErrStoredLen);
    w = new();
    w.put(1, 1);
    w.put(2, 2);
    w.put(30, 5);
    w.put(0, 5);
    w.put(15, 4);
    w.put(0, 32);
    w.get(s);
    add("too_many_litlen", 0, s, 10, ErrTooManySyms);
    w = new();
    w.put(1, 1);
    w.put(2, 2);
    w.put(0, 5);
    w.put(30, 5);
    w.put(15, 4);
    w.put(0, 32);
    w.get(s);
    add("too_many_dist", 0, s, 10, ErrTooManySyms);

    ll = new[257];
    dl = new[1];
    foreach (ll[i]) ll[i] = 0;
    ll[256] = 1;
    ll[65]  = 1;
    dl[0]   = 1;
    cl      = new[19];
    foreach (cl[i]) cl[i] = 0;
    cl[0] = 1;
    cl[1] = 1;
    cl[2] = 1;
    w     = new();
    dyn_header(w, 1, ll, dl, cl, '{0}, '{0});
    w.put(0, 32);
    w.get(s);
    add("cl_oversub", 0, s, 10, ErrClOversub);
    cl[2] = 0;
    cl[1] = 2;
    w     = new();
    dyn_header(w, 1, ll, dl, cl, '{0}, '{0});
    w.put(0, 32);
    w.get(s);
    add("cl_incomplete", 0, s, 10, ErrClIncomplete);
    cl[1] = 0;
    w     = new();
    dyn_header(w, 1, ll, dl, cl, '{0}, '{0});
    w.put(0, 32);
    w.get(s);
    add("cl_single", 0, s, 10, ErrClIncomplete);
    foreach (cl[i]) cl[i] = 0;
    w = new();
    dyn_header(w, 1, ll, dl, cl, '{0}, '{0});
    w.put(0, 300);
    w.get(s);
    add("cl_empty", 0, s, 10, ErrNoEob);

    rle_cl(cl);
    w = new();
    dyn_header(w, 1, ll, dl, cl, '{16}, '{0});
    w.put(0, 32);
    w.get(s);
    add("repeat_first", 0, s, 10, ErrBadRepeat);
    w = new();
    dyn_header(w, 1, ll, dl, cl, '{18, 18, 18}, '{127, 100, 0});
    w.put(0, 32);
    w.get(s);
    add("repeat_past_end", 0, s, 10, ErrBadRepeat);

    flat_cl(cl);
    ll = new[258];
    foreach (ll[i]) ll[i] = 0;
    ll[65] = 1;
    ll[66] = 1;
    dl     = new[1];
    dl[0]  = 1;
    w      = new();
    dyn_header(w, 1, ll, dl, cl, '{}, '{});
    w.put(0, 32);
    w.get(s);
    add("missing_eob", 0, s, 10, ErrNoEob);
    ll[256] = 1;
    w       = new();
    dyn_header(w, 1, ll, dl, cl, '{}, '{});
    w.put(0, 32);
    w.get(s);
    add("ll_oversub", 0, s, 10, ErrLitOversub);
    ll[66]  = 0;
    ll[256] = 2;
    w       = new();
    dyn_header(w, 1, ll, dl, cl, '{}, '{});
    w.put(0, 32);
    w.get(s);
    add("ll_incomplete", 0, s, 10, ErrLitIncomplete);
    ll[66] = 2;
    dl     = new[3];
    dl     = '{1, 1, 1};
    w      = new();
    dyn_header(w, 1, ll, dl, cl, '{}, '{});
    w.put(0, 32);
    w.get(s);
    add("dist_oversub", 0, s, 10, ErrDistOversub);
    dl = '{1, 2, 0};
    w  = new();
    dyn_header(w, 1, ll, dl, cl, '{}, '{});
    w.put(0, 32);
    w.get(s);
    add("dist_incomplete", 0, s, 10, ErrDistIncompl);

    // Fixed-code symbols 286 and 287, distances 30 and 31, distance too far
    w = new();
    w.put(1, 1);
    w.put(1, 2);
    fc.lit(w, 8'h61);
    w.put_code(8'hc6, 8);
    w.put(0, 16);
    w.get(s);
    add("fixed_sym286", 0, s, 10, ErrLitLenSym);
    w = new();
    w.put(1, 1);
    w.put(1, 2);
    w.put_code(8'hc7, 8);
    w.put(0, 16);
    w.get(s);
    add("fixed_sym287", 0, s, 10, ErrLitLenSym);
    for (int k = 30; k < 32; k++) begin
      w = new();
      w.put(1, 1);
      w.put(1, 2);
      fc.lit(w, 8'h61);
      fc.sym(w, 257);
      w.put_code(k, 5);
      w.put(0, 24);
      w.get(s);
      add($sformatf("fixed_dist%0d", k), 0, s, 10, ErrDistSym);
    end
    w = new();
    w.put(1, 1);
    w.put(1, 2);
    fc.lit(w, 8'h61);
    fc.match(w, 3, 2);
    fc.eob(w);
    w.get(s);
    add("dist_too_far", 0, s, 10, ErrDistTooFar);

    // zlib and gzip headers and trailers
    text_data(3000, d);
    zdeflate(0, 6, d, raw);
    zlib_wrap(raw, d, 8'h78, 8'h80, s);
    add("zlib_ok", 1, s, d.size());
    s[1] = s[1] ^ 8'h01;
    add("zlib_fcheck", 1, s, d.size(), ErrZlibHeader);
    zlib_wrap(raw, d, 8'h77, 8'h80, s);
    add("zlib_method", 1, s, d.size(), ErrZlibHeader);
    zlib_wrap(raw, d, 8'h88, 8'h80, s);
    add("zlib_window", 1, s, d.size(), ErrZlibHeader);
    zlib_wrap(raw, d, 8'h78, 8'ha0, s);
    add("zlib_fdict", 1, s, d.size(), ErrZlibDict);
    zlib_wrap(raw, d, 8'h78, 8'h80, s);
    s[s.size()-1] = s[s.size()-1] ^ 8'h10;
    add("zlib_adler", 1, s, d.size(), ErrChecksum);

    gzip_wrap(raw, d, 8'h00, 0, 0, 0, 0, s);
    add("gzip_plain", 2, s, d.size());
    gzip_wrap(raw, d, 8'h1f, 300, 40, 100, 0, s);
    add("gzip_all_fields", 2, s, d.size());
    gzip_wrap(raw, d, 8'h06, 0, 0, 0, 0, s);
    add("gzip_xlen0_hcrc", 2, s, d.size());
    gzip_wrap(raw, d, 8'h1e, 5, 0, 0, 1, s);
    add("gzip_hcrc_bad", 2, s, d.size(), ErrGzipHcrc);
    gzip_wrap(raw, d, 8'h20, 0, 0, 0, 0, s);
    add("gzip_reserved_flag", 2, s, d.size(), ErrGzipHeader);
    gzip_wrap(raw, d, 8'h00, 0, 0, 0, 0, s);
    s[0] = 8'h1e;
    add("gzip_magic", 2, s, d.size(), ErrGzipHeader);
    gzip_wrap(raw, d, 8'h00, 0, 0, 0, 0, s);
    s[2] = 8'h07;
    add("gzip_method", 2, s, d.size(), ErrGzipHeader);
    gzip_wrap(raw, d, 8'h00, 0, 0, 0, 0, s);
    s[s.size()-6] = s[s.size()-6] ^ 8'h01;
    add("gzip_crc", 2, s, d.size(), ErrChecksum);
    gzip_wrap(raw, d, 8'h00, 0, 0, 0, 0, s);
    s[s.size()-2] = s[s.size()-2] ^ 8'h01;
    add("gzip_isize", 2, s, d.size(), ErrIsize);

    // Destination sizes and trailing bytes
    zdeflate(2, 6, d, s);
    add("dst_exact", 2, s, d.size());
    add("dst_short", 2, s, d.size() - 1, ErrDstOverflow);
    add("dst_zero", 2, s, 0, ErrDstOverflow);
    begin
      byte unsigned t[];
      t = new[s.size() + 37];
      foreach (s[i]) t[i] = s[i];
      for (int i = s.size(); i < t.size(); i++) t[i] = byte'($urandom);
      add("trailing_bytes", 2, t, d.size());
      t = new[s.size() * 2];
      foreach (s[i]) begin
        t[i]          = s[i];
        t[i+s.size()] = s[i];
      end
      add("two_members", 2, t, d.size() * 2);
    end

    // Truncated streams
    for (int k = 0; k < 12; k++) begin
      byte unsigned t   [];
      int           cut;
      cut = (k == 0) ? 0 : $urandom_range(1, s.size() - 1);
      t   = new[cut];
      foreach (t[i]) t[i] = s[i];
      add($sformatf("truncated_%0d", cut), 2, t, d.size(), ErrTruncated);
    end
    add("empty_raw", 0, '{}, 10, ErrTruncated);

    // A table build abandoned by a failing header, then a new build at several delays
    for (int k = 0; k < 4; k++) begin
      ll = new[257];
      foreach (ll[i]) ll[i] = 0;
      for (int i = 0; i < 255; i++) ll[i] = 8;
      ll[255] = 9;
      ll[256] = 9;
      dl      = new[1];
      dl[0]   = 1;
      rle_cl(cl);
      seq.delete();
      ext.delete();
      foreach (ll[i]) seq.push_back(ll[i]);
      foreach (ll[i]) ext.push_back(0);
      seq.push_back(16);
      ext.push_back(3);
      w = new();
      dyn_header(w, 1, ll, dl, cl, seq, ext);
      w.put(0, 32);
      w.get(s);
      add($sformatf("abandoned_build_%0d", k), 0, s, 10, ErrBadRepeat);
      w = new();
      seq.delete();
      ext.delete();
      for (int i = 0; i < 40 * k; i++) begin
        w.put_empty_stored();
      end
      ll = new[257];
      foreach (ll[i]) ll[i] = 0;
      for (int i = 0; i < 8; i++) ll[8'h61+i] = 4;
      for (int i = 0; i < 7; i++) ll[8'h30+i] = 4;
      ll[256] = 4;
      dl      = new[1];
      dl[0]   = 0;
      bc      = new(ll, dl);
      flat_cl(cl);
      dyn_header(w, 1, ll, dl, cl, seq, ext);
      for (int i = 0; i < 100; i++) bc.lit(w, (i % 3 == 0) ? 8'h30 + (i % 7) : 8'h61 + (i % 8));
      bc.eob(w);
      w.get(s);
      add($sformatf("build_after_abandon_%0d", k), 0, s, 100, ErrNone);
    end

    // A fixed block after a dynamic header that failed once its lengths were cleared
    w = new();
    w.put(1, 1);
    w.put(1, 2);
    fc.lit(w, 8'h51);
    fc.eob(w);
    w.get(raw);
    add("fixed_before", 0, raw, 10, ErrNone);
    w = new();
    w.put(1, 1);
    w.put(2, 2);
    w.put(0, 5);
    w.put(31, 5);
    w.put(0, 4);
    w.put(0, 32);
    w.get(s);
    add("dynamic_failed", 0, s, 10, ErrTooManySyms);
    add("fixed_after", 0, raw, 10, ErrNone);
    add("reserved_framing", 3, s, d.size(), ErrDescField);

    // Level 1 on short matches: 3-bit length codes, 9-bit literals, distance codes 0 and 1 unused
    short_match_data(65536, d);
    add_data("short_match_level1", 1, 1, d);
    raw = new[16384];
    foreach (raw[i]) raw[i] = d[i];
    add_data("short_match_level1_raw", 0, 1, raw);

    // Two dynamic blocks, long codes in the first and short ones in the second
    long_then_short_data(70000, d);
    add_data("long_then_short", 1, 6, d);
    binary_data(65536, d);
    add_data("binary_64k_level6", 1, 6, d);

    // Last literal/length write ending at HLIT, with the distance lengths after it
    rle_cl(cl);
    ll = new[258];
    foreach (ll[i]) ll[i] = 0;
    for (int i = 97; i <= 100; i++) ll[i] = 3;
    for (int i = 254; i <= 257; i++) ll[i] = 3;
    dl = new[8];
    foreach (dl[i]) dl[i] = 3;
    bc = new(ll, dl);
    for (int k = 0; k < 3; k++) begin
      int produced;
      seq = '{18, 3, 16, 18, 18, 3};
      ext = '{86, 0, 0, 127, 4, 0};

      // Symbols 255 to 257 by one repeat, or by three lengths
      repeat ((k == 2) ? 3 : 1) begin
        seq.push_back((k == 2) ? 3 : 16);
        ext.push_back(0);
      end

      // Eight distance lengths in three symbols, or in eight
      if (k == 0) begin
        seq.push_back(3);
        seq.push_back(16);
        seq.push_back(3);
        ext.push_back(0);
        ext.push_back(3);
        ext.push_back(0);
      end else begin
        repeat (8) begin
          seq.push_back(3);
          ext.push_back(0);
        end
      end
      w = new();
      dyn_header(w, 1, ll, dl, cl, seq, ext);
      produced = 0;
      for (int i = 0; i < 60; i++) begin
        bc.lit(w, (i % 3 == 2) ? 254 + (i % 2) : 97 + (i % 4));
        produced++;
        if (i >= 16 && i % 4 == 0) begin
          bc.match(w, 3, DistBase[i%8]);
          produced += 3;
        end
      end
      bc.eob(w);
      w.get(s);
      add($sformatf("ll_end_meets_start_%0d", k), 0, s, produced, ErrNone);
    end

    // Last write runs from the literal/length lengths through every distance length
    w = new();
    w.put(0, 1);
    w.put(1, 2);
    for (int i = 0; i < 4; i++) fc.lit(w, 8'h77 + i);
    fc.eob(w);
    ll = new[258];
    foreach (ll[i]) ll[i] = 0;
    ll[256] = 1;
    ll[257] = 1;
    dl      = new[2];
    dl      = '{1, 1};
    bc      = new(ll, dl);
    seq     = '{18, 18, 1, 16};
    ext     = '{127, 107, 0, 0};
    dyn_header(w, 1, ll, dl, cl, seq, ext);
    for (int i = 0; i < 10; i++) bc.match(w, 3, 1 + (i % 2));
    bc.eob(w);
    w.get(s);
    add("ll_end_finishes_header", 0, s, 34, ErrNone);
    seq.delete();
    ext.delete();
  endfunction

  // Code of 260 literal/length symbols with lengths 1 to 3 for symbols 0 to 2, which the sort
  // places first, and 11 or 12 bits for the rest, which fill a long secondary sweep. It has four
  // 2-bit distance codes.
  function automatic void split_code(output int ll[], output int dl[]);
    ll = new[260];
    foreach (ll[i]) ll[i] = (i < 258) ? 11 : 12;
    ll[0] = 1;
    ll[1] = 2;
    ll[2] = 3;
    dl = new[4];
    foreach (dl[i]) dl[i] = 2;
  endfunction

  // Stream over the split code, with its header sent one length a symbol
  function automatic void split_stream(output byte unsigned s[], output int produced,
                                       output int header_bytes);
    bit_writer  w;
    block_coder bc;
    int         ll [];
    int         dl [];
    int         cl [];
    int         seq[$];
    int         ext[$];
    split_code(ll, dl);
    flat_cl(cl);
    bc = new(ll, dl);
    w  = new();
    dyn_header(w, 1, ll, dl, cl, seq, ext);
    header_bytes = w.bytes.size() + 1;
    produced     = 0;
    for (int i = 0; i < 300; i++) begin
      if (i % 10 == 9) begin
        bc.match(w, 3 + i % 3, 1 + i % 4);
        produced += 3 + i % 3;
      end else begin
        bc.lit(w, (i % 4 == 3) ? 3 + (i * 37) % 253 : i % 3);
        produced++;
      end
    end
    bc.eob(w);
    w.get(s);
  endfunction

  // Header over the split code that fails on a repeat past its 16 distance lengths. The repeat
  // comes four cycles of code-length symbols after the last literal/length length, so the
  // table build of the header has started by then.
  function automatic void split_bad_repeat(output byte unsigned s[]);
    bit_writer w;
    int        ll [];
    int        dl [];
    int        cl [];
    int        seq[$];
    int        ext[$];
    split_code(ll, dl);
    dl = new[16];
    foreach (dl[i]) dl[i] = 0;
    rle_cl(cl);
    foreach (ll[i]) begin
      seq.push_back(ll[i]);
      ext.push_back(0);
    end
    repeat (12) begin
      seq.push_back(0);
      ext.push_back(0);
    end
    seq.push_back(16);
    ext.push_back(3);
    w = new();
    dyn_header(w, 1, ll, dl, cl, seq, ext);
    w.put(0, 32);
    w.get(s);
  endfunction

  // Code of 1 to 4 bits over a to d, sent in nine code-length symbols so that its table build
  // starts soon after the block, behind pad empty stored blocks. 100 literals.
  function automatic void short_stream(int pad, output byte unsigned s[]);
    bit_writer  w;
    block_coder bc;
    int         ll [];
    int         dl [];
    int         cl [];
    int         seq[$];
    int         ext[$];
    w = new();
    repeat (pad) begin
      w.put_empty_stored();
    end
    ll = new[257];
    foreach (ll[i]) ll[i] = 0;
    ll[8'h61] = 1;
    ll[8'h62] = 2;
    ll[8'h63] = 3;
    ll[8'h64] = 4;
    ll[256]   = 4;
    dl        = new[1];
    dl[0]     = 0;
    rle_cl(cl);
    seq = '{18, 1, 2, 3, 4, 18, 18, 4, 0};
    ext = '{86, 0, 0, 0, 0, 127, 6, 0, 0};
    bc  = new(ll, dl);
    dyn_header(w, 1, ll, dl, cl, seq, ext);
    for (int i = 0; i < 100; i++) bc.lit(w, 8'h61 + (i % 7) % 4);
    bc.eob(w);
    w.get(s);
  endfunction

  // Table builds restarted while the build before them still runs
  function automatic void build_restarts();
    bit_writer    w;
    block_coder   fc;
    byte unsigned a       [];
    byte unsigned b       [];
    byte unsigned s       [];
    byte unsigned t       [];
    int           produced;
    int           header_bytes;
    string        forced  [6][3];

    // Build abandoned by a bad repeat, then a new build at delays that sweep the old build's
    // sort, primary and secondary sweeps
    split_bad_repeat(a);
    for (int pad = 0; pad <= 140; pad += 4) begin
      short_stream(pad, b);
      add($sformatf("abandoned_split_%0d", pad), 0, a, 10, ErrBadRepeat);
      add($sformatf("short_after_abandon_%0d", pad), 0, b, 100, ErrNone);
    end

    // Split stream cut at every byte of its header, each followed at once by a new build
    split_stream(s, produced, header_bytes);
    short_stream(0, b);
    for (int cut = 1; cut <= header_bytes; cut++) begin
      t = new[cut];
      foreach (t[i]) t[i] = s[i];
      add($sformatf("split_cut_%0d", cut), 0, t, produced, ErrTruncated);
      add($sformatf("short_after_cut_%0d", cut), 0, b, 100, ErrNone);
    end

    // The decoder never restarts a build in its limits cycles, nor a distance build that runs,
    // so the testbench forces these restarts onto the start inputs. Each restarts the build of
    // the split stream's own block, after the given cycles in the given state.
    forced = '{
        '{"tab", "TabLimits", "1"},
        '{"tab", "TabSort", "10"},
        '{"tab", "TabPrimary", "60"},
        '{"tab", "TabSub", "40"},
        '{"dtab", "DtLimits", "5"},
        '{"dtab", "DtSort", "10"}
    };
    foreach (forced[i]) begin
      add($sformatf("split_restart_%s", forced[i][1]), 0, s, produced + 10, ErrNone);
      cases[cases.size()-1].restart_unit  = forced[i][0];
      cases[cases.size()-1].restart_state = forced[i][1];
      cases[cases.size()-1].restart_wait  = forced[i][2].atoi();
    end

    // A fixed table built with a parity fault, then fixed blocks that must not use it
    fc = fixed_coder();
    w  = new();
    w.put(1, 1);
    w.put(1, 2);
    for (int i = 0; i < 40; i++) fc.lit(w, 8'h20 + i);
    fc.eob(w);
    w.get(t);
    add("fixed_parity", 0, t, 40, ErrParity);
    cases[cases.size()-1].inject = 3;
    add("fixed_after_parity", 0, t, 40, ErrNone);
    add("fixed_after_rebuild", 0, t, 40, ErrNone);
  endfunction

  // Restart the build of a marked case once, after it has spent restart_wait cycles in
  // restart_state. The start inputs are forced to the decoder's starts or the kick.
  int   dec_job;
  int   kick_wait;
  bit   kick_done;
  logic tab_kick;
  logic dtab_kick;

  initial begin
    tab_kick  = 1'b0;
    dtab_kick = 1'b0;
    force u_dut.u_dec.u_tab.start_i = u_dut.u_dec.tab_start || tab_kick;
    force u_dut.u_dec.u_dtab.start_i = u_dut.u_dec.dtab_start || dtab_kick;
  end

  always @(posedge clk_i) begin
    tab_kick  <= 1'b0;
    dtab_kick <= 1'b0;
    if (rst_ni && u_dut.u_dec.state_q == abz_inflate_pkg::DecIdle &&
        u_dut.u_dec.state_d != abz_inflate_pkg::DecIdle) begin
      dec_job   <= dec_job + 1;
      kick_wait <= 0;
      kick_done <= 1'b0;
    end else if (rst_ni && !kick_done && dec_job > 0 && dec_job <= cases.size()) begin
      inf_case c;
      string   state;
      c = cases[dec_job-1];
      if (c.restart_unit == "tab") state = u_dut.u_dec.u_tab.state_q.name();
      else if (c.restart_unit == "dtab") state = u_dut.u_dec.u_dtab.state_q.name();
      else state = "";
      if (state != "" && state == c.restart_state) begin
        if (kick_wait == c.restart_wait) begin
          tab_kick  <= (c.restart_unit == "tab");
          dtab_kick <= (c.restart_unit == "dtab");
          kick_done <= 1'b1;
        end
        kick_wait <= kick_wait + 1;
      end
    end
  end

  // Starts of each build by the state of the build before it
  int tab_restarts [string];
  int dtab_restarts[string];

  always @(posedge clk_i) begin
    if (rst_ni && u_dut.u_dec.u_tab.start_i) tab_restarts[u_dut.u_dec.u_tab.state_q.name()]++;
    if (rst_ni && u_dut.u_dec.u_dtab.start_i) begin
      dtab_restarts[u_dut.u_dec.u_dtab.state_q.name()]++;
    end
  end

  // Check that the restarts met every running state
  function automatic void check_restarts();
    string tab_states [4] = '{"TabLimits", "TabSort", "TabPrimary", "TabSub"};
    string dtab_states[2] = '{"DtLimits", "DtSort"};
    string line;
    bit    missed;
    line   = "";
    missed = 1'b0;
    foreach (tab_states[i]) begin
      int n;
      n      = tab_restarts.exists(tab_states[i]) ? tab_restarts[tab_states[i]] : 0;
      line   = {line, $sformatf(" %s %0d", tab_states[i], n)};
      missed = missed || (n == 0);
    end
    foreach (dtab_states[i]) begin
      int n;
      n      = dtab_restarts.exists(dtab_states[i]) ? dtab_restarts[dtab_states[i]] : 0;
      line   = {line, $sformatf(" %s %0d", dtab_states[i], n)};
      missed = missed || (n == 0);
    end
    $display("builds restarted while running:%s", line);
    if (missed) begin
      fails++;
      $display("FAIL a build was never restarted in one of its running states");
    end
  endfunction

  // Fault injection and source errors, one job per batch
  function automatic void build_faults();
    bit_writer    w;
    block_coder   fc;
    byte unsigned s  [];
    byte unsigned d  [];
    fc = fixed_coder();
    w  = new();
    w.put(1, 1);
    w.put(1, 2);
    for (int i = 0; i < 64; i++) fc.lit(w, $urandom_range(0, 255));
    fc.match(w, 64, 64);
    fc.match(w, 200, 100);
    fc.eob(w);
    w.get(s);
    add("ecc_single", 0, s, 400, ErrNone);
    cases[cases.size()-1].inject = 1;
    add("ecc_dual", 0, s, 400, ErrEccUncorr);
    cases[cases.size()-1].inject = 2;
    text_data(5000, d);
    zdeflate(1, 6, d, s);
    add("table_parity", 1, s, d.size(), ErrParity);
    cases[cases.size()-1].inject = 3;
    begin
      byte unsigned t[];
      t = new[s.size() / 2];
      foreach (t[i]) t[i] = s[i];
      add("src_error_mid", 1, t, d.size(), ErrSrcRead);
      cases[cases.size()-1].src_err = ErrSrcRead;
      t                             = new[s.size() + 40];
      foreach (s[i]) t[i] = s[i];
      add("src_error_after_end", 1, t, d.size(), ErrSgRead);
      cases[cases.size()-1].src_err = ErrSgRead;
    end
  endfunction

  // Random complete code of the given number of symbols, no code longer than max_len
  function automatic void random_code(int nsyms, int max_len, output int lens[]);
    int leaves[$];
    leaves = '{0};
    while (leaves.size() < nsyms) begin
      int pick;
      pick = $urandom_range(0, leaves.size() - 1);
      if (leaves[pick] < max_len) begin
        leaves.push_back(leaves[pick] + 1);
        leaves[pick]++;
      end
    end
    leaves.shuffle();
    lens = new[nsyms];
    foreach (lens[i]) lens[i] = leaves[i];
  endfunction

  // Streams of three to six short dynamic blocks, each with 286 literal/length and 30 distance
  // lengths sent one code-length symbol apiece
  function automatic void build_long_headers(int count);
    for (int k = 0; k < count; k++) begin
      bit_writer    w;
      block_coder   bc;
      byte unsigned s       [];
      int           ll      [];
      int           dl      [];
      int           cl      [];
      int           seq     [$];
      int           ext     [$];
      int           produced;
      int           blocks;
      w        = new();
      produced = 0;
      blocks   = $urandom_range(3, 6);
      for (int b = 0; b < blocks; b++) begin
        random_code(286, 15, ll);
        random_code(30, 15, dl);
        random_code(19, 7, cl);
        bc = new(ll, dl);
        dyn_header(w, b == blocks - 1, ll, dl, cl, seq, ext);
        repeat ($urandom_range(4, 40)) begin
          if (produced >= 3 && $urandom_range(0, 3) == 0) begin
            int len;
            len = $urandom_range(3, 40);
            bc.match(w, len, $urandom_range(1, (produced < 32768) ? produced : 32768));
            produced += len;
          end else begin
            bc.lit(w, $urandom_range(0, 255));
            produced++;
          end
        end
        bc.eob(w);
      end
      w.get(s);
      add($sformatf("long_headers_%0d_b%0d", k, blocks), 0, s, produced, ErrNone);
    end
  endfunction

  // zlib-made streams over levels, framings and data
  function automatic void build_random(int count);
    byte unsigned d[];
    for (int k = 0; k < count; k++) begin
      int n;
      int framing;
      int level;
      int kind;
      n       = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 64) : $urandom_range(100, 20000);
      framing = $urandom_range(0, 2);
      level   = $urandom_range(0, 9);
      kind    = $urandom_range(0, 3);
      case (kind)
        0: text_data(n, d);
        1: random_data(n, d);
        2: skewed_data(n, d);
        default: binary_data(n, d);
      endcase
      add_data($sformatf("random_%0d_l%0d_f%0d_k%0d_n%0d", k, level, framing, kind, n), framing,
               level, d);
    end
  endfunction

  // Bit flips and cuts against zlib's verdict
  function automatic void build_flips(int count);
    byte unsigned d[];
    byte unsigned s[];
    for (int k = 0; k < count; k++) begin
      int framing;
      int n;
      framing = $urandom_range(0, 2);
      n       = ($urandom_range(0, 1) == 0) ? $urandom_range(1, 300) : $urandom_range(300, 6000);
      case ($urandom_range(
          0, 2
      ))
        0: text_data(n, d);
        1: skewed_data(n, d);
        default: binary_data(n, d);
      endcase
      zdeflate(framing, $urandom_range(1, 9), d, s);
      for (int f = 0; f < $urandom_range(1, 3); f++) begin
        int bit_pos;
        bit_pos      = $urandom_range(0, s.size() * 8 - 1);
        s[bit_pos/8] = s[bit_pos/8] ^ byte'(1 << (bit_pos % 8));
      end
      if ($urandom_range(0, 3) == 0) begin
        byte unsigned t[];
        t = new[$urandom_range(0, s.size())];
        foreach (t[i]) t[i] = s[i];
        s = t;
      end
      add($sformatf("flip_%0d", k), framing, s, d.size() + 100, AnyError);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // DUT and stimulus
  // ---------------------------------------------------------------------------
  logic      clk_i;
  logic      rst_ni;
  logic      job_valid;
  logic      job_ready;
  djob_t     job;
  logic      src_valid;
  logic      src_ready;
  beat_t     src;
  logic      dict_req_valid;
  logic      dict_req_ready;
  dict_ref_t dict_req;
  logic      dict_valid;
  logic      dict_ready;
  beat_t     dict_beat;
  logic      out_valid;
  logic      out_ready;
  beat_t     out;
  logic      done_valid;
  logic      done_ready;
  job_done_t done;
  ecc_evt_t  hist_ecc_evt;
  ecc_inj_t  hist_ecc_inj;
  logic      tab_par_inj;
  int        ecc_corrected;
  int        ecc_uncorrectable;
  int        par_events;
  logic      tab_par_evt;
  logic      ctx_req_valid;
  logic      ctx_req_ready;
  ctx_req_t  ctx_req;
  logic      ctx_valid;
  logic      ctx_ready;
  beat_t     ctx_beat;
  int        ctx_expect   [$];
  int        ctx_open     [$];
  int        stall_pct;
  longint    cycle;

  abz_inflate #(
      .TabLanes (TabLanes),
      .SortLanes(SortLanes),
      .ClLanes  (ClLanes)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_valid_i   (job_valid),
      .job_ready_o   (job_ready),
      .job_i         (job),
      .src_valid_i   (src_valid),
      .src_ready_o   (src_ready),
      .src_i         (src),
      .dict_req_valid_o(dict_req_valid),
      .dict_req_ready_i(dict_req_ready),
      .dict_req_o    (dict_req),
      .dict_valid_i  (dict_valid),
      .dict_ready_o  (dict_ready),
      .dict_i        (dict_beat),
      .out_valid_o   (out_valid),
      .out_ready_i   (out_ready),
      .out_o         (out),
      .done_valid_o  (done_valid),
      .done_ready_i  (done_ready),
      .done_o        (done),
      .hist_ecc_inj_i(hist_ecc_inj),
      .hist_ecc_evt_o(hist_ecc_evt),
      .tab_par_inj_i (tab_par_inj),
      .tab_par_evt_o (tab_par_evt),
      .ctx_req_valid_o(ctx_req_valid),
      .ctx_req_ready_i(ctx_req_ready),
      .ctx_req_o     (ctx_req),
      .ctx_valid_o   (ctx_valid),
      .ctx_ready_i   (ctx_ready),
      .ctx_o         (ctx_beat)
  );

  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = ~clk_i;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  // Decoder trace for debugging, +trace
  bit trace_on;
  initial trace_on = $test$plusargs("trace");
  always @(posedge clk_i) begin
    if (trace_on && rst_ni) begin
      $display("%0d st %s nbits %0d win %h ent %p ev %b tok %b", cycle, u_dut.u_dec.state_q.name(),
               u_dut.u_dec.nbits_q, u_dut.u_dec.win_q[47:0], u_dut.u_dec.entry,
               u_dut.u_dec.entry_valid_q, u_dut.u_dec.tok_stage_valid_q);
      if (src_valid && src_ready) begin
        $display("%0d src beat %h n %0d last %b idx %0d pos %0d", cycle, src.data[47:0],
                 src.nbytes, src.last, src_idx, src_pos);
      end
    end
  end

  function automatic bit stall();
    return ($urandom_range(0, 99) < stall_pct);
  endfunction

  // Job and source drivers, clocked so that a handshake is judged on the values before the edge
  int batch_end;
  int job_idx;
  int src_idx;
  int src_pos;

  always @(posedge clk_i) begin
    if (rst_ni && (!job_valid || job_ready)) begin
      if (job_idx < batch_end && !stall()) begin
        job_valid   <= 1'b1;
        job.tag     <= tag_t'(job_idx);
        job.framing <= framing_e'(cases[job_idx].framing);
        job.src_len <= cases[job_idx].src.size();
        job.dst_len <= cases[job_idx].dst_len;
        job.dict    <= '{addr: addr_t'(job_idx), len: DictLenW'(cases[job_idx].dict.size())};
        job.stream  <= cases[job_idx].stream;
        if (cases[job_idx].stream.save) ctx_expect.push_back(job_idx);
        job_idx     <= job_idx + 1;
      end else begin
        job_valid <= 1'b0;
      end
    end
  end

  // Idle cycles after each source beat, drawn up to src_gap, for a bursty source. The source
  // also stops before byte hold_pos of job hold_job until the hold is moved.
  int src_gap;
  int src_hold;
  int hold_job;
  int hold_pos;

  always @(posedge clk_i) begin
    if (rst_ni && (!src_valid || src_ready)) begin
      if (src_hold > 0) begin
        src_hold  <= src_hold - 1;
        src_valid <= 1'b0;
      end else if (src_idx < batch_end && !stall() && !(src_idx == hold_job && src_pos == hold_pos))
      begin
        beat_t b;
        int    n;
        int    size;
        size   = cases[src_idx].src.size();
        n      = (size - src_pos > 32) ? 32 : size - src_pos;
        b.data = {8{$urandom}};
        for (int i = 0; i < n; i++) b.data[8*i+:8] = cases[src_idx].src[src_pos+i];
        b.nbytes = BeatCntW'(n);
        b.last   = (src_pos + n == size);
        b.err    = b.last ? cases[src_idx].src_err : ErrNone;
        src       <= b;
        src_valid <= 1'b1;
        src_hold  <= (src_gap == 0) ? 0 : $urandom_range(src_gap / 2, src_gap);
        if (src_pos + n == size) begin
          src_idx <= src_idx + 1;
          src_pos <= 0;
        end else begin
          src_pos <= src_pos + n;
        end
      end else begin
        src_valid <= 1'b0;
      end
    end
  end

  // Dictionary client: each request is checked against the dictionary jobs taken, in order, and
  // its stream starts dict_delay cycles after it, with stalls at stall_pct
  int     dict_taken   [$];
  int     dict_open    [$];
  longint dict_open_at [$];
  int     dict_pos;
  int     dict_delay;
  int     dict_requests;
  int     dict_req_fails;
  int     dict_discarded;
  int     dict_starved;
  int     preload_stalls;
  longint preload_bytes;
  longint preload_cycles;

  always @(posedge clk_i) begin
    if (rst_ni && job_valid && job_ready && job.dict.len != '0) begin
      dict_taken.push_back(int'(job.dict.addr));
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) dict_req_ready <= !stall();
    if (rst_ni && dict_req_valid && dict_req_ready) begin
      int k;
      dict_requests++;
      k = int'(dict_req.addr);
      if (dict_taken.size() == 0 || dict_taken[0] != k ||
          int'(dict_req.len) != cases[k].dict.size()) begin
        dict_req_fails++;
        $display("FAIL dictionary request for job %0d, %0d bytes, at cycle %0d, next taken %0d", k,
                 dict_req.len, cycle, (dict_taken.size() == 0) ? -1 : dict_taken[0]);
      end
      if (dict_taken.size() != 0) void'(dict_taken.pop_front());
      dict_open.push_back(k);
      dict_open_at.push_back(cycle);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && (!dict_valid || dict_ready)) begin
      if (dict_open.size() != 0 && cycle >= dict_open_at[0] + dict_delay && !stall()) begin
        beat_t b;
        int    k;
        int    n;
        int    size;
        k      = dict_open[0];
        size   = cases[k].dict.size();
        n      = (size - dict_pos > 32) ? 32 : size - dict_pos;
        b.data = {8{$urandom}};
        for (int i = 0; i < n; i++) b.data[8*i+:8] = cases[k].dict[dict_pos+i];
        b.nbytes = BeatCntW'(n);
        b.last   = (dict_pos + n == size);
        b.err    = (b.last && cases[k].dict_fail) ? ErrDictRead : ErrNone;
        dict_beat  <= b;
        dict_valid <= 1'b1;
        if (b.last) begin
          void'(dict_open.pop_front());
          void'(dict_open_at.pop_front());
          dict_pos <= 0;
        end else begin
          dict_pos <= dict_pos + n;
        end
      end else begin
        dict_valid <= 1'b0;
      end
    end
  end

  // Beats dropped for a failed job, and preload cycles lost with a beat waiting
  always @(posedge clk_i) begin
    if (rst_ni && u_dut.u_copy.pre_q) begin
      if (u_dut.u_copy.discard && dict_valid && dict_ready) dict_discarded++;
      if (!u_dut.u_copy.discard && dict_valid && !u_dut.u_copy.advance) preload_stalls++;
      if (!u_dut.u_copy.discard && dict_valid) preload_cycles++;
      if (u_dut.u_copy.advance && u_dut.u_copy.item_valid) begin
        preload_bytes += longint'(u_dut.u_copy.item.nbytes);
      end
      if (!dict_valid) dict_starved++;
    end
  end

  // Output and completion monitors
  int out_job;
  int done_job;

  bit out_hold;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      out_ready  <= !stall() && !out_hold;
      done_ready <= !stall();
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && out_valid && out_ready) begin
      for (int i = 0; i < int'(out.nbytes); i++) cases[out_job].out.push_back(out.data[8*i+:8]);
      if (out.last) out_job++;
    end
  end

  longint job_start[int];

  always @(posedge clk_i) begin
    if (rst_ni && job_valid && job_ready) job_start[int'(job.tag)] = cycle;
  end

  // Fault injection at the start of a marked job, or in mid-job when arm_single is set
  bit arm_single;

  always @(posedge clk_i) begin
    hist_ecc_inj <= '0;
    tab_par_inj  <= 1'b0;
    if (rst_ni && arm_single) begin
      hist_ecc_inj <= '{single: 1'b1, dual: 1'b0};
      arm_single = 1'b0;
    end
    if (rst_ni && job_valid && job_ready) begin
      if (cases[job_idx-1].inject == 1) hist_ecc_inj <= '{single: 1'b1, dual: 1'b0};
      if (cases[job_idx-1].inject == 2) hist_ecc_inj <= '{single: 1'b0, dual: 1'b1};
      if (cases[job_idx-1].inject == 3) tab_par_inj <= 1'b1;
    end
    if (rst_ni && hist_ecc_evt.corrected) ecc_corrected++;
    if (rst_ni && hist_ecc_evt.uncorrectable) ecc_uncorrectable++;
    if (rst_ni && tab_par_evt) par_events++;
  end

  // Decode paths that must be exercised
  int pair_tokens;
  int sub_reads;
  int bypass_copies;
  int history_copies;
  int full_dist_waits;

  always @(posedge clk_i) begin
    if (rst_ni && u_dut.u_dec.emit && u_dut.u_dec.state_q == abz_inflate_pkg::DecDecode &&
        u_dut.u_dec.entry.kind == abz_inflate_pkg::EntLit2) begin
      pair_tokens++;
    end
    if (rst_ni && u_dut.u_dec.sub_read) sub_reads++;
    if (rst_ni && u_dut.u_dec.state_q == abz_inflate_pkg::DecDecode && u_dut.u_dec.step_ready &&
        u_dut.u_dec.entry.kind == abz_inflate_pkg::EntLen && !u_dut.u_dec.can_emit &&
        !u_dut.u_dec.dist_ok[u_dut.u_dec.dist_off]) begin
      full_dist_waits++;
    end
    if (rst_ni && u_dut.u_copy.b_fire && u_dut.u_copy.b_q.copy) begin
      if (u_dut.u_copy.b_q.from_hist) history_copies++;
      else bypass_copies++;
    end
  end

  // Table starts against the literal/length writes still in flight
  int early_starts;
  int landing_starts;
  bit ll_pending_q;

  always @(posedge clk_i) begin
    bit pending;
    pending = 1'b0;
    for (int k = 0; k < ClLanes; k++) begin
      if (u_dut.u_dec.u_hdr.lw_valid_q[k] &&
          u_dut.u_dec.u_hdr.lw_start_q[k] < 10'(u_dut.u_dec.u_hdr.nlen_q)) begin
        pending = 1'b1;
      end
    end
    if (rst_ni && u_dut.u_dec.tab_start) begin
      if (pending) begin
        early_starts++;
        $display("FAIL table start at cycle %0d while a literal/length write is in flight", cycle);
      end else if (ll_pending_q) begin
        landing_starts++;
      end
    end
    ll_pending_q <= pending && rst_ni;
  end

  // Code-length symbols decoded ahead and then dropped, because a waiting symbol ran past the
  // bits it was decoded from, and headers stopped by the end of the source
  int hdr_redecodes;
  int hdr_refilled;
  int hdr_stuck;
  int redecodes_before;
  int burst_redecodes;

  always @(posedge clk_i) begin
    if (rst_ni && u_dut.u_dec.u_hdr.pend_valid_q && !u_dut.u_dec.u_hdr.pend_valid_d &&
        !u_dut.u_dec.u_hdr.finish && u_dut.u_dec.u_hdr.err == ErrNone &&
        !u_dut.u_dec.u_hdr.abort_i) begin
      hdr_redecodes++;
      if (u_dut.u_dec.u_hdr.pend_avail_q < u_dut.u_dec.u_hdr.nbits_i) hdr_refilled++;
    end
    if (rst_ni && u_dut.u_dec.u_hdr.pend_stuck) hdr_stuck++;
  end

  // Header and table cycles of dynamic blocks, measured at the full source rate
  int     dyn_blocks;
  longint dyn_cycles;
  int     dyn_max;
  int     dyn_run;
  bit     slow_source;

  always @(posedge clk_i) begin
    if (rst_ni && !slow_source) begin
      if (u_dut.u_dec.state_q inside {abz_inflate_pkg::DecDynHdr, abz_inflate_pkg::DecDynWait}) begin
        dyn_run++;
      end else if (dyn_run != 0) begin
        dyn_blocks++;
        dyn_cycles += dyn_run;
        if (dyn_run > dyn_max) dyn_max = dyn_run;
        if (dyn_run > 300) begin
          $display("long header: %0d cycles in job %0d, %0d lengths", dyn_run, job_idx - 1,
                   int'(u_dut.u_dec.u_hdr.nlen_q) + int'(u_dut.u_dec.u_hdr.ndist_q));
        end
        dyn_run = 0;
      end
    end
  end

  // Cycles of each throughput job by decoder phase, while one job runs at a time
  string phase_name[13] = '{
      "job accepted",
      "framing header",
      "block header, stored data",
      "dynamic header",
      "table build after header",
      "decode, token issued",
      "decode, secondary read",
      "decode, entry read",
      "decode, window refill",
      "decode, token FIFO full",
      "decode, end of block",
      "trailer and source drain",
      "copier and completion"
  };
  int phase_job = -1;
  bit phase_ended;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_job = -1;
    end else if (job_valid && job_ready) begin
      phase_job   = job_idx - 1;
      phase_ended = 1'b0;
      if (cases[phase_job].perf) cases[phase_job].phase[0]++;
    end else if (phase_job >= 0 && phase_job >= done_job && cases[phase_job].perf) begin
      int p;
      case (u_dut.u_dec.state_q)
        abz_inflate_pkg::DecFrame: p = 1;
        abz_inflate_pkg::DecBlkHdr, abz_inflate_pkg::DecStoredLen, abz_inflate_pkg::DecStored: p = 2;
        abz_inflate_pkg::DecDynHdr: p = 3;
        abz_inflate_pkg::DecDynWait: p = 4;
        abz_inflate_pkg::DecDecode: begin
          if (u_dut.u_dec.emit) p = 5;
          else if (u_dut.u_dec.sub_read) p = 6;
          else if (!u_dut.u_dec.entry_valid_q) p = 7;
          else if (u_dut.u_dec.nbits_q < 8'(abz_inflate_pkg::MaxTokenBits) &&
                   !u_dut.u_dec.src_exhausted) p = 8;
          else if (!u_dut.u_dec.can_emit) p = 9;
          else p = 10;
        end
        abz_inflate_pkg::DecTrailer, abz_inflate_pkg::DecDrain: p = 11;
        default: p = phase_ended ? 12 : 0;
      endcase
      cases[phase_job].phase[p]++;
      if (u_dut.u_dec.emit && u_dut.u_dec.emit_tok.kind == abz_inflate_pkg::TokEnd) begin
        phase_ended = 1'b1;
      end
    end
  end

  // Print the mean cycles per job of each phase over a set of cases
  function automatic void print_phases(string title, int idx[$]);
    real total;
    total = 0.0;
    if (idx.size() == 0) return;
    foreach (idx[i]) total += real'(cases[idx[i]].cycles);
    $display("phases of %s, %0d jobs, %0.1f cycles per job", title, idx.size(),
             total / idx.size());
    foreach (phase_name[p]) begin
      real sum;
      sum = 0.0;
      foreach (idx[i]) sum += real'(cases[idx[i]].phase[p]);
      $display("  %-28s %8.1f cycles per job %5.1f%%", phase_name[p], sum / idx.size(),
               (total == 0.0) ? 0.0 : 100.0 * sum / total);
    end
  endfunction

  // A completion is checked once the job's last output beat is in too
  job_done_t done_q[$];

  always @(posedge clk_i) begin
    if (rst_ni && done_valid && done_ready) done_q.push_back(done);
    while (done_q.size() > 0 && out_job > done_job) begin
      check_done(done_job, done_q.pop_front());
      done_job++;
    end
  end

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  // zlib's result for a case, with its dictionary when it has one
  function automatic int oracle(inf_case c, int cap, output byte unsigned z_out[],
                                output int consumed);
    if (c.dict.size() != 0) return inflate_dict(c.framing, c.src, c.dict, cap, z_out, consumed);
    return inflate_bytes(c.framing, c.src, cap, z_out, consumed);
  endfunction

  function automatic bit is_stream_err(err_e e);
    return (e >= ErrBlockType && e <= ErrIsize) || e == ErrDstOverflow;
  endfunction

  function automatic void check_done(int k, job_done_t d);
    inf_case      c;
    int           rc;
    int           consumed;
    byte unsigned z_out    [];
    bit           ok;
    string        why;
    err_e         want;
    c        = cases[k];
    ok       = 1'b1;
    why      = "";
    c.cycles = int'(cycle - job_start[k%16]);
    if (c.is_stream) begin
      check_stream(k, d);
      return;
    end

    if (c.framing == 3) begin
      rc = ZlibDataError;
    end else begin
      rc = oracle(c, c.dst_len, z_out, consumed);
    end
    if (c.out.size() > c.dst_len) begin
      ok  = 0;
      why = $sformatf(" %0d bytes sent past a %0d-byte destination", c.out.size(), c.dst_len);
    end
    if (d.tag != tag_t'(k)) begin
      ok  = 0;
      why = $sformatf("tag %0d", d.tag);
    end

    // A dictionary read error wins over everything else in the job, and comes before any output
    if (c.dict_fail) begin
      if (d.err != ErrDictRead) begin
        ok  = 0;
        why = {why, $sformatf(" err %s, expected ErrDictRead", d.err.name())};
      end
      if (d.bytes_produced != 0 || c.out.size() != 0) begin
        ok  = 0;
        why = {why, $sformatf(" %0d bytes out", c.out.size())};
      end
      if (d.bytes_consumed > c.src.size()) begin
        ok  = 0;
        why = {why, " consumed beyond the source"};
      end
      report(c, d, ok, why);
      return;
    end

    if (rc == DictWrong && (d.err != ErrZlibDict || c.out.size() != 0)) begin
      ok  = 0;
      why = {why, $sformatf(" zlib refuses the dictionary, err %s", d.err.name())};
    end

    if (c.inject >= 2 || c.src_err != ErrNone) begin
      if (d.err != err_e'(c.expect_err)) begin
        ok  = 0;
        why = {why, $sformatf(" err %s, expected %s", d.err.name(), err_e'(c.expect_err))};
      end
      if (d.bytes_produced != c.out.size()) begin
        ok  = 0;
        why = {why, " produced count"};
      end
      if (rc >= 0) begin
        foreach (c.out[i])
        if (i < z_out.size() && c.out[i] != z_out[i]) begin
          ok  = 0;
          why = {why, " output before the error differs"};
          break;
        end
      end
      if (c.src_err != ErrNone && d.bytes_consumed != ((rc >= 0) ? consumed : c.src.size())) begin
        ok  = 0;
        why = {why, " consumed"};
      end
      report(c, d, ok, why);
      return;
    end

    verdict_total++;
    if ((rc >= 0) == (d.err == ErrNone)) verdict_match++;

    if (rc >= 0) begin
      if (d.err != ErrNone) begin
        ok  = 0;
        why = {why, $sformatf(" err %s where zlib accepts", d.err.name())};
      end else begin
        if (c.out.size() != z_out.size()) begin
          ok  = 0;
          why = {why, $sformatf(" %0d bytes out, zlib %0d", c.out.size(), z_out.size())};
        end else begin
          foreach (z_out[i])
          if (c.out[i] != z_out[i]) begin
            ok  = 0;
            why = {why, $sformatf(" byte %0d differs", i)};
            break;
          end
        end
        if (d.bytes_consumed != consumed) begin
          ok  = 0;
          why = {why, $sformatf(" consumed %0d, zlib %0d", d.bytes_consumed, consumed)};
        end
        if (d.bytes_produced != z_out.size()) begin
          ok  = 0;
          why = {why, $sformatf(" produced %0d", d.bytes_produced)};
        end
        if (d.crc32 != crc32_bytes(z_out) || d.adler32 != adler32_bytes(z_out)) begin
          ok  = 0;
          why = {why, " checksums"};
        end
      end
      if (c.expect_err != FromZlib && c.expect_err != AnyError && c.expect_err != ErrNone) begin
        ok  = 0;
        why = {why, " zlib accepts a stream written to fail"};
      end
    end else begin
      if (c.expect_err == ErrNone) begin
        ok  = 0;
        why = {why, $sformatf(" zlib returns %0d for a stream written to pass", rc)};
      end
      if (d.err == ErrNone) begin
        ok  = 0;
        why = {why, $sformatf(" accepted where zlib returns %0d", rc)};
      end
      if (c.expect_err >= 0 && d.err != err_e'(c.expect_err)) begin
        want = err_e'(c.expect_err);
        ok   = 0;
        why  = {why, $sformatf(" err %s, expected %s", d.err.name(), want.name())};
      end
      if (d.bytes_produced != c.out.size()) begin
        ok  = 0;
        why = {why, $sformatf(" produced %0d but %0d bytes sent", d.bytes_produced, c.out.size())};
      end
      if (d.bytes_consumed > c.src.size()) begin
        ok  = 0;
        why = {why, " consumed beyond the source"};
      end
      if (d.err == ErrTruncated && d.bytes_consumed != c.src.size()) begin
        ok  = 0;
        why = {why, $sformatf(" truncated with consumed %0d", d.bytes_consumed)};
      end
      if (d.err == ErrDstOverflow) begin
        int           rc_full;
        int           consumed_full;
        byte unsigned full          [];
        rc_full = oracle(c, c.src.size() * 1100 + 70000, full, consumed_full);
        if (d.bytes_produced != c.dst_len || c.out.size() != c.dst_len) begin
          ok  = 0;
          why = {why, $sformatf(" overflow with %0d bytes", c.out.size())};
        end
        if (rc_full >= 0) begin
          foreach (c.out[i])
          if (c.out[i] != full[i]) begin
            ok  = 0;
            why = {why, " overflow output differs"};
            break;
          end
        end
      end
      if (!is_stream_err(d.err) && d.err != ErrDescField) begin
        ok  = 0;
        why = {why, $sformatf(" unexpected code %s", d.err.name())};
      end
    end

    report(c, d, ok, why);
  endfunction

  function automatic void report(inf_case c, job_done_t d, bit ok, string why);
    if (ok) begin
      $display("[%0t] ok   %-28s err %-16s in %6d out %6d cycles %7d", $time, c.name, d.err.name(),
               d.bytes_consumed, d.bytes_produced, c.cycles);
    end else begin
      string hex;
      fails++;
      $display("[%0t] FAIL %-28s err %-16s in %6d out %6d:%s", $time, c.name, d.err.name(),
               d.bytes_consumed, d.bytes_produced, why);
      hex = "";
      for (int i = 0; i < c.src.size() && i < 512; i++) hex = {hex, $sformatf("%02x", c.src[i])};
      $display("  framing %0d, %0d source bytes: %s%s", c.framing, c.src.size(), hex,
               (c.src.size() > 512) ? "..." : "");
    end
  endfunction

  // Run a batch of cases with a given stall rate
  task automatic run_batch(int first, int last, int pct);
    stall_pct = pct;
    batch_end = last;
    while (done_job < last) @(posedge clk_i);
  endtask

  // Output bytes per cycle on the corpus, compressed with zlib level 6, when +corpus=<dir> names
  // a folder made by the corpus script
  task automatic run_corpus();
    string dir;
    string line;
    int    fd;
    int    first;
    string cuts  [$];
    if (!$value$plusargs("corpus=%s", dir)) begin
      $display("corpus: no +corpus=<dir> given, corpus figures not measured");
      return;
    end
    fd = $fopen({dir, "/manifest.txt"}, "r");
    if (fd == 0) begin
      fails++;
      $display("FAIL corpus: cannot open %s/manifest.txt", dir);
      return;
    end
    first = cases.size();
    while ($fgets(
        line, fd
    ) > 0) begin
      string        name;
      string        cut;
      string        kind;
      int           size;
      int           bin;
      byte unsigned d    [];
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d %s %s", name, size, cut, kind) != 4) begin
        fails++;
        $display("FAIL corpus: cannot parse '%s'", line);
        continue;
      end
      if (size == 0) continue;
      bin = $fopen({dir, "/", name}, "rb");
      if (bin == 0) begin
        fails++;
        $display("FAIL corpus: cannot open %s", name);
        continue;
      end
      d = new[size];
      foreach (d[i]) d[i] = byte'($fgetc(bin));
      $fclose(bin);
      add_data({"corpus_", name}, 1, 6, d);
      cases[cases.size()-1].perf = 1'b1;
      cuts.push_back(cut);
    end
    $fclose(fd);
    for (int k = first; k < cases.size(); k++) run_batch(k, k + 1, 0);
    foreach (cuts[i]) begin
      $display("corpus %-52s %7d bytes %7d cycles %5.2f bytes/cycle", cases[first+i].name,
               cases[first+i].out.size(), cases[first+i].cycles,
               real'(cases[first+i].out.size()) / real'(cases[first+i].cycles));
    end
    foreach (cuts[j]) begin
      longint bytes;
      longint cycles;
      real    rate_sum;
      int     count;
      if (j > 0 && cuts[j] inside {cuts[0:j-1]}) continue;
      bytes    = 0;
      cycles   = 0;
      rate_sum = 0.0;
      count    = 0;
      foreach (cuts[i]) begin
        if (cuts[i] == cuts[j]) begin
          bytes += cases[first+i].out.size();
          cycles += cases[first+i].cycles;
          rate_sum += real'(cases[first+i].out.size()) / real'(cases[first+i].cycles);
          count++;
        end
      end
      $display("corpus %-8s %3d files: %5.2f bytes/cycle over all bytes, %5.2f mean of files%s",
               cuts[j], count, real'(bytes) / real'(cycles), rate_sum / count,
               (cuts[j] == "whole") ? " (target 2.5)" : "");
    end
    foreach (cuts[j]) begin
      int idx[$];
      if (j > 0 && cuts[j] inside {cuts[0:j-1]}) continue;
      foreach (cuts[i]) if (cuts[i] == cuts[j]) idx.push_back(first + i);
      print_phases({"corpus ", cuts[j]}, idx);
    end
  endtask

  // Reset in the middle of a long job, then a job in the first cycle after reset
  task automatic run_reset();
    byte unsigned d       [];
    int           aborted;
    int           next;
    text_data(60000, d);
    add_data("reset_victim", 1, 6, d);
    aborted = cases.size() - 1;
    text_data(3000, d);
    add_data("after_reset", 2, 6, d);
    next      = cases.size() - 1;
    stall_pct = 0;
    batch_end = aborted + 1;
    repeat (3000) @(posedge clk_i);
    $display("reset with job %0d in flight: %0d bytes out so far", aborted,
             cases[aborted].out.size());
    rst_ni    <= 1'b0;
    job_valid <= 1'b0;
    src_valid <= 1'b0;
    repeat (4) @(posedge clk_i);
    // Clear the valids again, because the drivers can have set them at the edge that asserted reset
    job_valid <= 1'b0;
    src_valid <= 1'b0;
    job_idx   = next;
    src_idx   = next;
    src_pos   = 0;
    out_job   = next;
    done_job  = next;
    batch_end = next + 1;
    done_q.delete();
    dict_taken.delete();
    dict_open.delete();
    dict_open_at.delete();
    dict_pos   = 0;
    dict_valid <= 1'b0;
    rst_ni <= 1'b1;
    while (done_job < next + 1) @(posedge clk_i);
  endtask

  // Empty stored blocks up to at least byte n of the stream, which produce no output
  function automatic void pad_stored(bit_writer w, int n);
    while (w.bytes.size() < n) begin
      w.put_empty_stored();
    end
  endfunction

  // Next beat boundary at least 24 bytes past the stream written so far, and padding past it.
  // The margin keeps the last token before the hold inside the bytes sent, whatever the decoder
  // looks ahead.
  function automatic int hold_point(bit_writer w);
    int n;
    n = ((w.bytes.size() + 24 + 31) / 32) * 32;
    pad_stored(w, n + 8);
    return n;
  endfunction

  // Wait at a source hold until the copier has long written the bytes before it
  task automatic settle_at(int k, int pos);
    hold_job = k;
    hold_pos = pos;
    while (!(src_idx == k && src_pos == pos && !src_valid)) @(posedge clk_i);
    repeat (400) @(posedge clk_i);
  endtask

  // Single-bit error in the history word after the bytes that matches read. The reset makes
  // byte 0 of the job start a history word, and the injection is armed while the source is held
  // after 256 bytes of output, so it lands in bytes 256 to 263. Matches that end exactly at
  // byte 256 read that word without using it, so they must not count it.
  task automatic run_unused_word();
    bit_writer  w;
    block_coder fc;
    byte unsigned s[];
    int holds[3];
    int k;
    int base_count;
    int uncorr;
    int unused_count;
    fc = fixed_coder();
    w  = new();

    // Literals 0 to 255, then hold
    w.put(0, 1);
    w.put(1, 2);
    for (int i = 0; i < 256; i++) fc.lit(w, $urandom_range(0, 255));
    fc.eob(w);
    holds[0] = hold_point(w);

    // Literals 256 to 383, the first word of them injected, then hold
    w.put(0, 1);
    w.put(1, 2);
    for (int i = 0; i < 128; i++) fc.lit(w, $urandom_range(0, 255));
    fc.eob(w);
    holds[1] = hold_point(w);

    // Matches from the words before byte 256, ending at it or inside it
    w.put(0, 1);
    w.put(1, 2);
    fc.match(w, 8, 136);
    fc.match(w, 5, 141);
    fc.match(w, 20, 297);
    fc.match(w, 40, 201);
    fc.eob(w);
    holds[2] = hold_point(w);

    // Match that uses the injected word
    w.put(1, 1);
    w.put(1, 2);
    fc.match(w, 16, 201);
    fc.eob(w);
    w.get(s);
    add("ecc_unused_word", 0, s, 473, ErrNone);
    k = cases.size() - 1;

    // Reset with nothing in flight
    rst_ni <= 1'b0;
    repeat (4) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);

    // Arm at the first hold, count the events of the third block alone
    stall_pct = 0;
    batch_end = k + 1;
    settle_at(k, holds[0]);
    arm_single = 1'b1;
    repeat (4) @(posedge clk_i);
    settle_at(k, holds[1]);
    base_count = ecc_corrected + ecc_uncorrectable;
    settle_at(k, holds[2]);
    unused_count = ecc_corrected + ecc_uncorrectable - base_count;
    base_count   = ecc_corrected;
    uncorr       = ecc_uncorrectable;
    hold_job     = -1;
    while (done_job < k + 1) @(posedge clk_i);
    $display("history events: %0d from matches ending at the injected word, %0d corrected after",
             unused_count, ecc_corrected - base_count);
    if (unused_count != 0) begin
      fails++;
      $display("FAIL %0d history events for a word that was read but not used", unused_count);
    end
    if (ecc_corrected == base_count || ecc_uncorrectable != uncorr) begin
      fails++;
      $display("FAIL the match that used the injected word did not count a corrected error");
    end
  endtask

  // Literals and then a length with an unused distance code, with the output held until the
  // token FIFO is full. The literal count is swept over the buffering behind the decoder, so
  // that some case meets the length while the FIFO has no room.
  task automatic run_full_dist();
    block_coder fc;
    int         first;
    fc    = fixed_coder();
    first = cases.size();
    for (int n = 80; n <= 140; n++) begin
      bit_writer    w;
      byte unsigned s[];
      w = new();
      w.put(1, 1);
      w.put(1, 2);
      for (int i = 0; i < n; i++) fc.lit(w, $urandom_range(0, 143));
      fc.sym(w, 257);
      w.put_code(30, 5);

      // Pad with set bits, because zeros left above the window count would pass its check
      for (int i = 0; i < 32; i++) w.put(8'hff, 8);
      w.get(s);
      add($sformatf("full_fifo_dist_%0d", n), 0, s, n + 16, ErrDistSym);
    end

    // Hold the output while each job fills the buffers
    stall_pct = 0;
    for (int k = first; k < cases.size(); k++) begin
      out_hold  = 1'b1;
      batch_end = k + 1;
      repeat (400) @(posedge clk_i);
      out_hold = 1'b0;
      while (done_job < k + 1) @(posedge clk_i);
    end
    $display("unused distance codes met with a full token FIFO: %0d cycles", full_dist_waits);
    if (full_dist_waits == 0) begin
      fails++;
      $display("FAIL no unused distance code was met with a full token FIFO");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Preset dictionaries
  // ---------------------------------------------------------------------------
  // Text with pieces of the dictionary in it, so that matches reach back into it
  function automatic void dict_data(byte unsigned dict[], int n, output byte unsigned d[]);
    text_data(n, d);
    for (int k = 0; k < n / 40 && dict.size() >= 3; k++) begin
      int len;
      int from;
      int to;
      len = $urandom_range(3, 60);
      if (len > dict.size()) len = dict.size();
      if (len > n) break;
      from = $urandom_range(0, dict.size() - len);
      to   = $urandom_range(0, n - len);
      for (int i = 0; i < len; i++) d[to+i] = dict[from+i];
    end
  endfunction

  function automatic void add_dict(string name, int framing, byte unsigned src[],
                                   byte unsigned dict[], int dst_len,
                                   int expect_err = FromZlib);
    add(name, framing, src, dst_len, expect_err);
    cases[cases.size()-1].dict = dict;
  endfunction

  // Compress with zlib's deflateSetDictionary and add the job with that dictionary
  function automatic void add_dict_data(string name, int framing, int level, byte unsigned data[],
                                        byte unsigned dict[]);
    byte unsigned s[];
    if (deflate_dict(framing, level, data, dict, s) < 0) begin
      $fatal(1, "zlib deflate with a dictionary failed");
    end
    add_dict(name, framing, s, dict, data.size());
  endfunction

  // Fixed block of literals, one match and a closing literal
  function automatic void reach_stream(int nlit, int mlen, int distance, output byte unsigned s[]);
    bit_writer  w;
    block_coder fc;
    fc = fixed_coder();
    w  = new();
    w.put(1, 1);
    w.put(1, 2);
    for (int i = 0; i < nlit; i++) fc.lit(w, $urandom_range(0, 255));
    fc.match(w, mlen, distance);
    fc.lit(w, 8'h21);
    fc.eob(w);
    w.get(s);
  endfunction

  // zlib framing with FDICT and a given DICTID around a raw stream
  function automatic void zlib_wrap_dict(byte unsigned raw[], byte unsigned data[],
                                         int unsigned dictid, output byte unsigned s[]);
    int unsigned adler;
    adler = adler32_bytes(data);
    s     = new[raw.size() + 10];
    s[0]  = 8'h78;
    s[1]  = 8'hbb;
    for (int i = 0; i < 4; i++) s[2+i] = byte'(dictid >> (24 - 8 * i));
    foreach (raw[i]) s[i+6] = raw[i];
    for (int i = 0; i < 4; i++) s[raw.size()+6+i] = byte'(adler >> (24 - 8 * i));
  endfunction

  // Count the dictionary jobs from first on
  function automatic int dict_jobs(int first);
    int n;
    n = 0;
    for (int k = first; k < cases.size(); k++) if (cases[k].dict.size() != 0) n++;
    return n;
  endfunction

  task automatic run_dict();
    byte unsigned d       [];
    byte unsigned dict    [];
    byte unsigned other   [];
    byte unsigned s       [];
    byte unsigned raw     [];
    int           first;
    int           start;
    int           consumed;
    int           lens    [5] = '{1, 8, 9, 4096, 32768};
    int           requests;
    int           stalls;
    int           discarded;
    longint       pre_bytes;
    longint       pre_cycles;
    start    = cases.size();
    requests = dict_requests;

    // Dictionary lengths in both framings, and streams that reach its first byte or past it
    first = cases.size();
    foreach (lens[j]) begin
      text_data(lens[j], dict);
      if (lens[j] == 32768) random_data(lens[j], dict);
      dict_data(dict, 6000, d);
      add_dict_data($sformatf("dict_%0d_raw", lens[j]), 0, 6, d, dict);
      add_dict_data($sformatf("dict_%0d_zlib", lens[j]), 1, 9, d, dict);
      if (lens[j] < 32768) begin
        for (int nlit = 0; nlit <= 40; nlit += 40) begin
          reach_stream(nlit, 20, nlit + lens[j], s);
          add_dict($sformatf("dict_%0d_reach_first_%0d", lens[j], nlit), 0, s, dict, nlit + 21,
                   ErrNone);
          reach_stream(nlit, 20, nlit + lens[j] + 1, s);
          add_dict($sformatf("dict_%0d_reach_past_%0d", lens[j], nlit), 0, s, dict, nlit + 21,
                   ErrDistTooFar);
        end
      end else begin
        reach_stream(0, 258, 32768, s);
        add_dict("dict_32768_reach_first", 0, s, dict, 259, ErrNone);
        reach_stream(100, 258, 32768, s);
        add_dict("dict_32768_reach_full", 0, s, dict, 359, ErrNone);
      end
    end

    // A match into the dictionary in a zlib stream with FDICT, written by hand
    text_data(300, dict);
    reach_stream(10, 30, 310, raw);
    if (inflate_dict(0, raw, dict, 100, d, consumed) < 0) $fatal(1, "zlib refused a reach stream");
    zlib_wrap_dict(raw, d, dict_adler32(dict), s);
    add_dict("dict_zlib_reach_first", 1, s, dict, d.size(), ErrNone);

    // FDICT with the wrong dictionary, with none, and a zlib stream without FDICT given one
    text_data(4096, dict);
    dict_data(dict, 5000, d);
    zdeflate_dict_pair(d, dict, s);
    other = new[dict.size()](dict);
    other[100] = other[100] ^ 8'h01;
    add_dict("dict_wrong_byte", 1, s, other, d.size(), ErrZlibDict);
    other = new[dict.size() - 1](dict);
    add_dict("dict_wrong_length", 1, s, other, d.size(), ErrZlibDict);
    add("dict_fdict_none", 1, s, d.size(), ErrZlibDict);
    zdeflate(1, 6, d, s);
    add_dict("dict_unused_zlib", 1, s, dict, d.size(), ErrNone);
    reach_stream(40, 10, 41, raw);
    zlib_wrap(raw, d, 8'h78, 8'h80, s);
    add_dict("dict_unused_too_far", 1, s, dict, 100, ErrDistTooFar);
    reach_stream(40, 10, 40, raw);
    if (inflate_bytes(0, raw, 100, d, consumed) < 0) $fatal(1, "zlib refused a reach stream");
    zlib_wrap(raw, d, 8'h78, 8'h80, s);
    add_dict("dict_unused_in_reach", 1, s, dict, 100, ErrNone);

    // Back-to-back jobs with and without dictionaries
    for (int k = 0; k < 12; k++) begin
      text_data(2000 + 500 * k, d);
      add_data($sformatf("nodict_between_%0d", k), k % 3, 6, d);
      text_data(1 + $urandom_range(0, 32767), dict);
      dict_data(dict, $urandom_range(0, 9000), d);
      add_dict_data($sformatf("dict_between_%0d", k), k % 2, $urandom_range(1, 9), d, dict);
    end

    $display("dictionaries, no stalls: %0d jobs", cases.size() - start);
    stalls     = preload_stalls;
    pre_bytes  = preload_bytes;
    pre_cycles = preload_cycles;
    run_batch(start, cases.size(), 0);
    stalls     = preload_stalls - stalls;
    pre_bytes  = preload_bytes - pre_bytes;
    pre_cycles = preload_cycles - pre_cycles;
    $display("preload: %0d bytes in %0d cycles with a beat waiting, %5.2f bytes/cycle (8 wanted)",
             pre_bytes, pre_cycles, real'(pre_bytes) / real'(pre_cycles));
    if (stalls != 0 || pre_cycles == 0) begin
      fails++;
      $display("FAIL the copier held a waiting dictionary beat in %0d preload cycles", stalls);
    end

    // Repeat them under stalls and a slow dictionary stream
    first = cases.size();
    for (int k = start; k < first; k++) begin
      add(cases[k].name, cases[k].framing, cases[k].src, cases[k].dst_len, cases[k].expect_err);
      cases[cases.size()-1].dict = cases[k].dict;
    end
    $display("dictionaries, stalls and a late dictionary stream");
    dict_delay = 60;
    run_batch(first, cases.size(), 30);

    // Failed jobs whose dictionaries are dropped, each followed by a job with another one
    discarded = dict_discarded;
    for (int k = 0; k < 8; k++) begin
      random_data(16384, dict);
      s = '{8'h07};
      add_dict($sformatf("dict_failed_btype_%0d", k), 0, s, dict, 100, ErrBlockType);
      text_data(16384, other);
      dict_data(other, 3000, d);
      add_dict_data($sformatf("dict_after_failed_%0d", k), 0, 6, d, other);
      s = '{8'h78, 8'h9d, 8'h00};
      add_dict($sformatf("dict_failed_header_%0d", k), 1, s, dict, 100, ErrZlibHeader);
      add_dict_data($sformatf("dict_after_header_%0d", k), 1, 6, d, other);
    end
    for (int k = cases.size() - 32; k < cases.size(); k += 4) begin
      dict_delay = (k % 8 == 0) ? 0 : 300;
      run_batch(k, k + 4, (k % 8 == 0) ? 20 : 0);
    end
    dict_delay = 0;
    discarded  = dict_discarded - discarded;
    $display("dictionary beats dropped for failed jobs: %0d", discarded);
    if (discarded == 0) begin
      fails++;
      $display("FAIL no dictionary beat of a failed job was dropped");
    end

    // Dictionary read errors, alone and beside stream and source errors
    first = cases.size();
    text_data(4096, dict);
    dict_data(dict, 5000, d);
    add_dict_data("dict_read_error", 0, 6, d, dict);
    cases[cases.size()-1].dict_fail = 1'b1;
    add_dict_data("dict_read_next", 0, 6, d, dict);
    s = '{8'h07};
    add_dict("dict_read_btype", 0, s, dict, 100, ErrDictRead);
    cases[cases.size()-1].dict_fail = 1'b1;
    zdeflate_dict_pair(d, dict, s);
    other = new[dict.size()](dict);
    other[7] = ~other[7];
    add_dict("dict_read_wrong", 1, s, other, d.size(), ErrDictRead);
    cases[cases.size()-1].dict_fail = 1'b1;
    s = new[s.size() / 2](s);
    add_dict("dict_read_truncated", 1, s, dict, d.size(), ErrDictRead);
    cases[cases.size()-1].dict_fail = 1'b1;
    zdeflate_dict_pair(d, dict, s);
    add_dict("dict_read_src_error", 1, s, dict, d.size(), ErrDictRead);
    cases[cases.size()-1].dict_fail = 1'b1;
    cases[cases.size()-1].src_err   = ErrSrcRead;
    add_dict("dict_src_error", 1, s, dict, d.size(), ErrSrcRead);
    cases[cases.size()-1].src_err = ErrSrcRead;
    add_dict_data("dict_read_after", 1, 6, d, dict);
    for (int k = first; k < cases.size(); k++) begin
      dict_delay = (k % 2 == 0) ? 0 : 200;
      run_batch(k, k + 1, 10);
    end
    dict_delay = 0;

    // Damaged streams with dictionaries against zlib's verdicts
    first = cases.size();
    for (int k = 0; k < 40; k++) begin
      int framing;
      framing = k % 2;
      text_data($urandom_range(1, 32768), dict);
      dict_data(dict, $urandom_range(1, 6000), d);
      if (deflate_dict(framing, $urandom_range(1, 9), d, dict, s) < 0) begin
        $fatal(1, "zlib deflate with a dictionary failed");
      end
      for (int f = 0; f < $urandom_range(1, 3); f++) begin
        int bit_pos;
        bit_pos      = $urandom_range(0, s.size() * 8 - 1);
        s[bit_pos/8] = s[bit_pos/8] ^ byte'(1 << (bit_pos % 8));
      end
      if ($urandom_range(0, 3) == 0) s = new[$urandom_range(0, s.size())](s);
      add_dict($sformatf("dict_flip_%0d", k), framing, s, dict, d.size() + 100, AnyError);
    end
    run_batch(first, cases.size(), 10);

    // One request for each dictionary job, and every stream taken to its end
    $display("dictionary requests: %0d for %0d dictionary jobs, %0d streams open", 
             dict_requests - requests, dict_jobs(start), dict_open.size());
    if (dict_requests - requests != dict_jobs(start) || dict_req_fails != 0 ||
        dict_open.size() != 0 || dict_taken.size() != 0) begin
      fails++;
      $display("FAIL dictionary requests or streams out of step with the jobs");
    end
  endtask

`include "tb_inflate_stream.svh"
`include "tb_inflate_runs.svh"

  // zlib stream with FDICT for data and dictionary
  function automatic void zdeflate_dict_pair(byte unsigned data[], byte unsigned dict[],
                                             output byte unsigned s[]);
    if (deflate_dict(1, 6, data, dict, s) < 0) $fatal(1, "zlib deflate with a dictionary failed");
  endfunction

  // Output bytes per cycle on level-6 streams
  task automatic run_perf();
    byte unsigned d      [];
    int           first;
    longint       bytes;
    longint       cycles;
    string        kinds  [4 ] = '{"text", "skewed", "binary", "random"};
    first = cases.size();
    for (int k = 0; k < 4; k++) begin
      for (int sz = 0; sz < 3; sz++) begin
        int n;
        n = (sz == 0) ? 4096 : ((sz == 1) ? 65536 : 100000);
        case (k)
          0: text_data(n, d);
          1: skewed_data(n, d);
          2: binary_data(n, d);
          default: random_data(n, d);
        endcase
        add_data($sformatf("perf_%s_%0d", kinds[k], n), 1, 6, d);
        cases[cases.size()-1].perf = 1'b1;
      end
    end
    for (int k = first; k < cases.size(); k++) begin
      run_batch(k, k + 1, 0);
    end
    bytes  = 0;
    cycles = 0;
    for (int k = first; k < cases.size(); k++) begin
      $display("perf %-22s %7d bytes %7d cycles %5.2f bytes/cycle", cases[k].name,
               cases[k].out.size(), cases[k].cycles,
               real'(cases[k].out.size()) / real'(cases[k].cycles));
      if (k - first < 9) begin
        bytes += cases[k].out.size();
        cycles += cases[k].cycles;
      end
    end
    $display("perf level-6 text, skewed and binary: %5.2f bytes/cycle (target 2.5)",
             real'(bytes) / real'(cycles));
  endtask

  initial begin
    longint watchdog;
    int     first;
    int     n_random;
    int     n_flips;
    $display("tb_inflate: %0d table lanes, %0d sort lanes, %0d code-length lanes", TabLanes,
             SortLanes, ClLanes);
    fails             = 0;
    verdict_total     = 0;
    verdict_match     = 0;
    out_job           = 0;
    done_job          = 0;
    batch_end         = 0;
    job_idx           = 0;
    src_idx           = 0;
    src_pos           = 0;
    cycle             = 0;
    dec_job           = 0;
    kick_wait         = 0;
    kick_done         = 1'b1;
    stall_pct         = 0;
    ecc_corrected     = 0;
    ecc_uncorrectable = 0;
    par_events        = 0;
    dyn_blocks        = 0;
    dyn_cycles        = 0;
    dyn_max           = 0;
    dyn_run           = 0;
    slow_source       = 1'b0;
    src_gap           = 0;
    src_hold          = 0;
    hold_job          = -1;
    hold_pos          = 0;
    arm_single        = 1'b0;
    out_hold          = 1'b0;
    full_dist_waits   = 0;
    early_starts      = 0;
    hdr_redecodes     = 0;
    hdr_refilled      = 0;
    hdr_stuck         = 0;
    burst_redecodes   = 0;
    landing_starts    = 0;
    dict_pos          = 0;
    dict_delay        = 0;
    dict_requests     = 0;
    dict_req_fails    = 0;
    dict_discarded    = 0;
    dict_starved      = 0;
    preload_stalls    = 0;
    preload_bytes     = 0;
    preload_cycles    = 0;
    stream_total      = 0;
    stream_match      = 0;
    stream_serial     = 0;
    ctx_pos           = 0;
    ctx_requests      = 0;
    ctx_bytes         = 0;
    dict_valid        = 1'b0;
    dict_beat         = '0;
    dict_req_ready    = 1'b0;
    ctx_req_ready     = 1'b1;
    ctx_ready         = 1'b1;
    rst_ni            = 1'b0;
    job_valid         = 1'b0;
    job               = '0;
    src_valid         = 1'b0;
    src               = '0;
    out_ready         = 1'b0;
    done_ready        = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);

    fork
      begin
        $display("directed streams");
        build_directed();
        build_restarts();
        run_batch(0, cases.size(), 0);
        check_restarts();
        first = cases.size();
        $display("fault injection and source errors");
        build_faults();
        for (int k = first; k < cases.size(); k++) run_batch(k, k + 1, 0);
        if (ecc_corrected == 0 || ecc_uncorrectable == 0 || par_events == 0) begin
          fails++;
          $display("FAIL fault events: corrected %0d uncorrectable %0d parity %0d", ecc_corrected,
                   ecc_uncorrectable, par_events);
        end
        $display("preset dictionaries");
        run_dict();
        $display("streams across jobs");
        run_stream_flush();
        run_stream_blocks();
        run_stream_errors();
        run_stream_flips(60);
        $display("single-bit error in an unused history word");
        run_unused_word();
        $display("unused distance code with a full token FIFO");
        run_full_dist();
        $display("literal runs at a cut and at an overflow");
        run_runs();
        first = cases.size();
        $display("zlib streams, random backpressure");
        if (!$value$plusargs("random=%d", n_random)) n_random = 60;
        build_random(n_random);
        run_batch(first, cases.size(), 30);
        first = cases.size();
        $display("bit flips");
        if (!$value$plusargs("flips=%d", n_flips)) n_flips = 60;
        build_flips(n_flips);
        run_batch(first, cases.size(), 10);
        $display("reset in mid-traffic");
        run_reset();
        $display("throughput");
        run_perf();
        run_corpus();
        first = cases.size();
        $display("zlib streams, slow source");
        build_random(8);
        slow_source = 1'b1;
        run_batch(first, cases.size(), 95);
        first = cases.size();
        $display("long dynamic headers, bursty source");
        build_long_headers(12);
        redecodes_before = hdr_redecodes;
        src_gap          = 48;
        run_batch(first, cases.size(), 0);
        src_gap = 0;
        burst_redecodes = hdr_redecodes - redecodes_before;
      end
      begin
        watchdog = 0;
        while (watchdog < WatchdogCycles) begin
          @(posedge clk_i);
          watchdog++;
        end
        $display("TEST FAILED: watchdog after %0d cycles, %0d of %0d jobs done", watchdog,
                 done_job, cases.size());
        $fatal(1, "watchdog");
      end
    join_any
    disable fork;

    $display("verdicts matching zlib: %0d of %0d", verdict_match, verdict_total);
    $display("stream jobs matching the model: %0d of %0d, %0d saves, %0d history bytes",
             stream_match, stream_total, ctx_requests, ctx_bytes);
    $display(
        "two-literal entries %0d, secondary reads %0d, copies from history %0d, from bypass %0d",
        pair_tokens, sub_reads, history_copies, bypass_copies);
    if (pair_tokens == 0 || sub_reads == 0 || history_copies == 0 || bypass_copies == 0) begin
      fails++;
      $display("FAIL a decode path was never exercised");
    end
    $display("table starts as the last literal/length write lands: %0d, before it lands: %0d",
             landing_starts, early_starts);
    if (early_starts != 0 || landing_starts == 0) begin
      fails++;
      $display("FAIL table start against the literal/length writes");
    end
    $display("code-length symbols decoded again: %0d times, %0d after a refill, %0d bursty",
             hdr_redecodes, hdr_refilled, burst_redecodes);
    $display("headers stopped at the source end: %0d", hdr_stuck);
    if (hdr_redecodes == 0 || hdr_refilled == 0 || burst_redecodes == 0) begin
      fails++;
      $display("FAIL code-length symbols were not decoded again, or never after a refill");
    end
    $display("dynamic headers: %0d blocks, %0d cycles average, %0d most (target 300)", dyn_blocks,
             (dyn_blocks == 0) ? 0 : dyn_cycles / dyn_blocks, dyn_max);
    if (fails == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d cases", fails, cases.size());
    $finish;
  end

endmodule
