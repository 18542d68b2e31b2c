// zlib with preset dictionaries

package tb_inflate_dict_pkg;

  // zlib refused the dictionary the stream names
  localparam int DictWrong = -100;

  import "DPI-C" function void tb_dict_clear(input int which);
  import "DPI-C" function int tb_dict_put8(
    input int     which,
    input longint word,
    input int     count
  );
  import "DPI-C" function longint tb_dict_get8(input int index);
  import "DPI-C" function int tb_dict_deflate(
    input int framing,
    input int level
  );
  import "DPI-C" function int tb_dict_inflate(
    input  int framing,
    input  int dst_cap,
    output int consumed
  );
  import "DPI-C" function int tb_dict_adler32(input int which);
  import "DPI-C" function int tb_dict_deflate_flush(
    input int framing,
    input int level,
    input int every,
    input int flush
  );
  import "DPI-C" function int tb_dict_scan(
    input  int framing,
    input  int len,
    output int produced,
    output int consumed
  );
  import "DPI-C" function int tb_dict_cuts();
  import "DPI-C" function int tb_dict_cut_in(input int i);
  import "DPI-C" function int tb_dict_cut_bits(input int i);
  import "DPI-C" function int tb_dict_cut_out(input int i);

  // zlib flush modes
  localparam int ZSyncFlush = 2;
  localparam int ZBlock = 5;

  // Compress data with a flush after every `every` bytes; the cuts are kept in the C side
  function automatic int deflate_flush(input int framing, input int level, input int every,
                                       input int flush, input byte unsigned data[],
                                       input byte unsigned dict[], output byte unsigned dst[]);
    int produced;
    dict_stage(0, data);
    dict_stage(1, dict);
    produced = tb_dict_deflate_flush(framing, level, every, flush);
    dict_result((produced > 0) ? produced : 0, dst);
    return produced;
  endfunction

  // Inflate the first len bytes of a stream block by block and keep the cuts
  function automatic int scan_stream(input int framing, input byte unsigned src[], input int len,
                                     input byte unsigned dict[], output byte unsigned dst[],
                                     output int consumed);
    int state;
    int produced;
    dict_stage(0, src);
    dict_stage(1, dict);
    state = tb_dict_scan(framing, len, produced, consumed);
    dict_result(produced, dst);
    return state;
  endfunction

  // Move bytes into buffer 0 (data or stream) or 1 (dictionary), 8 at a time
  function automatic void dict_stage(input int which, input byte unsigned src[]);
    tb_dict_clear(which);
    for (int base = 0; base < src.size(); base += 8) begin
      longint word = 0;
      int     count = (src.size() - base < 8) ? src.size() - base : 8;
      for (int k = count - 1; k >= 0; k--) word = (word << 8) | longint'(src[base+k]);
      void'(tb_dict_put8(which, word, count));
    end
  endfunction

  function automatic void dict_result(input int len, output byte unsigned dst[]);
    dst = new[len];
    for (int base = 0; base < len; base += 8) begin
      longint word = tb_dict_get8(base);
      for (int k = 0; k < 8 && base + k < len; k++) dst[base+k] = 8'(word >> (8 * k));
    end
  endfunction

  // Compress data with deflateSetDictionary, raw (0) or zlib (1) framing
  function automatic int deflate_dict(input int framing, input int level, input byte unsigned data[],
                                      input byte unsigned dict[], output byte unsigned dst[]);
    int produced;
    dict_stage(0, data);
    dict_stage(1, dict);
    produced = tb_dict_deflate(framing, level);
    dict_result((produced > 0) ? produced : 0, dst);
    return produced;
  endfunction

  // Inflate with inflateSetDictionary; DictWrong when zlib refuses the dictionary
  function automatic int inflate_dict(input int framing, input byte unsigned src[],
                                      input byte unsigned dict[], input int dst_cap,
                                      output byte unsigned dst[], output int consumed);
    int produced;
    dict_stage(0, src);
    dict_stage(1, dict);
    produced = tb_dict_inflate(framing, dst_cap, consumed);
    dict_result((produced > 0) ? produced : 0, dst);
    return produced;
  endfunction

  function automatic int unsigned dict_adler32(input byte unsigned dict[]);
    dict_stage(1, dict);
    return int'(tb_dict_adler32(1));
  endfunction

endpackage
