// Streams across jobs

// Stream context: the state block and the history bytes
class abz_ctx;

  ctx_state_t state;
  byte unsigned history[];

  // Empty context of a new stream
  function new(opcode_e direction = OpCompress, framing_e framing = FrameRaw);
    state              = '0;
    state.magic        = CtxMagic;
    state.version      = CtxVersion;
    state.direction    = 8'(direction);
    state.framing      = 8'(framing);
    state.adler32      = 32'h1;
    state.hist_adler32 = 32'h1;
    state.crc          = block_crc(state);
  endfunction

  function abz_ctx copy();
    abz_ctx other = new();
    other.state   = state;
    other.history = history;
    return other;
  endfunction

  function bit ended();
    return state.flags[CtxFlagEnded];
  endfunction

  // Bytes of a state block, byte 0 first
  static function void state_bytes(input ctx_state_t value, output byte unsigned block[]);
    block = new[CtxStateBytes];
    foreach (block[i]) block[i] = value[8*i+:8];
  endfunction

  // CRC-32 of bytes 0 to 59
  static function int unsigned block_crc(input ctx_state_t value);
    byte unsigned block[];
    byte unsigned covered[];
    state_bytes(value, block);
    covered = new[CtxStateBytes - 4] (block);
    return abz_checksum::crc32(covered);
  endfunction

  // Fill hist_len, hist_adler32 and crc from the other fields and the history
  function void seal();
    state.hist_len     = history.size();
    state.hist_adler32 = abz_checksum::adler32(history);
    state.crc          = block_crc(state);
  endfunction

  // The 32,832 bytes of a context buffer. Bytes of the history area ahead of the history are
  // given as fill.
  function void to_area(output byte unsigned area[], input byte unsigned fill = 8'h00);
    byte unsigned block[];
    int unsigned  start = CtxBytes - history.size();
    area = new[CtxBytes];
    state_bytes(state, block);
    foreach (area[i]) area[i] = fill;
    foreach (block[i]) area[i] = block[i];
    foreach (history[i]) area[start+i] = history[i];
  endfunction

  // Take a context from the bytes of a buffer: the state block, then hist_len bytes that end at
  // the end of the area. A hist_len past the area takes the whole area.
  function void from_area(input byte unsigned area[]);
    int unsigned length;
    state = '0;
    for (int i = 0; i < CtxStateBytes && i < area.size(); i++) state[8*i+:8] = area[i];
    length  = (state.hist_len > CtxHistBytes) ? CtxHistBytes : state.hist_len;
    history = new[length];
    if (area.size() < CtxBytes) return;
    foreach (history[i]) history[i] = area[CtxBytes-length+i];
  endfunction

  // The state block checks of a cont job: CTX on a failure, ErrNone otherwise
  function err_e load_check(input opcode_e opcode, input framing_e framing,
                            input int unsigned stream_seq, output string reason);
    int unsigned limit = (opcode == OpCompress) ? CompHistMax : DecompHistMax;
    reason = "";
    if (state.magic != CtxMagic) reason = $sformatf("magic 0x%08h", state.magic);
    else if (state.version != CtxVersion) reason = $sformatf("version %0d", state.version);
    else if (state.crc != block_crc(state)) reason = $sformatf("block CRC 0x%08h", state.crc);
    else if (state.direction != 8'(opcode)) reason = $sformatf("direction %0d", state.direction);
    else if (state.framing != 8'(framing)) reason = $sformatf("framing %0d", state.framing);
    else if (state.seq != stream_seq)
      reason = $sformatf("seq %0d, stream_seq %0d", state.seq, stream_seq);
    else if (state.hist_len > limit) reason = $sformatf("hist_len %0d", state.hist_len);
    else if (ended()) reason = "ended flag set";
    else if (state.bit_count > 7) reason = $sformatf("bit_count %0d", state.bit_count);
    else if (opcode == OpCompress && state.bit_count != 0)
      reason = $sformatf("bit_count %0d on a compress stream", state.bit_count);
    return (reason == "") ? ErrNone : ErrCtx;
  endfunction

  // Whether the history bytes give the Adler-32 the state block expects
  function bit history_good();
    return abz_checksum::adler32(history) == state.hist_adler32;
  endfunction

  // Name of the state block field that holds a byte
  static function string field_name(int unsigned index);
    if (index < 4) return "magic";
    if (index == 4) return "version";
    if (index == 5) return "direction";
    if (index == 6) return "framing";
    if (index == 7) return "flags";
    if (index < 12) return "seq";
    if (index < 16) return "hist_len";
    if (index < 20) return "crc32";
    if (index < 24) return "adler32";
    if (index < 32) return "total_len";
    if (index < 36) return "hist_adler32";
    if (index == 36) return "bit_count";
    if (index == 37) return "bits";
    if (index < 60) return "reserved";
    return "crc";
  endfunction

  // First difference from an expected context, or an empty string
  function string diff(abz_ctx expected);
    byte unsigned mine  [];
    byte unsigned theirs[];
    state_bytes(state, mine);
    state_bytes(expected.state, theirs);
    foreach (mine[i]) begin
      if (mine[i] != theirs[i]) begin
        return $sformatf("state block byte %0d (%s) is 0x%02h, expected 0x%02h", i, field_name(i),
                         mine[i], theirs[i]);
      end
    end
    if (history.size() != expected.history.size())
      return $sformatf("history of %0d bytes, expected %0d", history.size(),
                       expected.history.size());
    foreach (history[i]) begin
      if (history[i] != expected.history[i])
        return $sformatf("history byte %0d of %0d is 0x%02h, expected 0x%02h", i, history.size(),
                         history[i], expected.history[i]);
    end
    return "";
  endfunction

  function string describe();
    return $sformatf(
        "direction %0d framing %0d seq %0d hist_len %0d crc32 %08h adler32 %08h total %0d ended %0d bits %0d/%02h",
        state.direction, state.framing, state.seq, state.hist_len, state.crc32, state.adler32,
        state.total_len, ended(), state.bit_count, state.bits);
  endfunction

endclass

// One job of a stream, as the descriptor gives it and as the engine must complete it
class abz_stream_job;

  // Stream the job belongs to, numbered from 1 over the run
  int unsigned stream_id;

  // Descriptor side
  opcode_e opcode;
  framing_e framing;
  int unsigned effort;
  bit cont;
  bit more;
  int unsigned stream_seq;
  byte unsigned src[];
  byte unsigned dict[];
  int unsigned dst_cap;
  abz_ctx ctx_in;

  // Expected completion. err_any is set when the job must fail but the model does not name the
  // code, and counts_known is clear when the specification leaves the record counts open.
  err_e err;
  bit err_any;
  string reason;
  bit counts_known;
  bit enters_datapath;
  byte unsigned out[];
  int unsigned bytes_consumed;
  int unsigned bytes_produced;
  int unsigned crc32;
  int unsigned adler32;
  bit ended;

  // History in force during the job and the context it saves (null when it saves none)
  byte unsigned history[];
  abz_ctx ctx_out;

  function bit saves();
    return ctx_out != null;
  endfunction

  function string describe();
    return $sformatf("%s %s job seq %0d%s%s, %0d source bytes", (opcode == OpCompress) ?
                     "compress" : "decompress", framing.name(), stream_seq, cont ? " cont" : "",
                     more ? " more" : "", src.size());
  endfunction

endclass

// Running state of one stream and the prediction of its jobs
class abz_stream_model;

  opcode_e opcode;
  framing_e framing;
  abz_deflate_model deflate;

  // Match effort of the compress jobs predicted from now on
  int unsigned effort = 0;

  // Number of the current stream, and the last number given out
  int unsigned stream_id;
  static int unsigned streams_started = 0;

  // Context after the last successful job, null before the first
  abz_ctx ctx;
  int unsigned next_seq;
  byte unsigned dict[];
  bit ended;

  // Room for the output when a job gives none
  localparam int unsigned DefaultCap = 1 << 26;

  // Jobs predicted, by outcome
  int unsigned jobs = 0;
  int unsigned saves = 0;

  function new(opcode_e opcode, framing_e framing, abz_deflate_model deflate = null);
    this.opcode  = opcode;
    this.framing = framing;
    if (deflate != null) this.deflate = deflate;
    else this.deflate = new();
    start();
  endfunction

  // Begin a new stream; dict is the preset dictionary of its first job
  function void start(input byte unsigned dict[] = {});
    streams_started++;
    stream_id = streams_started;
    this.dict = dict;
    ctx       = null;
    next_seq  = 0;
    ended     = 0;
  endfunction

  // Predict the next job of the stream and advance on success. A failed job leaves the stream
  // where it was, so the same job can be given again.
  function abz_stream_job next(input byte unsigned src[], input bit more,
                               input int unsigned dst_cap = DefaultCap);
    abz_stream_job job;
    byte unsigned  none[];
    if (ctx == null) job = predict(ctx, next_seq, src, more, dict, dst_cap);
    else job = predict(ctx, next_seq, src, more, none, dst_cap);
    jobs++;
    if (job.err == ErrNone && !job.err_any) begin
      next_seq++;
      ctx   = job.ctx_out;
      ended = !more || job.ended;
      if (job.saves()) saves++;
    end
    return job;
  endfunction

  // Predict one job from a given context (null for the first job of a stream)
  function abz_stream_job predict(input abz_ctx ctx_in, input int unsigned stream_seq,
                                  input byte unsigned src[], input bit more,
                                  input byte unsigned dict[] = {},
                                  input int unsigned dst_cap = DefaultCap);
    abz_stream_job job = new();
    string         reason;
    int unsigned   dict_max = (opcode == OpCompress) ? CompDictMax : DecompDictMax;
    job.stream_id       = stream_id;
    job.opcode          = opcode;
    job.framing         = framing;
    job.effort          = (opcode == OpCompress) ? effort : 0;
    job.cont            = ctx_in != null;
    job.more            = more;
    job.stream_seq      = stream_seq;
    job.src             = src;
    job.dict            = dict;
    job.dst_cap         = dst_cap;
    job.ctx_in          = ctx_in;
    job.err             = ErrNone;
    job.counts_known    = 1;
    job.enters_datapath = 1;

    // Descriptor checks the model can see: a dictionary beside cont, with gzip, or too long
    if (dict.size() != 0 && (job.cont || framing == FrameGzip || dict.size() > dict_max)) begin
      job.err             = ErrDescField;
      job.reason          = "dictionary not allowed on this job";
      job.enters_datapath = 0;
      return job;
    end

    // Check the loaded state block, then its history
    if (job.cont) begin
      job.err = ctx_in.load_check(opcode, framing, stream_seq, reason);
      if (job.err != ErrNone) begin
        job.reason          = {"state block: ", reason};
        job.enters_datapath = 0;
        return job;
      end
      job.history = ctx_in.history;
      if (!ctx_in.history_good()) begin
        job.err          = ErrCtx;
        job.reason       = "history Adler-32 differs from hist_adler32";
        job.counts_known = 0;
        return job;
      end
    end

    if (opcode == OpCompress) predict_compress(job);
    else predict_decompress(job);
    return job;
  endfunction

  // Seeds of a job: from the context of a cont job, zlib's initial values otherwise
  protected function void seeds(input abz_stream_job job, output int unsigned crc32,
                                output int unsigned adler32, output longint unsigned total);
    crc32   = job.cont ? job.ctx_in.state.crc32 : 0;
    adler32 = job.cont ? job.ctx_in.state.adler32 : 1;
    total   = job.cont ? job.ctx_in.state.total_len : 0;
  endfunction

  // The last length bytes of history followed by data
  static function void tail(input byte unsigned history[], input byte unsigned data[],
                            input int unsigned length, output byte unsigned kept[]);
    int unsigned whole = history.size() + data.size();
    kept = new[length];
    foreach (kept[i]) begin
      int unsigned at = whole - length + i;
      kept[i] = (at < history.size()) ? history[at] : data[at-history.size()];
    end
  endfunction

  // Saved history length of a compress job. The empty lanes of the job's last group overwrite
  // the oldest window slots, so that group's byte count k caps the history at 16,376 + k.
  static function int unsigned compress_hist_len(int unsigned primed, int unsigned src_len);
    int unsigned k;
    int unsigned limit;
    if (src_len == 0) k = 0;
    else if (src_len % Lanes == 0) k = Lanes;
    else k = src_len % Lanes;
    limit = CompHistMax - Lanes + k;
    return (primed + src_len < limit) ? primed + src_len : limit;
  endfunction

  static function int unsigned decompress_hist_len(int unsigned in_force, int unsigned produced);
    return (in_force + produced < DecompHistMax) ? in_force + produced : DecompHistMax;
  endfunction

  // Common fields of a saved context
  protected function abz_ctx saved(input abz_stream_job job, input byte unsigned kept[]);
    abz_ctx next = new(opcode, framing);
    next.state.seq       = job.stream_seq + 1;
    next.state.crc32     = job.crc32;
    next.state.adler32   = job.adler32;
    next.history         = kept;
    return next;
  endfunction

  protected function void predict_compress(abz_stream_job job);
    byte unsigned     stream[$];
    byte unsigned     kept  [];
    int unsigned      crc32_seed;
    int unsigned      adler32_seed;
    longint unsigned  total_seed;

    // The dictionary of a first job is its history
    if (!job.cont) job.history = job.dict;
    seeds(job, crc32_seed, adler32_seed, total_seed);
    deflate.compress_stream(job.src, int'(framing), stream, job.history, job.cont, job.more,
                            crc32_seed, adler32_seed, total_seed, job.effort);
    job.out            = stream;
    job.bytes_consumed = job.src.size();
    job.bytes_produced = job.out.size();
    job.crc32          = abz_checksum::crc32_update(crc32_seed, job.src);
    job.adler32        = abz_checksum::adler32_update(adler32_seed, job.src);
    if (job.bytes_produced > job.dst_cap) begin
      job.err          = ErrDstOverflow;
      job.reason       = "output past dst_len";
      job.counts_known = 0;
      return;
    end
    if (!job.more) return;

    // Save the tail of the history and source
    tail(job.history, job.src, compress_hist_len(job.history.size(), job.src.size()), kept);
    job.ctx_out = saved(job, kept);
    job.ctx_out.state.total_len = total_seed + longint'(job.src.size());
    job.ctx_out.seal();
  endfunction

  // Inflate with zlib: a first job as a framed stream, a cont job as raw data after the context
  protected function void predict_decompress(abz_stream_job job);
    zlib_piece_t     result;
    byte unsigned    inflated[];
    byte unsigned    kept   [];
    int unsigned     crc32_seed;
    int unsigned     adler32_seed;
    longint unsigned total_seed;
    int unsigned     consumed;

    seeds(job, crc32_seed, adler32_seed, total_seed);
    if (job.cont) begin
      result = inflate_from_context(job.history, int'(job.ctx_in.state.bit_count),
                                    int'(job.ctx_in.state.bits), job.src, job.dst_cap, inflated);
    end else begin
      abz_zlib_pieces pieces = new(int'(framing), job.dict);
      bit             in_force;
      result = pieces.feed(job.src, job.dst_cap, inflated);
      pieces.close();

      // A zlib stream takes the dictionary only when it sets FDICT
      in_force = job.dict.size() != 0 && (framing == FrameRaw
                 || (framing == FrameZlib && job.src.size() >= 2 && job.src[1][5]));
      if (in_force) job.history = job.dict;
    end
    job.out            = inflated;
    job.bytes_produced = inflated.size();
    consumed           = result.consumed;

    // Stream errors
    if (result.rc < 0) begin
      job.counts_known = 0;
      if (result.need_dict) begin
        job.err    = ErrZlibDict;
        job.reason = "FDICT set and no dictionary";
      end else begin
        job.err_any = 1;
        job.reason  = $sformatf("zlib rejects the data (%0d)", result.rc);
      end
      return;
    end
    if (result.overflow) begin
      job.err          = ErrDstOverflow;
      job.reason       = "output past dst_len";
      job.counts_known = 0;
      job.bytes_produced = job.dst_cap;
      return;
    end

    // A cont job checks the trailer itself, against the running values
    if (result.ended && job.cont && framing != FrameRaw) begin
      int unsigned size = (framing == FrameZlib) ? 4 : 8;
      int unsigned crc32 = abz_checksum::crc32_update(crc32_seed, inflated);
      int unsigned adler32 = abz_checksum::adler32_update(adler32_seed, inflated);
      longint unsigned total = total_seed + longint'(inflated.size());
      bit [31:0] first;
      bit [31:0] second;
      if (consumed + size > job.src.size()) begin
        job.err          = ErrTruncated;
        job.reason       = "input ends in the trailer";
        job.counts_known = 0;
        return;
      end
      for (int k = 0; k < 4; k++) begin
        if (framing == FrameZlib) first = {first[23:0], job.src[consumed+k]};
        else first[8*k+:8] = job.src[consumed+k];
        if (framing == FrameGzip) second[8*k+:8] = job.src[consumed+4+k];
      end
      consumed += size;
      if ((framing == FrameZlib && first != adler32) || (framing == FrameGzip && first != crc32))
      begin
        job.err          = ErrChecksum;
        job.reason       = "trailer checksum differs from the running value";
        job.counts_known = 0;
        return;
      end
      if (framing == FrameGzip && second != 32'(total)) begin
        job.err          = ErrIsize;
        job.reason       = "ISIZE differs from total_len";
        job.counts_known = 0;
        return;
      end
    end

    // A more job may stop just after a block; any other job must reach the end
    if (!result.ended && !(job.more && result.boundary)) begin
      job.err          = ErrTruncated;
      job.reason       = job.more ? "input ends inside a block" : "input ends before BFINAL";
      job.counts_known = 0;
      return;
    end

    job.ended          = result.ended;
    job.bytes_consumed = consumed;
    job.crc32          = abz_checksum::crc32_update(crc32_seed, inflated);
    job.adler32        = abz_checksum::adler32_update(adler32_seed, inflated);
    if (!job.more) return;

    // Save the history in force and the output, with the leftover bits
    tail(job.history, inflated, decompress_hist_len(job.history.size(), inflated.size()), kept);
    job.ctx_out = saved(job, kept);
    job.ctx_out.state.total_len = total_seed + longint'(inflated.size());
    job.ctx_out.state.flags[CtxFlagEnded] = result.ended;
    job.ctx_out.state.bit_count = 8'(result.ended ? 0 : result.bit_count);
    job.ctx_out.state.bits = 8'(result.ended ? 0 : result.bits);
    job.ctx_out.seal();
  endfunction

endclass
