// Write engine context client testbench

module tb_dma_wr;
  import abz_pkg::*;

  localparam int unsigned NumClients = 5;
  localparam int unsigned CompOut = int'(WrIdCompOut);
  localparam int unsigned DecompOut = int'(WrIdDecompOut);
  localparam int unsigned Record = int'(WrIdRecord);
  localparam int unsigned CompCtx = int'(WrIdCompCtx);
  localparam int unsigned DecompCtx = int'(WrIdDecompCtx);
  localparam int unsigned MaxLive = 4;
  localparam int unsigned MaxOutLen = 3000;
  localparam int unsigned RegionBits = 28;
  localparam int unsigned NumLenClasses = 12;
  localparam int unsigned CleanJobs = 80;
  localparam int unsigned FailJobs = 80;
  localparam int unsigned StallCycles = 4000;
  localparam int unsigned StallMinJobs = 40;
  localparam int unsigned OversizeJobs = 4;

  logic            clk_i = 1'b0;
  logic            rst_ni = 1'b0;
  int              errors = 0;
  longint unsigned cycle = 0;

  always #5 clk_i = ~clk_i;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR: cycle %0d: %s", cycle, what);
    end
  endtask

  // Engine under test with all five clients

  logic     [NumClients-1:0] req_valid;
  logic     [NumClients-1:0] req_ready;
  buf_req_t [NumClients-1:0] req;
  logic     [NumClients-1:0] in_valid;
  logic     [NumClients-1:0] in_ready;
  beat_t    [NumClients-1:0] in_beat;
  logic     [NumClients-1:0] done_valid;
  logic     [NumClients-1:0] done_ready;
  wr_done_t [NumClients-1:0] done;
  ctx_req_t                  cctx_req;
  ctx_req_t                  dctx_req;
  logic     [           1:0] walk_valid;
  logic     [           1:0] walk_ready;
  buf_req_t [           1:0] walk;
  logic     [           1:0] ext_valid;
  logic     [           1:0] ext_ready;
  extent_t  [           1:0] ext;
  logic                      awvalid;
  logic                      awready;
  logic     [    AxiIdW-1:0] awid;
  addr_t                     awaddr;
  logic     [   AxiLenW-1:0] awlen;
  logic     [           2:0] awsize;
  logic     [           1:0] awburst;
  logic                      wvalid;
  logic                      wready;
  logic     [  AxiDataW-1:0] wdata;
  logic     [  AxiStrbW-1:0] wstrb;
  logic                      wlast;
  logic                      bvalid;
  logic                      bready;
  logic     [    AxiIdW-1:0] bid;
  logic     [           1:0] bresp;
  logic                      wr_idle;

  assign cctx_req = '{
          tag: req[CompCtx].tag,
          addr: req[CompCtx].addr,
          len: DictLenW'(req[CompCtx].len)
      };
  assign dctx_req = '{
          tag: req[DecompCtx].tag,
          addr: req[DecompCtx].addr,
          len: DictLenW'(req[DecompCtx].len)
      };

  abz_dma_wr u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cdst_req_valid_i (req_valid[CompOut]),
      .cdst_req_ready_o (req_ready[CompOut]),
      .cdst_req_i       (req[CompOut]),
      .cout_valid_i     (in_valid[CompOut]),
      .cout_ready_o     (in_ready[CompOut]),
      .cout_i           (in_beat[CompOut]),
      .cwr_done_valid_o (done_valid[CompOut]),
      .cwr_done_ready_i (done_ready[CompOut]),
      .cwr_done_o       (done[CompOut]),
      .ddst_req_valid_i (req_valid[DecompOut]),
      .ddst_req_ready_o (req_ready[DecompOut]),
      .ddst_req_i       (req[DecompOut]),
      .dout_valid_i     (in_valid[DecompOut]),
      .dout_ready_o     (in_ready[DecompOut]),
      .dout_i           (in_beat[DecompOut]),
      .dwr_done_valid_o (done_valid[DecompOut]),
      .dwr_done_ready_i (done_ready[DecompOut]),
      .dwr_done_o       (done[DecompOut]),
      .rec_req_valid_i  (req_valid[Record]),
      .rec_req_ready_o  (req_ready[Record]),
      .rec_req_i        (req[Record]),
      .rec_valid_i      (in_valid[Record]),
      .rec_ready_o      (in_ready[Record]),
      .rec_i            (in_beat[Record]),
      .rec_done_valid_o (done_valid[Record]),
      .rec_done_ready_i (done_ready[Record]),
      .rec_done_o       (done[Record]),
      .cctx_req_valid_i (req_valid[CompCtx]),
      .cctx_req_ready_o (req_ready[CompCtx]),
      .cctx_req_i       (cctx_req),
      .cctx_valid_i     (in_valid[CompCtx]),
      .cctx_ready_o     (in_ready[CompCtx]),
      .cctx_i           (in_beat[CompCtx]),
      .cctx_done_valid_o(done_valid[CompCtx]),
      .cctx_done_ready_i(done_ready[CompCtx]),
      .cctx_done_o      (done[CompCtx]),
      .dctx_req_valid_i (req_valid[DecompCtx]),
      .dctx_req_ready_o (req_ready[DecompCtx]),
      .dctx_req_i       (dctx_req),
      .dctx_valid_i     (in_valid[DecompCtx]),
      .dctx_ready_o     (in_ready[DecompCtx]),
      .dctx_i           (in_beat[DecompCtx]),
      .dctx_done_valid_o(done_valid[DecompCtx]),
      .dctx_done_ready_i(done_ready[DecompCtx]),
      .dctx_done_o      (done[DecompCtx]),
      .cdst_walk_valid_o(walk_valid[0]),
      .cdst_walk_ready_i(walk_ready[0]),
      .cdst_walk_o      (walk[0]),
      .cdst_ext_valid_i (ext_valid[0]),
      .cdst_ext_ready_o (ext_ready[0]),
      .cdst_ext_i       (ext[0]),
      .ddst_walk_valid_o(walk_valid[1]),
      .ddst_walk_ready_i(walk_ready[1]),
      .ddst_walk_o      (walk[1]),
      .ddst_ext_valid_i (ext_valid[1]),
      .ddst_ext_ready_o (ext_ready[1]),
      .ddst_ext_i       (ext[1]),
      .m_axi_awvalid_o  (awvalid),
      .m_axi_awready_i  (awready),
      .m_axi_awid_o     (awid),
      .m_axi_awaddr_o   (awaddr),
      .m_axi_awlen_o    (awlen),
      .m_axi_awsize_o   (awsize),
      .m_axi_awburst_o  (awburst),
      .m_axi_wvalid_o   (wvalid),
      .m_axi_wready_i   (wready),
      .m_axi_wdata_o    (wdata),
      .m_axi_wstrb_o    (wstrb),
      .m_axi_wlast_o    (wlast),
      .m_axi_bvalid_i   (bvalid),
      .m_axi_bready_o   (bready),
      .m_axi_bid_i      (bid),
      .m_axi_bresp_i    (bresp),
      .wr_idle_o        (wr_idle)
  );

  // Jobs

  typedef struct {
    int unsigned serial;
    tag_t        tag;
    addr_t       req_addr;
    int unsigned req_len;
    int unsigned stream_len;
    addr_t       start;
    int unsigned len;
    int unsigned seed;
    bit          poisoned;
    addr_t       poison_beat;
    err_e        err;
    int unsigned expect_written;
    int unsigned written;
  } job_t;

  job_t            todo          [NumClients][$];
  job_t            live          [NumClients][$];
  job_t            current       [NumClients];
  addr_t           next_addr     [NumClients];
  int unsigned     requested     [NumClients];
  int unsigned     completed     [NumClients];
  int unsigned     failed_jobs   [NumClients];
  longint unsigned bytes_done    [NumClients];
  int unsigned     class_hits    [2][NumLenClasses];
  int unsigned     resp_fails    [2][2];
  int unsigned     serials = 0;
  int unsigned     pending_resp  [int unsigned];
  bit              wrote         [addr_t];
  logic [1:0]      poison        [addr_t];

  // Knobs of the running phase
  int unsigned     poison_pct = 0;
  int unsigned     aw_ready_pct = 80;
  int unsigned     w_ready_pct = 80;
  int unsigned     b_gap_pct = 30;
  int unsigned     in_gap_pct = 20;
  bit              ctx_stall = 1'b0;

  function automatic logic [7:0] pattern(input int unsigned seed, input int unsigned offset);
    return 8'((seed >> (8 * (offset % 4))) ^ (offset * 37) ^ (offset >> 8));
  endfunction

  // Pick a history length from one of the classes, and count the class
  function automatic int unsigned pick_ctx_len(input int unsigned side);
    int unsigned choice;
    int unsigned len;
    choice = $urandom_range(0, NumLenClasses - 1);
    unique case (choice)
      0: len = 0;
      1: len = $urandom_range(1, 31);
      2: len = 32;
      3: len = $urandom_range(33, 127);
      4: len = 128;
      5: len = $urandom_range(129, 4095);
      6: len = 4096;
      7: len = $urandom_range(4097, 32767);
      8: len = 32 * $urandom_range(5, 1023);
      9: len = 32767;
      10: len = CtxHistBytes;
      default: len = CtxHistBytes - $urandom_range(1, 64);
    endcase
    class_hits[side][choice]++;
    return len;
  endfunction

  // Make a job for a client, placed after the previous one of that client
  function automatic job_t new_job(input int unsigned c, input bit oversize);
    job_t  j;
    addr_t base;
    j.serial      = serials++;
    j.tag         = tag_t'($urandom);
    j.seed        = $urandom;
    j.poisoned    = 1'b0;
    j.err         = ErrNone;
    j.written     = 0;
    j.poison_beat = '0;
    base          = ((next_addr[c] + addr_t'(31)) & ~addr_t'(31))
                  + addr_t'($urandom_range(0, 300));
    if ((c == CompCtx) || (c == DecompCtx)) begin
      // Most areas are 64-byte aligned as required, a few are not
      if ($urandom_range(0, 7) != 0) begin
        base = (base + addr_t'(63)) & ~addr_t'(63);
      end
      j.req_addr   = base;
      j.req_len    = oversize ? $urandom_range(CtxHistBytes + 1, 65535)
                              : pick_ctx_len((c == CompCtx) ? 0 : 1);
      j.stream_len = j.req_len;
      j.len        = (j.req_len > CtxHistBytes) ? CtxHistBytes : j.req_len;
      j.start      = base + addr_t'(CtxBytes) - addr_t'(j.len);
      if (oversize) begin
        j.err = ErrDstOverflow;
      end
      next_addr[c] = base + addr_t'(CtxBytes);
    end else if (c == Record) begin
      j.req_len    = ($urandom_range(0, 1) == 0) ? CqeBytes : CtxStateBytes;
      j.req_addr   = (base + addr_t'(63)) & ~(addr_t'(j.req_len) - addr_t'(1));
      j.stream_len = j.req_len;
      j.len        = j.req_len;
      j.start      = j.req_addr;
      next_addr[c] = j.req_addr + addr_t'(j.len);
    end else begin
      j.req_addr   = base;
      j.req_len    = ($urandom_range(0, 7) == 0) ? 0 : $urandom_range(1, MaxOutLen);
      j.stream_len = j.req_len;
      j.len        = j.req_len;
      j.start      = base;
      next_addr[c] = base + addr_t'(j.len);
    end
    if (next_addr[c][RegionBits-1:RegionBits-2] == 2'b11) begin
      next_addr[c] = addr_t'(c) << RegionBits;
    end
    j.expect_written = j.len;
    if ((j.len != 0) && ($urandom_range(0, 99) < poison_pct)) begin
      j.poisoned    = 1'b1;
      j.poison_beat = (j.start + addr_t'($urandom_range(0, j.len - 1))) & ~addr_t'(31);
      j.err         = ErrDstWrite;
    end
    return j;
  endfunction

  // Producers: one request, then its bytes, one job after another on each client

  typedef enum logic [1:0] {
    PrIdle,
    PrRequest,
    PrStream
  } prod_state_e;

  prod_state_e prod_state[NumClients];
  int unsigned sent      [NumClients];

  function automatic bit stalled(input int unsigned c);
    return ctx_stall && ((c == CompCtx) || (c == DecompCtx));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid  <= '0;
      req        <= '0;
      in_valid   <= '0;
      in_beat    <= '0;
      done_ready <= '0;
      for (int c = 0; c < NumClients; c++) begin
        prod_state[c] = PrIdle;
        sent[c]       = 0;
      end
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        if (in_valid[c] && in_ready[c]) begin
          in_valid[c] <= 1'b0;
        end
        unique case (prod_state[c])
          PrIdle: begin
            if ((todo[c].size() != 0) && (live[c].size() < MaxLive) && !stalled(c)) begin
              current[c] = todo[c].pop_front();
              req_valid[c]    <= 1'b1;
              req[c].tag      <= current[c].tag;
              req[c].addr     <= current[c].req_addr;
              req[c].len      <= len_t'(current[c].req_len);
              req[c].sg       <= 1'b0;
              req[c].sg_count <= '0;
              if (current[c].poisoned) begin
                poison[current[c].poison_beat] = ($urandom_range(0, 1) == 0) ? RespSlvErr
                                                                               : RespDecErr;
              end
              prod_state[c] = PrRequest;
            end
          end
          PrRequest: begin
            if (req_ready[c]) begin
              req_valid[c] <= 1'b0;
              live[c].push_back(current[c]);
              requested[c]++;
              sent[c]       = 0;
              prod_state[c] = PrStream;
            end
          end
          default: begin
            if ((!in_valid[c] || in_ready[c]) && !stalled(c)
                && ($urandom_range(0, 99) >= in_gap_pct)) begin
              int unsigned         left;
              int unsigned         count;
              logic [AxiDataW-1:0] data;
              left  = current[c].stream_len - sent[c];
              count = (left < BeatBytes) ? left : BeatBytes;
              data  = {8{$urandom}};
              for (int b = 0; b < int'(count); b++) begin
                data[8*b+:8] = pattern(current[c].seed, sent[c] + b);
              end
              in_valid[c]       <= 1'b1;
              in_beat[c].data   <= data;
              in_beat[c].nbytes <= BeatCntW'(count);
              in_beat[c].last   <= (left <= BeatBytes);
              in_beat[c].err    <= ErrNone;
              sent[c] += count;
              if (left <= BeatBytes) begin
                prod_state[c] = PrIdle;
              end
            end
          end
        endcase
        done_ready[c] <= !stalled(c) && ($urandom_range(0, 3) != 0);
      end
    end
  end

  // Answer destination walks of the output clients with one flat extent
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_ready <= '0;
      ext_valid  <= '0;
      ext        <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        walk_ready[c] <= ($urandom_range(0, 1) != 0) && !ext_valid[c];
        if (walk_valid[c] && walk_ready[c]) begin
          ext_valid[c] <= 1'b1;
          ext[c].addr  <= walk[c].addr;
          ext[c].len   <= walk[c].len;
          ext[c].last  <= 1'b1;
          ext[c].err   <= ErrNone;
        end else if (ext_valid[c] && ext_ready[c]) begin
          ext_valid[c] <= 1'b0;
        end
      end
    end
  end

  // Memory: check every strobed byte, then answer each burst after its data

  typedef struct {
    int unsigned id;
    addr_t       addr;
    int unsigned len;
  } burst_t;

  typedef struct {
    addr_t           addr;
    int unsigned     len;
    int unsigned     serial;
    longint unsigned due;
  } resp_t;

  burst_t      aw_queue[$];
  resp_t       b_queue [NumClients][$];
  resp_t       b_sent;
  int unsigned w_beat;
  int unsigned w_serial;

  function automatic int find_job(input int unsigned c, input addr_t a);
    foreach (live[c][k]) begin
      if ((a >= live[c][k].start) && (a < live[c][k].start + addr_t'(live[c][k].len))) begin
        return k;
      end
    end
    return -1;
  endfunction

  function automatic int unsigned first_lane(input logic [AxiStrbW-1:0] strb);
    for (int unsigned lane = 0; lane < AxiStrbW; lane++) begin
      if (strb[lane]) begin
        return lane;
      end
    end
    return 0;
  endfunction

  task automatic check_beat(input burst_t b, input int unsigned beat);
    addr_t a;
    int    k;
    for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
      if (wstrb[lane]) begin
        a = b.addr + addr_t'(BeatBytes * beat) + addr_t'(lane);
        k = find_job(b.id, a);
        if (k < 0) begin
          fail($sformatf("client %0d wrote 0x%0h outside every open job", b.id, a));
        end else begin
          if (wdata[8*lane+:8] != pattern(live[b.id][k].seed, int'(a - live[b.id][k].start))) begin
            fail($sformatf("client %0d wrote 0x%02h at 0x%0h, expected 0x%02h", b.id,
                           wdata[8*lane+:8], a,
                           pattern(live[b.id][k].seed, int'(a - live[b.id][k].start))));
          end
          if (wrote.exists(a)) begin
            fail($sformatf("client %0d wrote 0x%0h twice", b.id, a));
          end
          if (beat == 0 && a == b.addr + addr_t'(lane) && lane == first_lane(wstrb)) begin
            w_serial = live[b.id][k].serial;
          end else if (live[b.id][k].serial != w_serial) begin
            fail($sformatf("client %0d burst at 0x%0h spans two jobs", b.id, b.addr));
          end
          wrote[a] = 1'b1;
          live[b.id][k].written++;
        end
      end
    end
  endtask

  function automatic bit job_open(input int unsigned c, input int unsigned serial);
    foreach (live[c][k]) begin
      if (live[c][k].serial == serial) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [1:0] burst_resp(input resp_t r);
    for (int unsigned beat = 0; beat <= r.len; beat++) begin
      if (poison.exists(r.addr + addr_t'(BeatBytes * beat))) begin
        return poison[r.addr+addr_t'(BeatBytes*beat)];
      end
    end
    return RespOkay;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
      w_beat = 0;
      aw_queue.delete();
    end else begin
      awready <= ($urandom_range(0, 99) < aw_ready_pct);
      wready  <= ($urandom_range(0, 99) < w_ready_pct);

      // Take bursts in AW order
      if (awvalid && awready) begin
        aw_queue.push_back('{id: int'(awid), addr: awaddr, len: int'(awlen)});
        if (awid >= AxiIdW'(NumClients)) begin
          fail($sformatf("AW with unknown ID %0d", awid));
        end
        if ((awaddr[4:0] != '0) || (awlen > 3) || ((8'(awaddr[6:5]) + awlen) > 8'd3)) begin
          fail($sformatf("AW 0x%0h len %0d leaves its 128-byte block", awaddr, awlen));
        end
        if ((awsize != 3'd5) || (awburst != 2'b01)) begin
          fail("AW is not INCR with 32-byte beats");
        end
      end

      // Check each data beat against the burst it belongs to
      if (wvalid && wready) begin
        if (aw_queue.size() == 0) begin
          fail("W beat ahead of its AW");
        end else begin
          if (wlast != (w_beat == aw_queue[0].len)) begin
            fail($sformatf("WLAST %0d on beat %0d of a %0d-beat burst", wlast, w_beat,
                           aw_queue[0].len + 1));
          end
          if (wstrb == '0) begin
            fail("W beat with no strobe");
          end
          check_beat(aw_queue[0], w_beat);
          if (wlast) begin
            b_queue[aw_queue[0].id].push_back('{addr: aw_queue[0].addr, len: aw_queue[0].len,
                                               serial: w_serial,
                                               due: cycle + longint'($urandom_range(1, 40))});
            if (pending_resp.exists(w_serial)) begin
              pending_resp[w_serial]++;
            end else begin
              pending_resp[w_serial] = 1;
            end
            void'(aw_queue.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end

      // Answer one ID at a time, picked at random among the ready ones
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        pending_resp[b_sent.serial]--;
        if (!job_open(int'(bid), b_sent.serial)) begin
          fail($sformatf("client %0d response after its job's result", bid));
        end
      end
      if ((!bvalid || bready) && ($urandom_range(0, 99) >= b_gap_pct)) begin
        int unsigned first;
        first = $urandom_range(0, NumClients - 1);
        for (int unsigned n = 0; n < NumClients; n++) begin
          int unsigned c;
          c = (first + n) % NumClients;
          if ((b_queue[c].size() != 0) && (b_queue[c][0].due <= cycle)) begin
            resp_t r;
            r      = b_queue[c].pop_front();
            b_sent = r;
            bvalid <= 1'b1;
            bid    <= AxiIdW'(c);
            bresp  <= burst_resp(r);
            if ((c >= CompCtx) && (burst_resp(r) != RespOkay)) begin
              int unsigned kind;
              kind = (burst_resp(r) == RespDecErr) ? 1 : 0;
              resp_fails[c-CompCtx][kind] = resp_fails[c-CompCtx][kind] + 1;
            end
            break;
          end
        end
      end
    end
  end

  // Results: in request order, after every byte, with the expected code and count

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int c = 0; c < NumClients; c++) begin
        if (done_valid[c] && done_ready[c]) begin
          if (live[c].size() == 0) begin
            fail($sformatf("client %0d gave a result with no job open", c));
          end else begin
            job_t        j;
            int unsigned expect_bytes;
            j            = live[c].pop_front();
            expect_bytes = (j.err == ErrDstWrite) ? j.written : j.expect_written;
            if (done[c].tag != j.tag) begin
              fail($sformatf("client %0d result tag %0d, expected %0d", c, done[c].tag, j.tag));
            end
            if (done[c].err != j.err) begin
              fail($sformatf("client %0d result code 0x%02h, expected 0x%02h (len %0d)", c,
                             done[c].err, j.err, j.req_len));
            end
            if (int'(done[c].bytes_written) != int'(expect_bytes)) begin
              fail($sformatf("client %0d result %0d bytes written, expected %0d", c,
                             done[c].bytes_written, expect_bytes));
            end
            if ((j.err != ErrDstWrite) && (j.written != j.expect_written)) begin
              fail($sformatf("client %0d wrote %0d bytes, expected %0d", c, j.written,
                             j.expect_written));
            end
            if (pending_resp.exists(j.serial)) begin
              if (pending_resp[j.serial] != 0) begin
                fail($sformatf("client %0d result ahead of a write response", c));
              end
              pending_resp.delete(j.serial);
            end
            for (int unsigned k = 0; k < j.len; k++) begin
              wrote.delete(j.start + addr_t'(k));
            end
            if (j.poisoned) begin
              poison.delete(j.poison_beat);
              failed_jobs[c]++;
            end
            completed[c]++;
            bytes_done[c] += longint'(j.written);
          end
        end
      end
    end
  end

  // Idle must stay low while a save is open
  always @(negedge clk_i) begin
    if (rst_ni && wr_idle && ((live[CompCtx].size() != 0) || (live[DecompCtx].size() != 0))) begin
      fail("wr_idle_o high with a context save open");
    end
  end

  // Phases

  task automatic wait_drained(input string phase);
    longint unsigned start;
    start = cycle;
    forever begin
      bit busy;
      busy = 1'b0;
      for (int c = 0; c < NumClients; c++) begin
        if ((todo[c].size() != 0) || (live[c].size() != 0) || (prod_state[c] != PrIdle)) begin
          busy = 1'b1;
        end
      end
      if (!busy && wr_idle) begin
        break;
      end
      @(posedge clk_i);
      if (cycle - start > 3_000_000) begin
        fail($sformatf("%s: jobs left open", phase));
        break;
      end
    end
    $display("dma_wr: %s: results %0d %0d %0d %0d %0d (out, out, record, cctx, dctx)", phase,
             completed[0], completed[1], completed[2], completed[3], completed[4]);
  endtask

  task automatic queue_jobs(input int unsigned count, input bit oversize_ctx);
    for (int unsigned n = 0; n < count; n++) begin
      for (int unsigned c = 0; c < NumClients; c++) begin
        if (oversize_ctx && (c < CompCtx)) begin
          continue;
        end
        todo[c].push_back(new_job(c, oversize_ctx));
      end
    end
  endtask

  task automatic random_phase(input string phase, input int unsigned count);
    queue_jobs(count, 1'b0);
    wait_drained(phase);
  endtask

  // Stall both context producers in the middle of a burst, and count the other clients' jobs
  task automatic stall_phase();
    int unsigned others_before;
    int unsigned moved;
    todo[CompCtx].push_back(new_job(CompCtx, 1'b0));
    todo[DecompCtx].push_back(new_job(DecompCtx, 1'b0));
    for (int unsigned c = CompCtx; c <= DecompCtx; c++) begin
      int unsigned len;
      len = (c == CompCtx) ? CtxHistBytes : CtxHistBytes - 16;
      todo[c][0].req_len        = len;
      todo[c][0].stream_len     = len;
      todo[c][0].len            = len;
      todo[c][0].expect_written = len;
      todo[c][0].start          = todo[c][0].req_addr + addr_t'(CtxBytes) - addr_t'(len);
    end
    wait ((sent[CompCtx] > 1000) && (sent[CompCtx] % 128 == 32) && (sent[DecompCtx] > 500));
    ctx_stall     = 1'b1;
    others_before = completed[CompOut] + completed[DecompOut] + completed[Record];
    for (int unsigned c = 0; c < Record + 1; c++) begin
      for (int n = 0; n < 60; n++) begin
        todo[c].push_back(new_job(c, 1'b0));
      end
    end
    repeat (StallCycles) @(posedge clk_i);
    moved = completed[CompOut] + completed[DecompOut] + completed[Record] - others_before;
    $display("dma_wr: stall: %0d output and record jobs done while both context saves stalled",
             moved);
    if (moved < StallMinJobs) begin
      fail($sformatf("only %0d other jobs done while the context saves stalled", moved));
    end
    ctx_stall = 1'b0;
    wait_drained("stall");
  endtask

  // Send more or fewer bytes than a save asks for
  task automatic miscount_phase();
    for (int n = 0; n < int'(OversizeJobs); n++) begin
      for (int unsigned c = CompCtx; c <= DecompCtx; c++) begin
        job_t j;
        j = new_job(c, 1'b0);
        if ((n % 2 == 0) || (j.len == 0)) begin
          j.stream_len = j.len + $urandom_range(1, 40);
          j.err        = ErrDstOverflow;
        end else begin
          j.stream_len     = j.len - $urandom_range(1, (j.len < 40) ? j.len : 40);
          j.expect_written = j.stream_len;
        end
        todo[c].push_back(j);
      end
    end
    wait_drained("miscount");
  endtask

  initial begin
    for (int c = 0; c < NumClients; c++) begin
      next_addr[c] = addr_t'(c) << RegionBits;
    end
    repeat (3) @(posedge clk_i);
    #1 rst_ni = 1'b1;
    @(posedge clk_i);

    $display("dma_wr: random jobs on all clients, every response OKAY");
    random_phase("clean", CleanJobs);

    $display("dma_wr: random jobs, SLVERR or DECERR in a third of them, heavy backpressure");
    poison_pct   = 35;
    aw_ready_pct = 40;
    w_ready_pct  = 50;
    b_gap_pct    = 70;
    in_gap_pct   = 40;
    random_phase("failing", FailJobs);
    poison_pct   = 0;
    aw_ready_pct = 80;
    w_ready_pct  = 80;
    b_gap_pct    = 30;
    in_gap_pct   = 20;

    $display("dma_wr: both context producers stalled mid-burst with their results held");
    stall_phase();

    $display("dma_wr: saves longer than the history area, or with too many or too few bytes");
    queue_jobs(OversizeJobs, 1'b1);
    wait_drained("oversize");
    miscount_phase();

    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < int'(NumLenClasses); k++) begin
        if (class_hits[s][k] == 0) begin
          fail($sformatf("%s context client never had length class %0d",
                         (s == 0) ? "compressor" : "decompressor", k));
        end
      end
      if ((resp_fails[s][0] == 0) || (resp_fails[s][1] == 0)) begin
        fail("a context client did not see both SLVERR and DECERR");
      end
    end
    for (int c = 0; c < NumClients; c++) begin
      $display("dma_wr: client %0d: %0d requests, %0d results, %0d failed, %0d bytes written", c,
               requested[c], completed[c], failed_jobs[c], bytes_done[c]);
      if (requested[c] != completed[c]) begin
        fail($sformatf("client %0d: %0d requests but %0d results", c, requested[c], completed[c]));
      end
    end
    if (wrote.size() != 0) begin
      fail($sformatf("%0d written bytes left unaccounted", wrote.size()));
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // Stop a run that hangs
  always @(posedge clk_i) begin
    if (cycle > 20_000_000) begin
      $display("TEST FAILED: time-out");
      $finish;
    end
  end

endmodule
