// Encoder stream testbench

module tb_enc;
  import abz_pkg::*;
  import abz_enc_pkg::*;
  import abz_zlib_dpi_pkg::*;

  localparam int unsigned BlockGroups = BlockMaxBytes / Lanes;
  localparam int unsigned HeadDepth = 16;
  localparam int unsigned SumDepth = 8;
  localparam int unsigned StallPct = 25;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int   errors = 0;

  always #5 clk_i = ~clk_i;

  function automatic void fail(string what);
    errors++;
    $display("ERROR: %s", what);
  endfunction

  // A job as the match finder side delivers it, literals only
  class enc_job;
    string        name;
    framing_e     framing;
    job_head_t    head;
    byte unsigned data          [$];
    err_e         grp_err = ErrNone;
    err_e         err_expected = ErrNone;
    logic  [31:0] crc32;
    logic  [31:0] adler32;
    tag_t         tag;
    byte unsigned out           [$];
    err_e         out_err;
    job_done_t    done;
  endclass

  // Jobs of one stream, inflated whole at the end
  class enc_stream;
    string        name;
    framing_e     framing;
    byte unsigned dict   [$];
    byte unsigned data   [$];
    enc_job       jobs   [$];
  endclass

  enc_job    pending [$];
  enc_job    sent    [$];
  enc_stream streams [$];

  // Token buffer, tree builder and encoder as the compressor connects them
  logic                       job_valid = 1'b0;
  logic                       job_ready;
  cjob_t                      job = '0;
  logic                       grp_valid = 1'b0;
  logic                       grp_ready;
  lz_group_t                  grp = '0;
  logic                       blk_valid;
  logic                       blk_ready;
  blk_info_t                  blk;
  logic                       hist_rd_en;
  logic      [LitLenSymW-1:0] hist_rd_ll_sym;
  logic      [  DistSymW-1:0] hist_rd_dist_sym;
  logic      [     FreqW-1:0] hist_rd_ll_cnt;
  logic      [     FreqW-1:0] hist_rd_dist_cnt;
  logic                       hist_release;
  logic                       raw_rd_en;
  logic      [  RawAddrW-1:0] raw_rd_addr;
  logic      [   RawRowW-1:0] raw_rd_data;
  logic                       raw_rd_uncorr;
  logic                       match_rd_en;
  logic      [MatchAddrW-1:0] match_rd_addr;
  tok_row_t                   match_rd_data;
  logic                       match_rd_uncorr;
  logic      [   RawPtrW-1:0] raw_free_ptr;
  logic      [ MatchPtrW-1:0] match_free_ptr;
  logic      [           1:0] cb_full;
  logic                       cb_wr_valid;
  cb_wr_t                     cb_wr;
  logic                       cb_done_valid;
  cb_done_t                   cb_done;

  logic                       head_push = 1'b0;
  job_head_t                  head_in = '0;
  logic                       head_in_ready;
  logic                       head_valid;
  logic                       head_ready;
  job_head_t                  head;
  logic      [           4:0] head_count;
  logic                       sum_push = 1'b0;
  job_sum_t                   sum_in = '0;
  logic                       sum_in_ready;
  logic                       sum_valid;
  logic                       sum_ready;
  job_sum_t                   sum;

  logic                       out_valid;
  logic                       out_ready = 1'b1;
  beat_t                      out;
  logic                       done_valid;
  job_done_t                  done;

  abz_tok_buf u_tok_buf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_valid_i       (job_valid),
      .job_ready_o       (job_ready),
      .job_i             (job),
      .grp_valid_i       (grp_valid),
      .grp_ready_o       (grp_ready),
      .grp_i             (grp),
      .blk_valid_o       (blk_valid),
      .blk_ready_i       (blk_ready),
      .blk_o             (blk),
      .hist_rd_en_i      (hist_rd_en),
      .hist_rd_ll_sym_i  (hist_rd_ll_sym),
      .hist_rd_dist_sym_i(hist_rd_dist_sym),
      .hist_rd_ll_cnt_o  (hist_rd_ll_cnt),
      .hist_rd_dist_cnt_o(hist_rd_dist_cnt),
      .hist_release_i    (hist_release),
      .raw_rd_en_i       (raw_rd_en),
      .raw_rd_addr_i     (raw_rd_addr),
      .raw_rd_data_o     (raw_rd_data),
      .raw_rd_uncorr_o   (raw_rd_uncorr),
      .match_rd_en_i     (match_rd_en),
      .match_rd_addr_i   (match_rd_addr),
      .match_rd_data_o   (match_rd_data),
      .match_rd_uncorr_o (match_rd_uncorr),
      .raw_free_ptr_i    (raw_free_ptr),
      .match_free_ptr_i  (match_free_ptr),
      .raw_ecc_inj_i     ('0),
      .match_ecc_inj_i   ('0),
      .raw_ecc_evt_o     (),
      .match_ecc_evt_o   ()
  );

  abz_huff_tree u_huff_tree (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .blk_valid_i       (blk_valid),
      .blk_ready_o       (blk_ready),
      .blk_i             (blk),
      .hist_rd_en_o      (hist_rd_en),
      .hist_rd_ll_sym_o  (hist_rd_ll_sym),
      .hist_rd_dist_sym_o(hist_rd_dist_sym),
      .hist_rd_ll_cnt_i  (hist_rd_ll_cnt),
      .hist_rd_dist_cnt_i(hist_rd_dist_cnt),
      .hist_release_o    (hist_release),
      .cb_full_i         (cb_full),
      .cb_wr_valid_o     (cb_wr_valid),
      .cb_wr_o           (cb_wr),
      .cb_done_valid_o   (cb_done_valid),
      .cb_done_o         (cb_done)
  );

  abz_fifo #(
      .T    (job_head_t),
      .Depth(HeadDepth)
  ) u_head_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (head_push),
      .in_ready_o (head_in_ready),
      .in_data_i  (head_in),
      .out_valid_o(head_valid),
      .out_ready_i(head_ready),
      .out_data_o (head),
      .count_o    (head_count)
  );

  abz_fifo #(
      .T    (job_sum_t),
      .Depth(SumDepth)
  ) u_sum_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sum_push),
      .in_ready_o (sum_in_ready),
      .in_data_i  (sum_in),
      .out_valid_o(sum_valid),
      .out_ready_i(sum_ready),
      .out_data_o (sum),
      .count_o    ()
  );

  abz_enc u_enc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cb_full_o        (cb_full),
      .cb_wr_valid_i    (cb_wr_valid),
      .cb_wr_i          (cb_wr),
      .cb_done_valid_i  (cb_done_valid),
      .cb_done_i        (cb_done),
      .raw_rd_en_o      (raw_rd_en),
      .raw_rd_addr_o    (raw_rd_addr),
      .raw_rd_data_i    (raw_rd_data),
      .raw_rd_uncorr_i  (raw_rd_uncorr),
      .match_rd_en_o    (match_rd_en),
      .match_rd_addr_o  (match_rd_addr),
      .match_rd_data_i  (match_rd_data),
      .match_rd_uncorr_i(match_rd_uncorr),
      .raw_free_ptr_o   (raw_free_ptr),
      .match_free_ptr_o (match_free_ptr),
      .sum_valid_i      (sum_valid),
      .sum_ready_o      (sum_ready),
      .sum_i            (sum),
      .dict_valid_i     (head_valid),
      .dict_ready_o     (head_ready),
      .dict_i           (head),
      .out_valid_o      (out_valid),
      .out_ready_i      (out_ready),
      .out_o            (out),
      .done_valid_o     (done_valid),
      .done_ready_i     (1'b1),
      .done_o           (done)
  );

  // Collect the stream and the result of each job, in job order
  byte unsigned cur_out  [$];
  int unsigned  outs_seen = 0;
  int unsigned  dones_seen = 0;

  always @(posedge clk_i) begin
    out_ready <= ($urandom_range(99) >= StallPct);
    if (rst_ni && out_valid && out_ready) begin
      for (int unsigned k = 0; k < out.nbytes; k++) cur_out.push_back(out.data[8*k+:8]);
      if (out.last) begin
        if (outs_seen >= sent.size()) begin
          fail("a stream ends with no job sent");
        end else begin
          sent[outs_seen].out     = cur_out;
          sent[outs_seen].out_err = out.err;
        end
        outs_seen++;
        cur_out.delete();
      end
    end
    if (rst_ni && done_valid) begin
      if (dones_seen >= sent.size()) fail("a result with no job sent");
      else sent[dones_seen].done = done;
      dones_seen++;
    end
  end

  // Send one job: its head first, then its groups, then its summary
  task automatic drive_job(enc_job j, tag_t tag);
    int unsigned n;
    int unsigned groups;
    n      = j.data.size();
    groups = (n == 0 || j.grp_err != ErrNone) ? 1 : (n + Lanes - 1) / Lanes;
    j.tag  = tag;
    sent.push_back(j);

    while (head_count >= 5'(HeadDepth - 1)) @(posedge clk_i);
    head_push <= 1'b1;
    head_in   <= j.head;
    @(posedge clk_i);
    head_push <= 1'b0;

    job_valid   <= 1'b1;
    job         <= '0;
    job.tag     <= tag;
    job.framing <= j.framing;
    job.src_len <= len_t'(n);
    for (int unsigned g = 0; g < groups; g++) begin
      lz_group_t group;
      int unsigned nb;
      group     = '0;
      group.tag = tag;
      nb        = (n - Lanes * g < Lanes) ? n - Lanes * g : Lanes;
      if (j.grp_err != ErrNone) begin
        group.err = j.grp_err;
        nb        = 0;
      end
      for (int unsigned k = 0; k < nb; k++) group.bytes[8*k+:8] = j.data[Lanes*g+k];
      group.nbytes     = (LaneW + 1)'(nb);
      group.lit_mask   = Lanes'((1 << nb) - 1);
      group.job_last   = (g == groups - 1);
      group.block_last = group.job_last || ((g + 1) % BlockGroups == 0);
      grp_valid <= 1'b1;
      grp       <= group;
      @(posedge clk_i);
      while (!grp_ready) @(posedge clk_i);
    end
    grp_valid <= 1'b0;
    job_valid <= 1'b0;

    while (!sum_in_ready) @(posedge clk_i);
    sum_push <= 1'b1;
    sum_in   <= '{crc32: j.crc32, adler32: j.adler32, bytes_consumed: len_t'(n)};
    @(posedge clk_i);
    sum_push <= 1'b0;
  endtask

  // Fill data that compresses to dynamic, fixed or stored blocks
  function automatic void make_data(ref byte unsigned data[$], input int unsigned len,
                                    input int unsigned kind);
    data.delete();
    for (int unsigned i = 0; i < len; i++) begin
      unique case (kind)
        0: data.push_back(8'($urandom));
        1: data.push_back(8'(8'h61 + $urandom_range(5)));
        default: data.push_back(8'(8'h41 + (i / 7) % 13));
      endcase
    end
  endfunction

  function automatic logic [31:0] crc32_of(byte unsigned data[$]);
    byte unsigned bytes[];
    bytes = new[data.size()];
    foreach (data[i]) bytes[i] = data[i];
    return crc32_bytes(bytes);
  endfunction

  function automatic logic [31:0] adler32_of(byte unsigned data[$]);
    byte unsigned bytes[];
    bytes = new[data.size()];
    foreach (data[i]) bytes[i] = data[i];
    return adler32_bytes(bytes);
  endfunction

  // Build a stream cut into jobs of the given sizes; the running sums cover the stream so far
  // Efforts after the first job's step through the others, since the jobs of one stream may differ
  function automatic void add_stream(string name, framing_e framing, int unsigned sizes[$],
                                     int unsigned kind, byte unsigned dict[$],
                                     int unsigned effort = 0);
    enc_stream   s;
    int unsigned pos;
    int unsigned total;
    s         = new();
    s.name    = name;
    s.framing = framing;
    s.dict    = dict;
    total     = 0;
    foreach (sizes[i]) total += sizes[i];
    make_data(s.data, total, kind);

    pos = 0;
    foreach (sizes[i]) begin
      enc_job       j;
      byte unsigned prefix[$];
      j              = new();
      j.name         = $sformatf("%s job %0d", name, i);
      j.framing      = framing;
      j.head         = '0;
      j.head.cont    = (i != 0);
      j.head.more    = (i != sizes.size() - 1);
      j.head.total_len = 64'(pos);
      j.head.effort  = effort_t'((effort + (effort != 0 ? i : 0)) % (EffortMax + 1));
      if (i == 0 && dict.size() != 0) begin
        j.head.used    = 1'b1;
        j.head.adler32 = adler32_of(dict);
      end
      for (int unsigned k = 0; k < sizes[i]; k++) j.data.push_back(s.data[pos+k]);
      pos += sizes[i];
      for (int unsigned k = 0; k < pos; k++) prefix.push_back(s.data[k]);
      j.crc32   = crc32_of(prefix);
      j.adler32 = adler32_of(prefix);
      s.jobs.push_back(j);
      pending.push_back(j);
    end
    streams.push_back(s);
  endfunction

  function automatic enc_job add_job(string name, framing_e framing, int unsigned len,
                                     int unsigned kind, int unsigned effort = 0);
    enc_job j;
    j         = new();
    j.name    = name;
    j.framing = framing;
    j.head    = '0;
    j.head.effort = effort_t'(effort);
    make_data(j.data, len, kind);
    j.crc32   = crc32_of(j.data);
    j.adler32 = adler32_of(j.data);
    pending.push_back(j);
    return j;
  endfunction

  function automatic string hex(byte unsigned bytes[$]);
    string text;
    text = "";
    foreach (bytes[i]) text = {text, $sformatf("%02h ", bytes[i])};
    return text;
  endfunction

  // Framing header of a job, from the specification's tables of each effort
  function automatic void header_of(enc_job j, ref byte unsigned bytes[$]);
    byte unsigned flg[5] = '{8'h05, 8'h43, 8'h81, 8'hde, 8'hde};
    byte unsigned flg_dict[5] = '{8'h24, 8'h62, 8'ha0, 8'hfd, 8'hfd};
    byte unsigned xfl[5] = '{8'h04, 8'h00, 8'h00, 8'h00, 8'h02};
    bytes.delete();
    if (j.head.cont) return;
    if (j.framing == FrameZlib && j.head.used) begin
      bytes = '{8'h68, flg_dict[j.head.effort]};
      for (int k = 3; k >= 0; k--) bytes.push_back(j.head.adler32[8*k+:8]);
    end else if (j.framing == FrameZlib) begin
      bytes = '{8'h68, flg[j.head.effort]};
    end else if (j.framing == FrameGzip) begin
      bytes = '{8'h1f, 8'h8b, 8'h08, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, xfl[j.head.effort], 8'hff};
    end
  endfunction

  // Bytes of a job with no source bytes, from the specification's tables
  function automatic void empty_stream(enc_job j, ref byte unsigned bytes[$]);
    logic [31:0] isize;
    header_of(j, bytes);
    if (j.head.more) begin
      bytes.push_back(8'h02);
      bytes.push_back(8'h00);
      bytes.push_back(8'h00);
      bytes.push_back(8'h00);
      bytes.push_back(8'hff);
      bytes.push_back(8'hff);
      return;
    end
    bytes.push_back(8'h03);
    bytes.push_back(8'h00);
    isize = j.head.total_len[31:0];
    if (j.framing == FrameZlib) begin
      for (int k = 3; k >= 0; k--) bytes.push_back(j.adler32[8*k+:8]);
    end else if (j.framing == FrameGzip) begin
      for (int k = 0; k < 4; k++) bytes.push_back(j.crc32[8*k+:8]);
      for (int k = 0; k < 4; k++) bytes.push_back(isize[8*k+:8]);
    end
  endfunction

  // Check one result against the rules of its flags
  task automatic check_job(enc_job j);
    int unsigned n;
    logic [31:0] isize;
    n     = j.data.size();
    isize = j.head.total_len[31:0] + n;

    if (j.done.tag != j.tag) fail($sformatf("%s: result tag %0d", j.name, j.done.tag));
    if (j.done.err != j.err_expected || j.out_err != j.err_expected) begin
      fail($sformatf("%s: error %02h in the result and %02h in the stream, expected %02h", j.name,
                     j.done.err, j.out_err, j.err_expected));
    end
    if (j.done.bytes_produced != j.out.size()) begin
      fail($sformatf("%s: %0d bytes produced, %0d in the stream", j.name, j.done.bytes_produced,
                     j.out.size()));
    end
    if (j.err_expected != ErrNone) begin
      if (j.out.size() != 0) fail($sformatf("%s: failed job wrote %0d bytes", j.name, j.out.size()));
      return;
    end

    if (j.done.bytes_consumed != n || j.done.crc32 != j.crc32 || j.done.adler32 != j.adler32) begin
      fail($sformatf("%s: result %0d bytes, %08h, %08h", j.name, j.done.bytes_consumed,
                     j.done.crc32, j.done.adler32));
    end
    if (j.done.stream.total_len != j.head.total_len + 64'(n)) begin
      fail($sformatf("%s: stream length %0d", j.name, j.done.stream.total_len));
    end

    // Framing header with the level fields of the effort
    begin
      byte unsigned header[$];
      byte unsigned seen  [$];
      header_of(j, header);
      foreach (header[i]) if (i < j.out.size()) seen.push_back(j.out[i]);
      if (seen != header) begin
        fail($sformatf("%s: effort %0d header %s, expected %s", j.name, j.head.effort, hex(seen),
                       hex(header)));
      end
    end

    // Sync flush or trailer at the end
    if (j.head.more) begin
      if (j.out.size() < 6 || j.out[$-3] != 8'h00 || j.out[$-2] != 8'h00 || j.out[$-1] != 8'hff
          || j.out[$] != 8'hff) begin
        fail($sformatf("%s: a more job ends without the sync flush", j.name));
      end
    end else if (j.framing == FrameZlib) begin
      logic [31:0] trailer;
      trailer = {j.out[$-3], j.out[$-2], j.out[$-1], j.out[$]};
      if (trailer != j.adler32) fail($sformatf("%s: zlib trailer %08h", j.name, trailer));
    end else if (j.framing == FrameGzip) begin
      logic [31:0] crc;
      logic [31:0] size;
      crc  = {j.out[$-4], j.out[$-5], j.out[$-6], j.out[$-7]};
      size = {j.out[$], j.out[$-1], j.out[$-2], j.out[$-3]};
      if (crc != j.crc32 || size != isize) begin
        fail($sformatf("%s: gzip trailer %08h %08h, expected %08h %08h", j.name, crc, size,
                       j.crc32, isize));
      end
    end

    if (n == 0) begin
      byte unsigned expected[$];
      empty_stream(j, expected);
      if (j.out != expected) begin
        fail($sformatf("%s: empty job gave %s, expected %s", j.name, hex(j.out), hex(expected)));
      end
    end
  endtask

  // Inflate the jobs of a stream as one stream
  task automatic check_stream(enc_stream s);
    byte unsigned all    [$];
    byte unsigned joined [];
    byte unsigned dict   [];
    byte unsigned got    [];
    int           produced;
    int           consumed;
    foreach (s.jobs[i]) foreach (s.jobs[i].out[k]) all.push_back(s.jobs[i].out[k]);
    joined = new[all.size()];
    foreach (all[i]) joined[i] = all[i];
    dict = new[s.dict.size()];
    foreach (s.dict[i]) dict[i] = s.dict[i];
    produced = inflate_bytes_dict(int'(s.framing), dict, joined, s.data.size() + 1, got, consumed);
    if (produced != s.data.size() || consumed != all.size()) begin
      fail($sformatf("%s: zlib gives %0d bytes from %0d of %0d", s.name, produced, consumed,
                     all.size()));
    end else begin
      foreach (got[i]) begin
        if (got[i] != s.data[i]) begin
          fail($sformatf("%s: byte %0d differs after inflate", s.name, i));
          break;
        end
      end
    end
    $display("   %s: %0d jobs, %0d bytes in %0d bytes, inflated whole", s.name, s.jobs.size(),
             s.data.size(), all.size());
  endtask

  initial begin
    byte unsigned no_dict[$];
    byte unsigned dict[$];
    enc_job       j;
    tag_t         tag;

    // Plain jobs and streams in each framing
    for (int f = 0; f < 3; f++) begin
      framing_e framing;
      framing = framing_e'(f);
      void'(add_job($sformatf("f%0d plain empty", f), framing, 0, 1));
      void'(add_job($sformatf("f%0d plain text", f), framing, 5000, 2));
      add_stream($sformatf("f%0d mixed", f), framing, '{5000, 0, 3000, 17, 70000, 4096, 0}, 2,
                 no_dict);
      add_stream($sformatf("f%0d stored", f), framing, '{3000, 70000, 5, 0, 100}, 0, no_dict);
      add_stream($sformatf("f%0d short", f), framing, '{9, 1, 2, 3, 4, 5, 6, 7, 8, 40}, 1, no_dict);
      add_stream($sformatf("f%0d empty ends", f), framing, '{0, 0, 100, 0}, 1, no_dict);
      add_stream($sformatf("f%0d one job", f), framing, '{300}, 1, no_dict);
    end
    for (int i = 0; i < 1000; i++) dict.push_back(8'(8'h41 + (i / 7) % 13));
    add_stream("zlib dictionary, empty first", FrameZlib, '{0, 3000, 0, 500}, 2, dict);
    add_stream("zlib dictionary", FrameZlib, '{300, 3000}, 2, dict);

    // Level fields of every effort, alone, after a dictionary and along a stream
    for (int unsigned e = 1; e <= EffortMax; e++) begin
      for (int f = 0; f < 3; f++) begin
        framing_e framing;
        framing = framing_e'(f);
        void'(add_job($sformatf("f%0d effort %0d empty", f, e), framing, 0, 1, e));
        void'(add_job($sformatf("f%0d effort %0d text", f, e), framing, 5000, 2, e));
        add_stream($sformatf("f%0d effort %0d stream", f, e), framing, '{3000, 0, 200}, 2, no_dict,
                   e);
      end
      add_stream($sformatf("zlib dictionary, effort %0d", e), FrameZlib, '{300, 0}, 2, dict, e);
      add_stream($sformatf("zlib dictionary, effort %0d, empty first", e), FrameZlib, '{0, 100},
                 1, dict, e);
    end

    // History check failed: no byte, even over several blocks or with a source error
    for (int f = 0; f < 3; f++) begin
      framing_e framing;
      framing = framing_e'(f);
      j = add_job($sformatf("f%0d CTX, two blocks", f), framing, 70000, 2);
      j.head = '{cont: 1'b1, more: f[0], ctx_bad: 1'b1, total_len: 64'd1234, default: '0};
      j.err_expected = ErrCtx;
      j = add_job($sformatf("f%0d CTX and a history read error", f), framing, 0, 1);
      j.head = '{cont: 1'b1, ctx_bad: 1'b1, default: '0};
      j.grp_err = ErrDictRead;
      j.err_expected = ErrDictRead;
      j = add_job($sformatf("f%0d CTX and a source error", f), framing, 0, 1);
      j.head = '{cont: 1'b1, more: 1'b1, ctx_bad: 1'b1, default: '0};
      j.grp_err = ErrSrcRead;
      j.err_expected = ErrCtx;
      void'(add_job($sformatf("f%0d plain after CTX", f), framing, 2000, 2));
    end

    // ISIZE wraps with the stream length
    j = add_job("gzip ISIZE past 2^32", FrameGzip, 40, 1);
    j.head = '{cont: 1'b1, total_len: 64'h1_ffff_fff0, default: '0};
    j.crc32 = 32'h1234_5678;
    j.adler32 = 32'h0fed_0cba;
    j = add_job("gzip empty ISIZE past 2^32", FrameGzip, 0, 1);
    j.head = '{cont: 1'b1, total_len: 64'h3_0000_0007, default: '0};
    j.crc32 = 32'h8765_4321;

    repeat (4) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (300) @(posedge clk_i);

    $display("== enc: %0d jobs in %0d streams and alone", pending.size(), streams.size());
    tag = '0;
    while (pending.size() != 0) begin
      drive_job(pending.pop_front(), tag);
      tag++;
    end
    while (dones_seen < sent.size() || outs_seen < sent.size()) @(posedge clk_i);
    repeat (10) @(posedge clk_i);

    $display("== enc: checking %0d results", sent.size());
    foreach (sent[i]) check_job(sent[i]);
    foreach (sent[i]) begin
      job_head_t plain;
      plain        = sent[i].head;
      plain.effort = '0;
      if (plain == '0 && sent[i].err_expected == ErrNone) begin
        byte unsigned src[];
        byte unsigned got[];
        int consumed;
        src = new[sent[i].out.size()];
        foreach (sent[i].out[k]) src[k] = sent[i].out[k];
        if (inflate_bytes(int'(sent[i].framing), src, sent[i].data.size() + 1, got, consumed)
            != sent[i].data.size() || consumed != src.size()) begin
          fail($sformatf("%s: zlib does not inflate it", sent[i].name));
        end
      end
    end
    $display("== enc: inflating %0d streams whole", streams.size());
    foreach (streams[i]) check_stream(streams[i]);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // Stop a hung run
  longint unsigned cycles = 0;
  always @(posedge clk_i) begin
    cycles++;
    if (cycles % 500000 == 0) begin
      $display("   cycle %0d: %0d of %0d results", cycles, dones_seen, sent.size() + pending.size());
    end
    if (cycles > 20000000) begin
      $display("TEST FAILED: no end after %0d cycles", cycles);
      $finish;
    end
  end

endmodule
