// Whole-job compression model

typedef enum int {
  BlockStored  = 0,
  BlockFixed   = 1,
  BlockDynamic = 2
} abz_block_type_e;

// Summary of one block as the model emitted it
typedef struct {
  int unsigned start;
  int unsigned len;
  int unsigned tokens;
  int unsigned start_bit;
  abz_block_type_e kind;
  int unsigned stored_bits;
  int unsigned fixed_bits;
  int unsigned dyn_bits;
  int unsigned hdr_bits;
  bit final_block;
} abz_block_info_t;

class abz_deflate_model;

  abz_lz_model lz;
  abz_tree_model tree;
  abz_bit_writer writer;

  // Results of the last job
  abz_lz_tok_t toks[$];
  int unsigned block_ends[$];
  abz_block_info_t blocks[$];
  int unsigned crc32;
  int unsigned adler32;
  int unsigned dict_adler32;

  // Block events over every job since construction, for coverage
  int unsigned events[string];

  // Stream settings of the job being encoded; compress() and encode() alone leave them clear
  protected bit stream_cont = 0;
  protected bit stream_more = 0;
  protected int unsigned seed_crc32 = 0;
  protected int unsigned seed_adler32 = 1;
  protected longint unsigned seed_total = 0;

  // Effort of the job being compressed, which sets FLEVEL and XFL
  protected int unsigned job_effort = 0;

  function new();
    lz     = new();
    tree   = new();
    writer = new();
  endfunction

  // Compress one job: match, then encode
  function void compress(input byte unsigned data[], input int framing, ref byte unsigned out[$],
                         input byte unsigned dict[] = {}, input int unsigned effort = 0);
    if (dict.size() > CompDictMax)
      $error("abz_deflate_model: dictionary of %0d bytes is over %0d", dict.size(), CompDictMax);
    if (dict.size() != 0 && framing == int'(FrameGzip) && !stream_cont)
      $error("abz_deflate_model: gzip framing with a dictionary");
    toks.delete();
    block_ends.delete();
    lz.run(data, toks, block_ends, dict, effort);
    job_effort = (effort > EffortMax) ? EffortMax : effort;
    encode(data, toks, block_ends, framing, out, dict);
    job_effort = 0;
  endfunction

  // Compress one job of a stream. A cont job is primed with history and writes no header, a more
  // job ends with a sync flush instead of BFINAL and the trailer, and the trailer of the last job
  // covers the whole stream through the seeds.
  function void compress_stream(input byte unsigned data[], input int framing,
                                ref byte unsigned out[$], input byte unsigned history[],
                                input bit cont, input bit more, input int unsigned crc32_seed,
                                input int unsigned adler32_seed, input longint unsigned total_seed,
                                input int unsigned effort = 0);
    stream_cont  = cont;
    stream_more  = more;
    seed_crc32   = crc32_seed;
    seed_adler32 = adler32_seed;
    seed_total   = total_seed;
    compress(data, framing, out, history, effort);
    stream_cont  = 0;
    stream_more  = 0;
    seed_crc32   = 0;
    seed_adler32 = 1;
    seed_total   = 0;
  endfunction

  protected function void note(string name);
    if (!events.exists(name)) events[name] = 0;
    events[name]++;
  endfunction

  // Record the kind of block for coverage
  protected function void note_block(abz_block_info_t info, int unsigned dist_freq[30]);
    int unsigned used = 0;
    foreach (dist_freq[d]) if (dist_freq[d] != 0) used++;
    case (info.kind)
      BlockStored: note((info.len > 65535) ? "stored block split at 65,535" : "stored block");
      BlockFixed:  note((info.len == 0) ? "fixed block, empty" : "fixed block");
      default: begin
        note("dynamic block");
        if (used == 0) note("dynamic block without distance codes");
        if (used == 1) note("dynamic block with one distance code");
        if (info.dyn_bits == info.fixed_bits) note("fixed and dynamic tie");
      end
    endcase
    if (info.start_bit != 0) note("block starting inside a byte");
  endfunction

  // Stored size of a block of len bytes starting at bit position pos
  static function int unsigned stored_bits(int unsigned len, int unsigned pos);
    int unsigned pieces = (len > 65535) ? (len + 65534) / 65535 : 1;
    return 8 * len + 40 * pieces - 5 + ((13 - pos) % 8);
  endfunction

  // Compression level fields of an effort
  static function int unsigned zlib_level(int unsigned effort);
    return (effort > 3) ? 3 : effort;
  endfunction

  static function byte unsigned gzip_xfl(int unsigned effort);
    return (effort == 0) ? 8'h04 : (effort == 4) ? 8'h02 : 8'h00;
  endfunction

  // Framing header of a job
  protected function void write_header(input int framing, input bit has_dict);
    if (framing == int'(FrameZlib)) begin
      bit [15:0] header;

      // Fill FCHECK so that the header is a multiple of 31
      header = {8'h68, 2'(zlib_level(job_effort)), has_dict, 5'd0};
      header[4:0] = 5'((31 - int'(header) % 31) % 31);
      writer.put_byte(header[15:8]);
      writer.put_byte(header[7:0]);
      if (has_dict) for (int k = 3; k >= 0; k--) writer.put_byte(8'(dict_adler32 >> (8 * k)));
    end else if (framing == int'(FrameGzip)) begin
      byte unsigned gzip_header[10] = '{8'h1f, 8'h8b, 8'h08, 0, 0, 0, 0, 0, 8'h04, 8'hff};
      gzip_header[8] = gzip_xfl(job_effort);
      foreach (gzip_header[i]) writer.put_byte(gzip_header[i]);
    end
  endfunction

  // Encode given tokens and block ends into a framed stream
  function void encode(input byte unsigned data[], input abz_lz_tok_t tokens[$],
                       input int unsigned ends[$], input int framing, ref byte unsigned out[$],
                       input byte unsigned dict[] = {});
    int unsigned tok_index = 0;
    int unsigned start = 0;
    int unsigned cuts          [$];

    writer.clear();
    blocks.delete();
    crc32   = abz_checksum::crc32_update(seed_crc32, data);
    adler32 = abz_checksum::adler32_update(seed_adler32, data);
    dict_adler32 = abz_checksum::adler32(dict);

    // Write the framing header, with FDICT and DICTID for a dictionary. A cont job has none,
    // because the first job of its stream wrote it.
    if (!stream_cont) write_header(framing, dict.size() != 0);

    // An empty job or a missing last cut still makes one final block
    cuts = ends;
    if (cuts.size() == 0 || cuts[$] != data.size()) cuts.push_back(data.size());

    foreach (cuts[b]) begin
      abz_lz_tok_t block_toks[$];
      while (tok_index < tokens.size() && tokens[tok_index].pos < cuts[b]) begin
        block_toks.push_back(tokens[tok_index]);
        tok_index++;
      end
      encode_block(data, start, cuts[b] - start, block_toks, b == cuts.size() - 1 && !stream_more);
      start = cuts[b];
    end

    // End a more job with an empty stored block and no trailer
    if (stream_more) begin
      writer.put(0, 3);
      writer.align();
      writer.put(64'hffff_0000, 32);
      note("sync flush");
      out = writer.bytes;
      return;
    end
    writer.align();

    // Write the framing trailer
    if (framing == int'(FrameZlib)) begin
      for (int k = 3; k >= 0; k--) writer.put_byte(8'(adler32 >> (8 * k)));
    end else if (framing == int'(FrameGzip)) begin
      for (int k = 0; k < 4; k++) writer.put_byte(8'(crc32 >> (8 * k)));
      for (int k = 0; k < 4; k++) writer.put_byte(8'((seed_total + longint'(data.size())) >> (8 * k)));
    end
    out = writer.bytes;
  endfunction

  // Choose and write one block
  function void encode_block(input byte unsigned data[], input int unsigned start,
                             input int unsigned len, input abz_lz_tok_t block_toks[$],
                             input bit final_block);
    int unsigned     ll_freq  [286];
    int unsigned     dist_freq[ 30];
    int unsigned     ll_len   [286];
    int unsigned     dist_len [ 30];
    int unsigned     ll_code  [ ];
    int unsigned     dist_code[ ];
    int unsigned     lens     [ ];
    abz_block_info_t info;

    // Count the symbols
    foreach (ll_freq[i]) ll_freq[i] = 0;
    foreach (dist_freq[i]) dist_freq[i] = 0;
    foreach (block_toks[i]) begin
      if (block_toks[i].len == 0) begin
        ll_freq[9'(data[block_toks[i].pos])]++;
      end else begin
        ll_freq[257+abz_len_index(block_toks[i].len)]++;
        dist_freq[abz_dist_code(block_toks[i].distance)]++;
      end
    end
    ll_freq[EobSym] = 1;

    // Build the dynamic code and header
    tree.block(ll_freq, dist_freq);
    ll_len           = tree.block_ll_len;
    dist_len         = tree.block_dist_len;

    info.start       = start;
    info.len         = len;
    info.tokens      = block_toks.size();
    info.start_bit   = writer.bit_pos();
    info.final_block = final_block;
    info.stored_bits = stored_bits(len, writer.bit_pos());
    info.fixed_bits  = tree.fixed_bits;
    info.dyn_bits    = tree.dyn_bits;
    info.hdr_bits    = tree.hdr_bits;

    // Pick the smallest, ties to stored and then fixed
    if (info.stored_bits <= info.fixed_bits && info.stored_bits <= info.dyn_bits)
      info.kind = BlockStored;
    else if (info.fixed_bits <= info.dyn_bits) info.kind = BlockFixed;
    else info.kind = BlockDynamic;
    blocks.push_back(info);
    note_block(info, dist_freq);

    // Write a stored block as sub-blocks of at most 65,535 bytes
    if (info.kind == BlockStored) begin
      int unsigned done = 0;
      do begin
        int unsigned piece = (len - done > 65535) ? 65535 : len - done;
        writer.put(64'(final_block && (done + piece == len)), 1);
        writer.put(0, 2);
        writer.align();
        writer.put(64'(piece), 16);
        writer.put(64'(~piece), 16);
        for (int unsigned k = 0; k < piece; k++) writer.put_byte(data[start+done+k]);
        done += piece;
      end while (done < len);
      return;
    end

    // Pick the code tables
    if (info.kind == BlockFixed) begin
      // Include symbols 286 and 287, which shift every 9-bit code
      lens = new[288];
      foreach (lens[i]) lens[i] = abz_fixed_ll_len(i);
      abz_canonical_codes(lens, ll_code);
      lens = new[30];
      foreach (lens[i]) lens[i] = 5;
      abz_canonical_codes(lens, dist_code);
      foreach (ll_len[i]) ll_len[i] = abz_fixed_ll_len(i);
      foreach (dist_len[i]) dist_len[i] = 5;
    end else begin
      lens = new[286];
      foreach (lens[i]) lens[i] = ll_len[i];
      abz_canonical_codes(lens, ll_code);
      lens = new[30];
      foreach (lens[i]) lens[i] = dist_len[i];
      abz_canonical_codes(lens, dist_code);
    end

    // Write the block header
    writer.put(64'(final_block), 1);
    writer.put((info.kind == BlockFixed) ? 64'd1 : 64'd2, 2);
    if (info.kind == BlockDynamic) begin
      for (int unsigned i = 0; i < tree.hdr_bits; i++)
      writer.put(64'(tree.hdr_words[i/HdrWordW][i%HdrWordW]), 1);
    end

    // Write the tokens and the end of block
    foreach (block_toks[i]) begin
      if (block_toks[i].len == 0) begin
        int unsigned sym = 32'(data[block_toks[i].pos]);
        writer.put_code(ll_code[sym], ll_len[sym]);
      end else begin
        int unsigned li = abz_len_index(block_toks[i].len);
        int unsigned dc = abz_dist_code(block_toks[i].distance);
        writer.put_code(ll_code[257+li], ll_len[257+li]);
        writer.put(64'(block_toks[i].len - LenBase[li]), LenExtra[li]);
        writer.put_code(dist_code[dc], dist_len[dc]);
        writer.put(64'(block_toks[i].distance - DistBase[dc]), DistExtra[dc]);
      end
    end
    writer.put_code(ll_code[EobSym], ll_len[EobSym]);
  endfunction

endclass
