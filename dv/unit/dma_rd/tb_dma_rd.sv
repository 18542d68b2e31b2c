// Read engine dictionary testbench

module tb_dma_rd;
  import abz_pkg::*;

  localparam int unsigned RandomJobs = 400;
  localparam int unsigned RateJobs = 6;
  localparam int unsigned RateSrcLen = 65536;
  localparam int unsigned RateLatency = 150;
  localparam int unsigned ReadIdCount = 8;
  localparam int unsigned DictId = int'(RdIdDecDict);
  localparam int unsigned CompSrcId = int'(RdIdCompSrc);

  // Buffers stay below 4 MiB, where the checker follows them: bit 21 marks buffers whose beats
  // may fail, bit 20 the SG lists, and the rest is reused from the bottom every 1 MiB
  localparam int unsigned FailBit = 21;
  localparam int unsigned ListBit = 20;
  localparam int unsigned AreaBytes = 1 << 20;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int   errors = 0;
  longint unsigned cycle = 0;

  always #5 clk_i = ~clk_i;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // Engine under test, with the compressor source and the dictionary client in use
  logic                    sqe_req_ready;
  logic                    sqe_valid;
  beat_t                   sqe_beat;
  logic                    csrc_req_valid;
  logic                    csrc_req_ready;
  csrc_req_t               csrc_req;
  logic                    csrc_valid;
  logic                    csrc_ready;
  beat_t                   csrc_beat;
  logic                    dsrc_req_ready;
  logic                    dsrc_valid;
  beat_t                   dsrc_beat;
  logic                    ddict_req_valid;
  logic                    ddict_req_ready;
  dict_ref_t               ddict_req;
  logic                    ddict_valid;
  logic                    ddict_ready;
  beat_t                   ddict_beat;
  logic                    cdst_walk_ready;
  logic                    cdst_ext_valid;
  extent_t                 cdst_ext;
  logic                    ddst_walk_ready;
  logic                    ddst_ext_valid;
  extent_t                 ddst_ext;
  logic                    arvalid;
  logic                    arready;
  logic     [  AxiIdW-1:0] arid;
  addr_t                   araddr;
  logic     [ AxiLenW-1:0] arlen;
  logic     [         2:0] arsize;
  logic     [         1:0] arburst;
  logic                    rvalid;
  logic                    rready;
  logic     [  AxiIdW-1:0] rid;
  logic     [AxiDataW-1:0] rdata;
  logic     [         1:0] rresp;
  logic                    rlast;
  logic                    rd_idle;

  abz_dma_rd u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sqe_req_valid_i  (1'b0),
      .sqe_req_ready_o  (sqe_req_ready),
      .sqe_req_i        ('0),
      .sqe_valid_o      (sqe_valid),
      .sqe_ready_i      (1'b1),
      .sqe_o            (sqe_beat),
      .csrc_req_valid_i (csrc_req_valid),
      .csrc_req_ready_o (csrc_req_ready),
      .csrc_req_i       (csrc_req),
      .csrc_valid_o     (csrc_valid),
      .csrc_ready_i     (csrc_ready),
      .csrc_o           (csrc_beat),
      .dsrc_req_valid_i (1'b0),
      .dsrc_req_ready_o (dsrc_req_ready),
      .dsrc_req_i       ('0),
      .dsrc_valid_o     (dsrc_valid),
      .dsrc_ready_i     (1'b1),
      .dsrc_o           (dsrc_beat),
      .ddict_req_valid_i(ddict_req_valid),
      .ddict_req_ready_o(ddict_req_ready),
      .ddict_req_i      (ddict_req),
      .ddict_valid_o    (ddict_valid),
      .ddict_ready_i    (ddict_ready),
      .ddict_o          (ddict_beat),
      .cdst_walk_valid_i(1'b0),
      .cdst_walk_ready_o(cdst_walk_ready),
      .cdst_walk_i      ('0),
      .cdst_ext_valid_o (cdst_ext_valid),
      .cdst_ext_ready_i (1'b1),
      .cdst_ext_o       (cdst_ext),
      .ddst_walk_valid_i(1'b0),
      .ddst_walk_ready_o(ddst_walk_ready),
      .ddst_walk_i      ('0),
      .ddst_ext_valid_o (ddst_ext_valid),
      .ddst_ext_ready_i (1'b1),
      .ddst_ext_o       (ddst_ext),
      .m_axi_arvalid_o  (arvalid),
      .m_axi_arready_i  (arready),
      .m_axi_arid_o     (arid),
      .m_axi_araddr_o   (araddr),
      .m_axi_arlen_o    (arlen),
      .m_axi_arsize_o   (arsize),
      .m_axi_arburst_o  (arburst),
      .m_axi_rvalid_i   (rvalid),
      .m_axi_rready_o   (rready),
      .m_axi_rid_i      (rid),
      .m_axi_rdata_i    (rdata),
      .m_axi_rresp_i    (rresp),
      .m_axi_rlast_i    (rlast),
      .rd_idle_o        (rd_idle)
  );

  abz_dma_rd_sva #(
      .ProgressBound(100)
  ) u_sva (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sqe_req_valid_i  (1'b0),
      .sqe_req_ready_o  (sqe_req_ready),
      .sqe_req_i        ('0),
      .sqe_valid_o      (sqe_valid),
      .sqe_ready_i      (1'b1),
      .sqe_o            (sqe_beat),
      .csrc_req_valid_i (csrc_req_valid),
      .csrc_req_ready_o (csrc_req_ready),
      .csrc_req_i       (csrc_req),
      .csrc_valid_o     (csrc_valid),
      .csrc_ready_i     (csrc_ready),
      .csrc_o           (csrc_beat),
      .dsrc_req_valid_i (1'b0),
      .dsrc_req_ready_o (dsrc_req_ready),
      .dsrc_req_i       ('0),
      .dsrc_valid_o     (dsrc_valid),
      .dsrc_ready_i     (1'b1),
      .dsrc_o           (dsrc_beat),
      .ddict_req_valid_i(ddict_req_valid),
      .ddict_req_ready_o(ddict_req_ready),
      .ddict_req_i      (ddict_req),
      .ddict_valid_o    (ddict_valid),
      .ddict_ready_i    (ddict_ready),
      .ddict_o          (ddict_beat),
      .m_axi_arvalid_o  (arvalid),
      .m_axi_arready_i  (arready),
      .m_axi_arid_o     (arid),
      .m_axi_araddr_o   (araddr),
      .m_axi_arlen_o    (arlen),
      .m_axi_arsize_o   (arsize),
      .m_axi_arburst_o  (arburst),
      .m_axi_rvalid_i   (rvalid),
      .m_axi_rready_o   (rready),
      .m_axi_rid_i      (rid),
      .m_axi_rresp_i    (rresp),
      .m_axi_rlast_i    (rlast)
  );

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR: cycle %0d: %s", cycle, what);
    end
  endtask

  // Memory: bytes made from the address and ID, with SG lists written over them

  logic [7:0] list_bytes[addr_t];
  logic       failed_beats[addr_t];

  function automatic logic [7:0] mem_byte(input addr_t addr, input logic [AxiIdW-1:0] id);
    if (list_bytes.exists(addr)) begin
      return list_bytes[addr];
    end
    return abz_formal_pkg::rd_byte(addr, id, 1'b0);
  endfunction

  // Bursts are answered in AR order after their latency, at most one beat a cycle
  typedef struct {
    logic [AxiIdW-1:0]  id;
    addr_t              addr;
    logic [AxiLenW-1:0] len;
    longint unsigned    due;
  } burst_t;

  burst_t             bursts[$];
  logic [AxiLenW-1:0] r_beat;
  int unsigned        latency_min = 1;
  int unsigned        latency_max = 40;
  int unsigned        ar_stall_pct = 25;
  int unsigned        r_gap_pct = 20;
  int unsigned        fail_per_mille = 0;
  int unsigned        flight[ReadIdCount];
  int unsigned        dict_flight_max = 0;
  int unsigned        total_flight_max = 0;
  int unsigned        failed_count = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= '0;
      rlast   <= 1'b0;
      r_beat  <= '0;
      bursts.delete();
      for (int i = 0; i < ReadIdCount; i++) begin
        flight[i] = 0;
      end
    end else begin
      arready <= ($urandom_range(0, 99) >= ar_stall_pct);
      if (arvalid && arready) begin
        burst_t burst;
        burst.id   = arid;
        burst.addr = araddr;
        burst.len  = arlen;
        burst.due  = cycle + longint'($urandom_range(latency_min, latency_max));
        bursts.push_back(burst);
        flight[int'(arid)]++;
      end
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        if (rlast) begin
          flight[int'(rid)]--;
        end
      end
      if ((!rvalid || rready) && (bursts.size() != 0) && (bursts[0].due <= cycle)
          && ($urandom_range(0, 99) >= r_gap_pct)) begin
        addr_t beat_addr;
        logic  fail_beat;
        beat_addr = bursts[0].addr + addr_t'({r_beat, 5'd0});
        fail_beat = beat_addr[FailBit] && ($urandom_range(0, 999) < fail_per_mille);
        rvalid <= 1'b1;
        rid    <= bursts[0].id;
        rlast  <= (r_beat == bursts[0].len);
        for (int b = 0; b < BeatBytes; b++) begin
          rdata[8*b+:8] <= mem_byte(beat_addr + addr_t'(b), bursts[0].id);
        end
        rresp <= fail_beat ? 2'b10 : 2'b00;
        if (fail_beat) begin
          failed_beats[beat_addr] = 1'b1;
          failed_count++;
        end
        if (r_beat == bursts[0].len) begin
          r_beat <= '0;
          void'(bursts.pop_front());
        end else begin
          r_beat <= r_beat + 1'b1;
        end
      end
    end
  end

  // Check the dictionary client's own limit and the port's, from AR handshake to RLAST
  always @(posedge clk_i) begin
    int unsigned total;
    if (rst_ni) begin
      total = 0;
      for (int i = 0; i < ReadIdCount; i++) begin
        total += flight[i];
      end
      if (flight[DictId] > dict_flight_max) begin
        dict_flight_max = flight[DictId];
      end
      if (total > total_flight_max) begin
        total_flight_max = total;
      end
      if (flight[DictId] > 8) begin
        fail($sformatf("%0d dictionary bursts in flight", flight[DictId]));
      end
      if (total > MaxRdOutstanding) begin
        fail($sformatf("%0d bursts in flight", total));
      end
    end
  end

  // Count the cycles in which the dictionary client lost the port to the compressor source
  int unsigned lost_count = 0;

  always @(posedge clk_i) begin
    if (rst_ni && u_dut.ar_req[DictId] && u_dut.ar_gnt[CompSrcId]) begin
      lost_count++;
    end
  end

  // Expected streams, in order for each client

  typedef struct {
    bit          dict;
    bit          sg;
    addr_t       addr;
    int unsigned len;
    addr_t       ent_addr[$];
    int unsigned ent_len[$];
  } stream_t;

  // Client 0 is the compressor source, client 1 the dictionary client
  stream_t expected[2][$];

  // Give the memory address of a stream byte, or none past the end of an SG list
  function automatic bit stream_addr(input stream_t s, input int unsigned pos, output addr_t addr);
    int unsigned base;
    if (!s.sg) begin
      addr = s.addr + addr_t'(pos);
      return 1'b1;
    end
    base = 0;
    foreach (s.ent_len[i]) begin
      if (pos < base + s.ent_len[i]) begin
        addr = s.ent_addr[i] + addr_t'(pos) - addr_t'(base);
        return 1'b1;
      end
      base += s.ent_len[i];
    end
    addr = '0;
    return 1'b0;
  endfunction

  // Find the bytes and the code a stream ends with, from the beats that failed while it was read
  function automatic void stream_end(input stream_t s, output int unsigned bytes, output err_e err);
    int unsigned avail;
    bytes = s.len;
    err   = ErrNone;
    if (s.sg) begin
      avail = 0;
      foreach (s.ent_len[i]) begin
        avail += s.ent_len[i];
      end
      if ((s.ent_len.size() == 0) && (s.len != 0)) begin
        err = ErrSgShort;
        bytes = 0;
      end else if (avail < s.len) begin
        err = ErrSgShort;
        bytes = avail;
      end
      return;
    end
    for (addr_t beat = {s.addr[AxiAddrW-1:5], 5'd0}; beat < s.addr + addr_t'(s.len);
         beat += 32) begin
      if (failed_beats.exists(beat)) begin
        bytes = (beat > s.addr) ? int'(beat - s.addr) : 0;
        err   = s.dict ? ErrDictRead : ErrSrcRead;
        return;
      end
    end
  endfunction

  // Output checkers
  int unsigned stream_pos[2] = '{0, 0};
  int unsigned streams[2] = '{0, 0};
  int unsigned dict_failed = 0;
  int unsigned src_after_dict_fail = 0;
  bit          last_dict_failed = 1'b0;

  task automatic check_beat(input int client, input beat_t beat);
    string             name;
    logic [AxiIdW-1:0] id;
    stream_t           s;
    int unsigned       pos;
    int unsigned       bytes;
    err_e              err;
    addr_t             addr;
    name = (client == 0) ? "csrc" : "ddict";
    id   = (client == 0) ? AxiIdW'(RdIdCompSrc) : AxiIdW'(RdIdDecDict);
    if (expected[client].size() == 0) begin
      fail($sformatf("%s: beat with no stream expected", name));
      return;
    end
    s   = expected[client][0];
    pos = stream_pos[client];
    for (int b = 0; b < int'(beat.nbytes); b++) begin
      if (!stream_addr(s, pos + b, addr)) begin
        fail($sformatf("%s: byte %0d past the list", name, pos + b));
        break;
      end
      if (beat.data[8*b+:8] != mem_byte(addr, id)) begin
        fail($sformatf("%s: stream %0d byte %0d is %02x, expected %02x", name, streams[client],
                       pos + b, beat.data[8*b+:8], mem_byte(addr, id)));
        break;
      end
    end
    pos += beat.nbytes;
    stream_pos[client] = pos;
    if (!beat.last) begin
      if (beat.nbytes != BeatCntW'(BeatBytes)) begin
        fail($sformatf("%s: short beat of %0d bytes before the end", name, beat.nbytes));
      end
      if (beat.err != ErrNone) begin
        fail($sformatf("%s: error %s before the end", name, beat.err.name()));
      end
      return;
    end
    stream_end(s, bytes, err);
    if ((pos != bytes) || (beat.err != err)) begin
      fail($sformatf({"%s: stream %0d (%s, %0d bytes at %h) ended after %0d bytes with %s, ",
                      "expected %0d with %s"},
                     name, streams[client], s.dict ? "dictionary" : "source", s.len, s.addr, pos,
                     beat.err.name(), bytes, err.name()));
    end
    if (s.dict && (err != ErrNone)) begin
      dict_failed++;
    end
    if ((client == 0) && !s.dict && last_dict_failed) begin
      src_after_dict_fail++;
    end
    if (client == 0) begin
      last_dict_failed = s.dict && (err != ErrNone);
    end
    void'(expected[client].pop_front());
    stream_pos[client] = 0;
    streams[client]++;
  endtask

  always @(posedge clk_i) begin
    if (rst_ni && csrc_valid && csrc_ready) begin
      check_beat(0, csrc_beat);
    end
    if (rst_ni && ddict_valid && ddict_ready) begin
      check_beat(1, ddict_beat);
    end
  end

  // Consumers: random readiness, or a budget of 8 bytes a cycle for the compressor source
  bit          rate_mode = 1'b0;
  int unsigned csrc_budget = 0;
  int unsigned ready_pct = 70;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csrc_ready  <= 1'b0;
      ddict_ready <= 1'b0;
      csrc_budget <= 0;
    end else if (rate_mode) begin
      int unsigned budget;
      budget = csrc_budget;
      if (csrc_valid && csrc_ready) begin
        budget -= csrc_beat.nbytes;
      end
      budget = (budget + Lanes > 2 * BeatBytes) ? 2 * BeatBytes : budget + Lanes;
      csrc_budget <= budget;
      csrc_ready  <= (budget >= BeatBytes);
      ddict_ready <= 1'b1;
    end else begin
      csrc_ready  <= ($urandom_range(0, 99) < ready_pct);
      ddict_ready <= ($urandom_range(0, 99) < ready_pct);
    end
  end

  // Requests, each held until taken

  csrc_req_t csrc_pending[$];
  dict_ref_t ddict_pending[$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csrc_req_valid  <= 1'b0;
      csrc_req        <= '0;
      ddict_req_valid <= 1'b0;
      ddict_req       <= '0;
    end else begin
      if (csrc_req_valid && csrc_req_ready) begin
        void'(csrc_pending.pop_front());
      end
      if (ddict_req_valid && ddict_req_ready) begin
        void'(ddict_pending.pop_front());
      end
      csrc_req_valid  <= csrc_pending.size() != 0;
      csrc_req        <= (csrc_pending.size() != 0) ? csrc_pending[0] : '0;
      ddict_req_valid <= ddict_pending.size() != 0;
      ddict_req       <= (ddict_pending.size() != 0) ? ddict_pending[0] : '0;
    end
  end

  int unsigned next_offset[2] = '{0, 0};

  // Place each buffer in memory that no stream in flight uses, and forget the failed beats left
  // there by an earlier one
  function automatic addr_t new_buffer(input int unsigned len, input bit failable,
                                       input bit list = 1'b0);
    int unsigned span;
    addr_t       addr;
    span = ((len + 8191) / 4096) * 4096;
    if (next_offset[list] + span > AreaBytes) begin
      next_offset[list] = 0;
    end
    addr = addr_t'(next_offset[list] + $urandom_range(0, 4095));
    next_offset[list] += span;
    addr[FailBit] = failable;
    addr[ListBit] = list;
    for (addr_t beat = {addr[AxiAddrW-1:5], 5'd0}; beat < addr + addr_t'(len); beat += 32) begin
      failed_beats.delete(beat);
    end
    return addr;
  endfunction

  function automatic int unsigned pick_len(input int unsigned max, input bit edges);
    int unsigned choice;
    choice = $urandom_range(0, 9);
    if (edges && (choice == 0)) begin
      return $urandom_range(1, 9);
    end
    if (edges && (choice == 1)) begin
      return max - $urandom_range(0, 1);
    end
    if (choice < 5) begin
      return $urandom_range(1, 300);
    end
    return $urandom_range(1, max);
  endfunction

  task automatic send_csrc(input int unsigned dict_len, input int unsigned src_len, input bit sg);
    stream_t   d;
    stream_t   s;
    csrc_req_t req;
    req = '0;
    if (dict_len != 0) begin
      d.dict = 1'b1;
      d.sg   = 1'b0;
      d.len  = dict_len;
      d.addr = new_buffer(dict_len, 1'b1);
      req.dict.addr = d.addr;
      req.dict.len  = DictLenW'(dict_len);
    end
    s.dict = 1'b0;
    s.sg   = sg;
    s.len  = src_len;
    req.src.tag = tag_t'($urandom);
    req.src.len = len_t'(src_len);
    req.src.sg  = sg;
    if (!sg) begin
      s.addr = new_buffer(src_len, 1'b1);
      req.src.addr = s.addr;
    end else begin
      int unsigned count;
      int unsigned total;
      addr_t       list;
      count = $urandom_range(1, 3);
      total = 0;
      list  = new_buffer(count * SgEntryBytes, 1'b0, 1'b1);
      for (int i = 0; i < int'(count); i++) begin
        int unsigned ent_len;
        addr_t       ent_addr;
        sg_entry_t   entry;
        ent_len  = ($urandom_range(0, 5) == 0) ? 0 : $urandom_range(1, 3000);
        ent_addr = new_buffer(ent_len, 1'b0);
        entry    = '{reserved: 32'($urandom), len: len_t'(ent_len), addr: ent_addr};
        for (int b = 0; b < int'(SgEntryBytes); b++) begin
          list_bytes[list+addr_t'(i*SgEntryBytes+b)] = entry[8*b+:8];
        end
        s.ent_addr.push_back(ent_addr);
        s.ent_len.push_back(ent_len);
        total += ent_len;
      end
      // Fall short of the entries now and then
      s.len = ($urandom_range(0, 7) == 0) ? total + 1 : $urandom_range(1, total + 1);
      if (s.len > total + 1) begin
        s.len = total + 1;
      end
      req.src.len      = len_t'(s.len);
      req.src.addr     = list;
      req.src.sg_count = SgCountW'(count);
    end
    if (dict_len != 0) begin
      expected[0].push_back(d);
    end
    expected[0].push_back(s);
    csrc_pending.push_back(req);
    wait (csrc_pending.size() == 0);
  endtask

  task automatic send_ddict(input int unsigned len);
    stream_t s;
    s.dict = 1'b1;
    s.sg   = 1'b0;
    s.len  = len;
    s.addr = new_buffer(len, 1'b1);
    expected[1].push_back(s);
    ddict_pending.push_back('{addr: s.addr, len: DictLenW'(len)});
    wait (ddict_pending.size() == 0);
  endtask

  task automatic wait_drained(input string phase);
    longint unsigned start;
    start = cycle;
    while ((expected[0].size() != 0) || (expected[1].size() != 0) || !rd_idle) begin
      @(posedge clk_i);
      if (cycle - start > 2_000_000) begin
        fail($sformatf("%s: streams left undelivered, %0d source and %0d dictionary", phase,
                       expected[0].size(), expected[1].size()));
        return;
      end
    end
  endtask

  // Random jobs on both clients, dictionaries of every length class, SG and plain sources
  task automatic random_phase(input string phase, input int unsigned jobs);
    fork
      begin
        for (int unsigned j = 0; j < jobs; j++) begin
          int unsigned dict_len;
          bit          sg;
          dict_len = ($urandom_range(0, 2) == 0) ? 0 : pick_len(CompDictMax, 1'b1);
          sg       = ($urandom_range(0, 3) == 0);
          send_csrc(dict_len, sg ? 0 : (($urandom_range(0, 7) == 0) ? 0 : pick_len(8192, 1'b0)),
                    sg);
          repeat ($urandom_range(0, 20)) @(posedge clk_i);
        end
      end
      begin
        for (int unsigned j = 0; j < jobs / 2; j++) begin
          send_ddict(pick_len(DecompDictMax, 1'b1));
          repeat ($urandom_range(0, 40)) @(posedge clk_i);
        end
      end
    join
    wait_drained(phase);
    $display("dma_rd: %s: %0d source and %0d dictionary streams checked so far", phase,
             streams[0], streams[1]);
  endtask

  // Long sources behind 16 KiB dictionaries, taken at 8 bytes a cycle beside a dictionary
  // client that always has a 32 KiB read to make
  longint unsigned rate_start;
  longint unsigned rate_cycles;
  longint unsigned rate_bytes;
  bit              rate_busy = 1'b0;
  int unsigned     starved = 0;
  longint unsigned dict_start;
  longint unsigned dict_cycles;

  always @(posedge clk_i) begin
    if (rst_ni && rate_busy) begin
      if (csrc_valid && csrc_ready) begin
        rate_bytes += longint'(csrc_beat.nbytes);
      end
      if ((csrc_budget >= BeatBytes) && !csrc_valid) begin
        starved++;
      end
    end
  end

  task automatic rate_phase();
    bit stop_dicts;
    stop_dicts = 1'b0;
    rate_mode      = 1'b1;
    latency_min    = RateLatency;
    latency_max    = RateLatency;
    ar_stall_pct   = 0;
    r_gap_pct      = 0;
    fail_per_mille = 0;
    fork
      begin
        for (int unsigned j = 0; j < RateJobs; j++) begin
          int unsigned dict_len;
          dict_len = (j % 2 == 0) ? CompDictMax : 0;
          send_csrc(dict_len, RateSrcLen, 1'b0);
          // Time each job from its first delivered beat to its last
          if (j == 0) begin
            wait (csrc_valid);
            rate_start = cycle;
            rate_bytes = 0;
            starved    = 0;
            rate_busy  = 1'b1;
          end
        end
        wait (expected[0].size() == 0);
        rate_busy   = 1'b0;
        rate_cycles = cycle - rate_start;
        stop_dicts  = 1'b1;
      end
      begin
        while (!stop_dicts) begin
          send_ddict(DecompDictMax);
        end
      end
    join
    wait_drained("rate");

    // Time the dictionary client alone
    fork
      begin
        wait (ddict_valid);
        dict_start = cycle;
      end
      begin
        for (int unsigned j = 0; j < RateJobs; j++) begin
          send_ddict(DecompDictMax);
        end
      end
    join
    wait (expected[1].size() == 0);
    dict_cycles = cycle - dict_start;
    wait_drained("dictionary rate");
    rate_mode = 1'b0;
  endtask

  initial begin
    repeat (3) @(posedge clk_i);
    #1 rst_ni = 1'b1;
    @(posedge clk_i);

    $display("dma_rd: random jobs, no failed beats");
    random_phase("clean", RandomJobs);

    $display("dma_rd: random jobs with failed beats");
    fail_per_mille = 8;
    random_phase("failing", RandomJobs);
    fail_per_mille = 0;

    $display("dma_rd: %0d jobs of %0d bytes at 8 bytes a cycle, %0d-cycle memory, %s", RateJobs,
             RateSrcLen, RateLatency, "beside 32 KiB dictionaries");
    rate_phase();

    $display("dma_rd: %0d source streams, %0d dictionary streams, %0d failed beats", streams[0],
             streams[1], failed_count);
    $display("dma_rd: %0d dictionaries failed, %0d sources delivered after a failed dictionary",
             dict_failed, src_after_dict_fail);
    $display("dma_rd: dictionary client alone %0d bytes in %0d cycles (%0.2f bytes a cycle)",
             RateJobs * DecompDictMax, dict_cycles,
             real'(RateJobs * DecompDictMax) / real'(dict_cycles));
    $display("dma_rd: dictionary bursts in flight at most %0d, all bursts at most %0d",
             dict_flight_max, total_flight_max);
    $display("dma_rd: dictionary client lost the port to the compressor source in %0d cycles",
             lost_count);
    $display("dma_rd: compressor source %0d bytes in %0d cycles (%0.2f bytes a cycle), %s %0d",
             rate_bytes, rate_cycles, real'(rate_bytes) / real'(rate_cycles), "cycles starved",
             starved);

    if (dict_flight_max != 8) begin
      fail($sformatf("dictionary client reached %0d bursts in flight, not 8", dict_flight_max));
    end
    if ((lost_count == 0) || (dict_failed == 0) || (src_after_dict_fail == 0)) begin
      fail("a case was not reached");
    end
    if (starved != 0) begin
      fail($sformatf("compressor source starved in %0d cycles", starved));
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
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

endmodule
