// Host buffers, jobs and test data

// One buffer in host memory, plain or described by an SG list
class abz_buf;
  typedef struct {
    longint unsigned addr;
    longint unsigned len;
  } piece_t;

  bit              sg;
  longint unsigned addr;
  longint unsigned len;
  int unsigned     sg_count;
  piece_t          pieces[$];

  // Bytes of the buffer in stream order, up to its length
  function void put(abz_mem_model mem, const ref bytes_t data);
    longint unsigned offset;
    offset = 0;
    foreach (pieces[i]) begin
      for (longint unsigned j = 0; j < pieces[i].len && offset < data.size(); j++) begin
        mem.write_byte(pieces[i].addr + j, data[offset]);
        offset++;
      end
    end
  endfunction

  function void get(abz_mem_model mem, longint unsigned count, ref bytes_t data);
    longint unsigned offset;
    data = new[count];
    offset = 0;
    foreach (pieces[i]) begin
      for (longint unsigned j = 0; j < pieces[i].len && offset < count; j++) begin
        data[offset] = mem.read_byte(pieces[i].addr + j);
        offset++;
      end
    end
  endfunction

  // Only the pieces up to the buffer length may be written
  function void allow(abz_mem_model mem, int owner, string what, int client);
    longint unsigned left;
    left = len;
    foreach (pieces[i]) begin
      longint unsigned used;
      used = pieces[i].len < left ? pieces[i].len : left;
      mem.allow(pieces[i].addr, used, owner, what, client);
      left -= used;
    end
  endfunction

  // Bytes the engine may read: the list and the pieces up to the length
  function void allow_read(abz_mem_model mem);
    longint unsigned left;
    left = len;
    if (sg) mem.allow_read(addr, 16 * sg_count);
    foreach (pieces[i]) begin
      longint unsigned used;
      used = pieces[i].len < left ? pieces[i].len : left;
      mem.allow_read(pieces[i].addr, used);
      left -= used;
    end
  endfunction

  function string describe();
    if (!sg) return $sformatf("0x%0h+%0d", addr, len);
    return $sformatf("SG 0x%0h x%0d (%0d bytes)", addr, sg_count, len);
  endfunction
endclass

// Stream context buffer: a state block and the history area, with unallowed memory around it
class abz_ctx_buf;
  longint unsigned addr;
  opcode_e         direction;
  string           name;

  function string describe();
    return $sformatf("context %s at 0x%0h", name, addr);
  endfunction
endclass

class abz_job;
  typedef enum {
    ExpectOk,
    ExpectErr,
    ExpectAnyErr,
    ExpectOkOrErr,
    ExpectZlib
  } expect_e;

  int unsigned     uid;
  int unsigned     qid;
  opcode_e         opcode = OpCompress;
  framing_e        framing = FrameRaw;
  int unsigned     effort;
  bit              verify;
  bit [31:0]       job_id;
  bytes_t          src;
  bytes_t          plain;
  abz_buf          src_buf;
  abz_buf          dst_buf;
  bytes_t          dict;
  abz_buf          dict_buf;
  desc_t           desc;
  bit              raw_desc;

  // Stream fields
  bit              cont;
  bit              more;
  abz_ctx_buf      ctx_in;
  abz_ctx_buf      ctx_out;
  int unsigned     stream_seq;
  abz_stream       stream;

  // Expectation
  expect_e         expect_kind = ExpectOk;
  err_e            expect_err = ErrNone;
  bit              soft_verdict;
  bit              skip_model;
  string           label = "";

  // Result
  bit              done;
  int unsigned     records;
  cqe_t            cqe;
  bytes_t          out;
  int unsigned     sq_slot;
  int unsigned     sq_next;
  longint unsigned submit_cycle;
  longint unsigned done_cycle;
  bit              passed;

  function string describe();
    string kind;
    string framing_name;
    case (opcode)
      OpCompress: kind = "compress";
      OpDecompress: kind = "decompress";
      OpNop: kind = "no-op";
      default: kind = $sformatf("opcode 0x%02h", opcode);
    endcase
    case (framing)
      FrameRaw: framing_name = "raw";
      FrameZlib: framing_name = "zlib";
      FrameGzip: framing_name = "gzip";
      default: framing_name = "framing 3";
    endcase
    if (effort != 0) kind = {kind, $sformatf(" effort %0d", effort)};
    if (verify) kind = {kind, " verify"};
    if (cont) kind = {kind, " cont"};
    if (more) kind = {kind, " more"};
    return $sformatf("job %0d (%s q%0d %s, src %s, dst %s%s%s)", uid, kind, qid, framing_name,
                     src_buf == null ? "-" : src_buf.describe(),
                     dst_buf == null ? "-" : dst_buf.describe(),
                     dict_buf == null ? "" : {", dict ", dict_buf.describe()},
                     stream == null ? "" : $sformatf(", seq %0d", stream_seq), label == "" ? "" : {", ", label});
  endfunction
endclass

// Test data of several classes
class abz_data;
  static string words[] = '{
    "the", "of", "and", "to", "in", "is", "that", "for", "it", "as", "with", "was", "on",
    "queue", "engine", "buffer", "memory", "record", "stream", "block", "window", "match",
    "length", "distance", "symbol", "table", "header", "decoder", "encoder", "checksum",
    "return", "static", "const", "struct", "while", "if", "else", "int", "void", "char",
    "request", "response", "address", "register", "interrupt", "completion", "descriptor"};

  typedef enum {
    DataText,
    DataBinary,
    DataRandom,
    DataRuns,
    DataLiteral,
    DataAlphabet
  } kind_e;

  static function void make(kind_e kind, abz_rng rng, int unsigned len, ref bytes_t data);
    data = new[len];
    case (kind)
      DataText: text(rng, data);
      DataBinary: binary(rng, data);
      DataRandom: foreach (data[i]) data[i] = rng.byte_val();
      DataRuns: runs(rng, data);
      DataLiteral: literal(rng, data);
      DataAlphabet: alphabet(rng, data);
      default: ;
    endcase
  endfunction

  // Words, spaces, punctuation and line breaks
  static function void text(abz_rng rng, ref bytes_t data);
    int unsigned pos;
    pos = 0;
    while (pos < data.size()) begin
      string word;
      word = words[rng.range(0, words.size() - 1)];
      if (rng.chance(10)) word = $sformatf("%0d", rng.range(0, 99999));
      for (int i = 0; i < word.len() && pos < data.size(); i++) data[pos++] = word[i];
      if (pos < data.size()) data[pos++] = rng.chance(8) ? 8'h0a : rng.chance(5) ? 8'h2c : 8'h20;
    end
  endfunction

  // Records of small integers, pointers and repeated headers
  static function void binary(abz_rng rng, ref bytes_t data);
    int unsigned pos;
    longint unsigned base;
    pos = 0;
    base = rng.next() & 64'h0000_7fff_ffff_f000;
    while (pos < data.size()) begin
      bit [63:0] value;
      case (rng.range(0, 3))
        0: value = 64'h0000_0000_4c45_4e44;
        1: value = base + rng.range(0, 4095) * 8;
        2: value = rng.range(0, 255);
        default: value = rng.next();
      endcase
      for (int i = 0; i < 8 && pos < data.size(); i++) data[pos++] = value[i*8+:8];
    end
  endfunction

  // Runs of one byte with random lengths
  static function void runs(abz_rng rng, ref bytes_t data);
    int unsigned pos;
    pos = 0;
    while (pos < data.size()) begin
      byte unsigned value;
      int unsigned count;
      value = rng.byte_val();
      count = rng.range(1, 300);
      for (int i = 0; i < count && pos < data.size(); i++) data[pos++] = value;
    end
  endfunction

  // Skewed bytes with few repeats longer than two
  static function void literal(abz_rng rng, ref bytes_t data);
    foreach (data[i]) begin
      int unsigned r;
      r = rng.range(0, 99);
      data[i] = r < 50 ? byte'(rng.range(0, 15)) : r < 80 ? byte'(rng.range(16, 63)) : rng.byte_val();
    end
  endfunction

  // Every byte value and every match length, with counts growing like a Fibonacci series
  static function void alphabet(abz_rng rng, ref bytes_t data);
    int unsigned pos;
    int unsigned fib_a;
    int unsigned fib_b;
    pos = 0;
    for (int i = 0; i < 256 && pos < data.size(); i++) data[pos++] = byte'(i);
    for (int len = 3; len <= 258 && pos + len < data.size(); len++) begin
      for (int i = 0; i < len && pos < data.size(); i++) data[pos++] = data[i];
      if (pos < data.size()) data[pos++] = rng.byte_val();
    end
    fib_a = 1;
    fib_b = 1;
    while (pos < data.size()) begin
      for (int sym = 0; sym < 24 && pos < data.size(); sym++) begin
        int unsigned count;
        count = sym < 12 ? fib_b : 1;
        for (int k = 0; k < count && pos < data.size(); k++) data[pos++] = byte'(sym * 11);
      end
      {fib_a, fib_b} = {fib_b, fib_a + fib_b > 64 ? 1 : fib_a + fib_b};
    end
  endfunction

  // Read a whole file, 0 when it cannot be opened
  static function bit load_file(string path, ref bytes_t data);
    int fd;
    byte_q_t bytes;
    int c;
    fd = $fopen(path, "rb");
    if (fd == 0) return 0;
    c = $fgetc(fd);
    while (c != -1) begin
      bytes.push_back(byte'(c));
      c = $fgetc(fd);
    end
    $fclose(fd);
    data = new[bytes.size()];
    foreach (bytes[i]) data[i] = bytes[i];
    return 1;
  endfunction
endclass
