// AXI4 host memory model

class abz_mem_model;
  typedef struct {
    bit [AxiIdW-1:0] id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned due;
  } rd_burst_t;

  typedef struct {
    bit [AxiIdW-1:0] id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    bit [1:0]        resp;
    int              ctx_owner;
    int              ctx_part;
  } wr_burst_t;

  typedef struct {
    bit [AxiDataW-1:0] data;
    bit [AxiStrbW-1:0] strb;
    bit                last;
  } wr_beat_t;

  typedef struct {
    bit [AxiIdW-1:0] id;
    bit [1:0]        resp;
    longint unsigned due;
    int              ctx_owner;
    int              ctx_part;
  } wr_resp_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int              owner;
    int              client;
    string           what;
    int              part;
  } region_t;

  // Parts of a context buffer, and the client of a guard region
  localparam int PartBuffer = 0;
  localparam int PartState = 1;
  localparam int PartHistory = 2;
  localparam int GuardClient = -1;
  localparam int GuardOwner = -1000;

  // Save of one more job into its context buffer
  typedef struct {
    int              qid;
    longint unsigned addr;
    string           what;
    int unsigned     history_open;
    longint unsigned history_bytes;
    longint unsigned history_low;
    bit              state_open;
    bit              state_done;
    bit              state_failed;
    longint unsigned state_bytes;
    bit              active;
    bit              finished;
  } ctx_save_t;

  typedef struct {
    longint unsigned cycle;
    bit [AxiIdW-1:0] id;
    longint unsigned addr;
    int unsigned     len;
  } rd_request_t;

  typedef struct {
    bit              is_write;
    longint unsigned lo;
    longint unsigned hi;
    bit [1:0]        resp;
    int unsigned     remaining;
    int              id;
  } inject_t;

  virtual abz_axi_if vif;
  virtual abz_tb_ctl_if ctl;
  abz_rng rng;

  // Timing and backpressure
  int unsigned latency = 150;
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned r_valid_pct = 100;
  int unsigned b_valid_pct = 100;
  bit interleave = 1'b1;
  int unsigned max_burst_beats = BurstBeats;
  int unsigned max_reads = MaxRdOutstanding;

  // Contents, one entry per 32-byte line
  bit [AxiDataW-1:0] lines[longint unsigned];

  // Writes the test allows, and lines whose last write time is kept
  region_t regions[$];
  region_t readable[$];
  region_t dict_regions[$];
  int dict_open = -1;
  bit dict_failed[int];
  int unsigned dict_bursts_seen = 0;
  region_t retired[$];
  longint unsigned owner_bytes[int];
  int last_readable;
  region_t watched[$];
  longint unsigned write_cycle[longint unsigned];

  // Context saves by job
  ctx_save_t saves[int];

  // Error injection
  inject_t injects[$];
  int unsigned injected = 0;
  int unsigned inject_beat_at[longint unsigned];

  // Read beats that a test holds back, from hold_lo up to hold_hi
  longint unsigned hold_lo = 0;
  longint unsigned hold_hi = 0;

  // Read requests and failed read beats, by cycle
  bit keep_reads = 0;
  rd_request_t read_requests[$];
  longint unsigned failed_beat_cycle[longint unsigned];
  longint unsigned read_beat_cycle[longint unsigned];

  // Cycles of the error responses taken on the B channel
  longint unsigned failed_resp_cycle[$];

  // Traffic in flight
  rd_burst_t rd_q[1 << AxiIdW][$];
  wr_burst_t aw_q[$];
  wr_beat_t w_early[$];
  wr_resp_t b_q[1 << AxiIdW][$];
  bit r_busy;
  int r_id;
  bit r_locked;
  bit b_busy;
  int b_id;
  int unsigned reads_in_flight = 0;
  int unsigned awake = 0;

  // Statistics
  int unsigned max_reads_seen = 0;
  longint unsigned read_beats = 0;
  longint unsigned write_beats = 0;
  longint unsigned bytes_written = 0;

  function new(virtual abz_axi_if vif, virtual abz_tb_ctl_if ctl, longint unsigned seed);
    this.vif = vif;
    this.ctl = ctl;
    rng = new(seed ^ 64'h6d656d);
  endfunction

  // Set every ready and valid probability at once
  function void set_backpressure(int unsigned pct);
    ar_ready_pct = pct;
    aw_ready_pct = pct;
    w_ready_pct = pct;
    r_valid_pct = pct;
    b_valid_pct = pct;
  endfunction

  function longint unsigned now();
    return ctl.cycle;
  endfunction

  // Byte access for the host driver
  function byte unsigned read_byte(longint unsigned addr);
    longint unsigned key;
    key = addr >> 5;
    if (!lines.exists(key)) return fill_byte(addr);
    return lines[key][(addr&31)*8+:8];
  endfunction

  function void write_byte(longint unsigned addr, byte unsigned value);
    longint unsigned key;
    key = addr >> 5;
    if (!lines.exists(key)) lines[key] = fill_line(key);
    lines[key][(addr&31)*8+:8] = value;
  endfunction

  function void write_bytes(longint unsigned addr, const ref bytes_t data);
    foreach (data[i]) write_byte(addr + i, data[i]);
  endfunction

  function void read_bytes(longint unsigned addr, int unsigned len, ref bytes_t data);
    data = new[len];
    foreach (data[i]) data[i] = read_byte(addr + i);
  endfunction

  function void write_u64(longint unsigned addr, longint unsigned value);
    for (int i = 0; i < 8; i++) write_byte(addr + i, byte'(value >> (8 * i)));
  endfunction

  // Never-written memory reads as a pattern of its address
  function byte unsigned fill_byte(longint unsigned addr);
    return byte'((addr * 8'h9d) ^ (addr >> 8) ^ 8'h5a);
  endfunction

  function bit [AxiDataW-1:0] fill_line(longint unsigned key);
    bit [AxiDataW-1:0] line;
    for (int i = 0; i < 32; i++) line[i*8+:8] = fill_byte(key * 32 + i);
    return line;
  endfunction

  // Allowed write regions
  // Bytes that one write client may write
  function void allow(longint unsigned lo, longint unsigned len, int owner, string what, int client);
    region_t region;
    if (len == 0) return;
    region.lo = lo;
    region.hi = lo + len;
    region.owner = owner;
    region.client = client;
    region.what = what;
    region.part = PartBuffer;
    regions.push_back(region);
  endfunction

  // The context buffer of a more job, a second destination: the state block for the record
  // client and the history area for the context client of the job's direction
  function void allow_ctx(int owner, int qid, longint unsigned addr, opcode_e opcode, string what);
    region_t   region;
    ctx_save_t save;
    region.owner = owner;
    region.what = {what, " state block"};
    region.lo = addr;
    region.hi = addr + CtxStateBytes;
    region.client = WrIdRecord;
    region.part = PartState;
    regions.push_back(region);
    region.what = {what, " history area"};
    region.lo = addr + CtxStateBytes;
    region.hi = addr + CtxBytes;
    region.client = (opcode == OpDecompress) ? WrIdDecompCtx : WrIdCompCtx;
    region.part = PartHistory;
    regions.push_back(region);
    save.qid = qid;
    save.addr = addr;
    save.what = what;
    save.history_open = 0;
    save.history_bytes = 0;
    save.history_low = addr + CtxBytes;
    save.state_open = 0;
    save.state_done = 0;
    save.state_failed = 0;
    save.state_bytes = 0;
    save.active = 0;
    save.finished = 0;
    saves[owner] = save;
  endfunction

  // Memory that no client may write, named in the failure
  function void guard(longint unsigned lo, longint unsigned len, string what);
    region_t region;
    if (len == 0) return;
    region.lo = lo;
    region.hi = lo + len;
    region.owner = GuardOwner;
    region.client = GuardClient;
    region.what = what;
    region.part = PartBuffer;
    regions.push_back(region);
  endfunction

  function longint unsigned ctx_history_bytes(int owner);
    return saves.exists(owner) ? saves[owner].history_bytes : 0;
  endfunction

  function longint unsigned ctx_state_bytes(int owner);
    return saves.exists(owner) ? saves[owner].state_bytes : 0;
  endfunction

  // Lowest history address written, the end of the buffer when none was
  function longint unsigned ctx_history_low(int owner);
    return saves.exists(owner) ? saves[owner].history_low : 0;
  endfunction

  // Buffers the engine may read; kept to the end because walks may read ahead
  function void allow_read(longint unsigned lo, longint unsigned len);
    region_t region;
    if (len == 0) return;
    region.lo = lo;
    region.hi = lo + len;
    readable.push_back(region);
  endfunction

  // Dictionary buffers, each readable only by the read IDs in its mask
  function void allow_dict_read(longint unsigned lo, longint unsigned len, int id_mask, string what);
    region_t region;
    if (len == 0) return;
    allow_read(lo, len);
    region.lo = lo;
    region.hi = lo + len;
    region.client = id_mask;
    region.what = what;
    dict_regions.push_back(region);
  endfunction

  // Report a burst that reads a dictionary beat under an ID that no job of that buffer expects
  function void check_dict_id(bit [AxiIdW-1:0] id, longint unsigned lo, longint unsigned hi);
    int mask;
    bit hit;
    string what;
    mask = 0;
    hit = 0;
    foreach (dict_regions[i]) begin
      if (lo < dict_regions[i].hi && hi > dict_regions[i].lo) begin
        mask |= dict_regions[i].client;
        what = dict_regions[i].what;
        hit = 1;
      end
    end
    if (hit && !mask[id]) begin
      rule_error($sformatf("AR ID %0d reads 0x%0h..0x%0h of %s, expected ID mask 0x%02h", id, lo, hi - 1,
                           what, mask));
    end
  endfunction

  // Dictionary client rules: at most 8 bursts in flight, and one dictionary at a time, read to
  // its end unless one of its beats failed
  function void check_dict_client(longint unsigned lo, longint unsigned hi);
    int region;
    region = -1;
    if (rd_q[RdIdDecDict].size() > 8) begin
      rule_error($sformatf("%0d dictionary client bursts in flight, at most 8 allowed", rd_q[RdIdDecDict].size()));
    end
    if (rd_q[RdIdDecDict].size() > dict_bursts_seen) dict_bursts_seen = rd_q[RdIdDecDict].size();
    foreach (dict_regions[i]) begin
      if (lo < dict_regions[i].hi && hi > dict_regions[i].lo) begin
        region = i;
        break;
      end
    end
    if (region < 0) return;
    if (dict_open >= 0 && dict_open != region &&
        (dict_regions[dict_open].lo != dict_regions[region].lo || dict_regions[dict_open].hi != dict_regions[region].hi)) begin
      rule_error($sformatf("dictionary client reads %s before the end of %s", dict_regions[region].what,
                           dict_regions[dict_open].what));
    end
    dict_open = hi >= dict_regions[region].hi || dict_failed.exists(region) ? -1 : region;
  endfunction

  // A read burst of an ID in flight that touches lo..hi-1
  function bit reading(int id, longint unsigned lo, longint unsigned hi);
    foreach (rd_q[id][i]) begin
      longint unsigned first;
      first = rd_q[id][i].addr & ~64'h1f;
      if (first < hi && first + (rd_q[id][i].len + 1) * 32 > lo) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit beat_readable(longint unsigned beat_addr);
    if (last_readable < readable.size() && beat_addr < readable[last_readable].hi &&
        beat_addr + 32 > readable[last_readable].lo) begin
      return 1'b1;
    end
    foreach (readable[i]) begin
      if (beat_addr < readable[i].hi && beat_addr + 32 > readable[i].lo) begin
        last_readable = i;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void revoke(int owner);
    for (int i = regions.size() - 1; i >= 0; i--) begin
      if (regions[i].owner == owner) begin
        regions[i].what = $sformatf("%s, released at cycle %0d", regions[i].what, now());
        retired.push_back(regions[i]);
        regions.delete(i);
      end
    end
  endfunction

  function string guard_name(longint unsigned addr);
    foreach (regions[i]) begin
      if (regions[i].client == GuardClient && addr >= regions[i].lo && addr < regions[i].hi) return regions[i].what;
    end
    return "";
  endfunction

  // Name the buffer that used to hold an address, for a failure report
  function string former_owner(longint unsigned addr);
    foreach (retired[i]) begin
      if (addr >= retired[i].lo && addr < retired[i].hi) return {" (", retired[i].what, ")"};
    end
    return "";
  endfunction

  function void watch(longint unsigned lo, longint unsigned len);
    region_t region;
    region.lo = lo;
    region.hi = lo + len;
    watched.push_back(region);
  endfunction

  // 0 outside every region, 1 inside one of this client, 2 inside another client's only, 3 in
  // a guard region. Bytes that land in a buffer are counted for its owner, and bytes in a
  // context buffer for the owner's save.
  function int allowed_for(longint unsigned addr, int client);
    int verdict;
    verdict = 0;
    foreach (regions[i]) begin
      if (addr >= regions[i].lo && addr < regions[i].hi) begin
        if (regions[i].client == GuardClient) return 3;
        if (regions[i].client == client && regions[i].part == PartBuffer) begin
          count_byte(regions[i], addr);
          return 1;
        end
        verdict = 2;
      end
    end
    return verdict;
  endfunction

  // Check and count a byte of a context burst against the save it was given at its AW
  function int allowed_ctx(longint unsigned addr, int owner, int part);
    longint unsigned lo;
    lo = saves[owner].addr + ((part == PartHistory) ? CtxStateBytes : 0);
    if (addr < lo || addr >= saves[owner].addr + ((part == PartHistory) ? CtxBytes : CtxStateBytes)) return 0;
    if (part == PartState) begin
      saves[owner].state_bytes++;
    end else begin
      saves[owner].history_bytes++;
      if (addr < saves[owner].history_low) saves[owner].history_low = addr;
    end
    return 1;
  endfunction

  function void count_byte(region_t region, longint unsigned addr);
    if (owner_bytes.exists(region.owner)) begin
      owner_bytes[region.owner]++;
    end else begin
      owner_bytes[region.owner] = 1;
    end
  endfunction

  // Context part and owner of a write burst, PartBuffer when it is not a save. Two jobs can
  // name one buffer while both are allowed, because software uses two buffers in turn, so the
  // burst belongs to the oldest save that has not yet seen its job's record. The engine runs a
  // stream job alone in its queue, so that is the job in flight.
  function void ctx_target(bit [AxiIdW-1:0] id, longint unsigned addr, output int owner,
                           output int part);
    bit late;
    owner = 0;
    part  = PartBuffer;
    late  = 0;
    foreach (regions[i]) begin
      if (regions[i].part != PartBuffer && regions[i].client == id && addr >= regions[i].lo &&
          addr < regions[i].hi) begin
        if (saves[regions[i].owner].finished) begin
          late = 1;
          continue;
        end
        owner = regions[i].owner;
        part  = regions[i].part;
        saves[owner].active = 1;
        return;
      end
    end
    if (late) abz_fatal($sformatf("context write ID %0d at 0x%0h after the record of its job (cycle %0d)", id, addr, now()));
  endfunction

  // Order of a save: every history burst answered before the state block, and the state block
  // answered before the next record of the queue
  function void check_save_order(bit [AxiIdW-1:0] id, longint unsigned addr, int owner, int part);
    if (part == PartHistory) begin
      if (saves[owner].state_open || saves[owner].state_done) begin
        rule_error($sformatf("history write at 0x%0h after the state block of %s", addr,
                             saves[owner].what));
      end
      saves[owner].history_open++;
    end else if (part == PartState) begin
      if (saves[owner].history_open != 0) begin
        rule_error($sformatf("state block of %s written while %0d history bursts await their response",
                             saves[owner].what, saves[owner].history_open));
      end
      saves[owner].state_open = 1;
    end else if (id == WrIdRecord) begin
      foreach (saves[o]) begin
        if (!saves[o].active || saves[o].finished || !addr_in_cq(addr, saves[o].qid)) continue;
        if (saves[o].state_open) begin
          rule_error($sformatf("record written at 0x%0h before the response to the state block of %s",
                               addr, saves[o].what));
        end
        saves[o].finished = 1;
      end
    end
  endfunction

  function bit addr_in_cq(longint unsigned addr, int qid);
    foreach (regions[i]) begin
      if (regions[i].owner == -1 - qid && addr >= regions[i].lo && addr < regions[i].hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Close the save bookkeeping of a burst once its response is taken
  function void save_response(int owner, int part, bit [1:0] resp);
    if (part == PartHistory && saves[owner].history_open != 0) saves[owner].history_open--;
    if (part == PartState) begin
      saves[owner].state_open = 0;
      saves[owner].state_done = 1;
      if (resp != RespOkay) saves[owner].state_failed = 1;
    end
  endfunction

  // Whether the state block write of a save drew an error response
  function bit ctx_state_failed(int owner);
    return saves.exists(owner) && saves[owner].state_failed;
  endfunction

  function longint unsigned bytes_of(int owner);
    return owner_bytes.exists(owner) ? owner_bytes[owner] : 0;
  endfunction

  function bit is_watched(longint unsigned addr);
    foreach (watched[i]) begin
      if (addr >= watched[i].lo && addr < watched[i].hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Error injection on the first beat or response touching lo..lo+len-1, under any AXI ID or
  // only under the one given
  function void inject(bit is_write, longint unsigned lo, longint unsigned len, axi_resp_e resp,
                       int unsigned count = 1, int id = -1);
    inject_t entry;
    entry.is_write = is_write;
    entry.lo = lo;
    entry.hi = lo + len;
    entry.resp = resp;
    entry.remaining = count;
    entry.id = id;
    injects.push_back(entry);
  endfunction

  function bit [1:0] take_inject(bit is_write, longint unsigned lo, longint unsigned hi, int id = -1);
    foreach (injects[i]) begin
      if (injects[i].is_write == is_write && injects[i].remaining > 0 && lo < injects[i].hi &&
          hi > injects[i].lo && (injects[i].id < 0 || injects[i].id == id)) begin
        injects[i].remaining--;
        injected++;
        abz_info($sformatf("mem: %s injected on %s 0x%0h..0x%0h",
                           axi_resp_e'(injects[i].resp), abz_pick(is_write, "write", "read"), lo, hi - 1));
        return injects[i].resp;
      end
    end
    return RespOkay;
  endfunction

  // Whether kept read requests of an ID cover every 32-byte line of lo..hi-1
  function bit lines_read(int id, longint unsigned lo, longint unsigned hi);
    bit seen[longint unsigned];
    foreach (read_requests[i]) begin
      if (read_requests[i].id != id) continue;
      for (int unsigned b = 0; b <= read_requests[i].len; b++) seen[(read_requests[i].addr >> 5) + b] = 1;
    end
    for (longint unsigned line = lo >> 5; line <= (hi - 1) >> 5; line++) if (!seen.exists(line)) return 1'b0;
    return 1'b1;
  endfunction

  // Kept read requests touching lo..hi-1 and taken after a cycle
  function int unsigned reads_after(longint unsigned lo, longint unsigned hi, longint unsigned after);
    int unsigned count;
    count = 0;
    foreach (read_requests[i]) begin
      longint unsigned first;
      longint unsigned last;
      first = read_requests[i].addr & ~64'h1f;
      last = first + (read_requests[i].len + 1) * 32;
      if (read_requests[i].cycle > after && first < hi && last > lo) count++;
    end
    return count;
  endfunction

  function void rule_error(string msg);
    abz_error($sformatf("AXI rule: %s (cycle %0d)", msg, now()));
  endfunction

  // Drop all traffic, as the interconnect does in reset
  function void reset();
    foreach (rd_q[i]) rd_q[i].delete();
    foreach (b_q[i]) b_q[i].delete();
    aw_q.delete();
    w_early.delete();
    r_busy = 0;
    r_locked = 0;
    b_busy = 0;
    reads_in_flight = 0;
    dict_open = -1;
    foreach (saves[o]) begin
      saves[o].history_open = 0;
      saves[o].state_open = 0;
    end
    vif.rvalid = 0;
    vif.bvalid = 0;
    vif.arready = 0;
    vif.awready = 0;
    vif.wready = 0;
  endfunction

  function bit idle();
    if (aw_q.size() != 0 || w_early.size() != 0 || r_busy || b_busy) return 1'b0;
    foreach (rd_q[i]) if (rd_q[i].size() != 0) return 1'b0;
    foreach (b_q[i]) if (b_q[i].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Check the burst rules shared by both directions
  function void check_burst(string dir, bit [AxiIdW-1:0] id, longint unsigned addr,
                            int unsigned len, bit [2:0] size, bit [1:0] burst);
    longint unsigned last_byte;
    if (size != 3'd5) rule_error($sformatf("%s size %0d, expected 5 (32 bytes)", dir, size));
    if (burst != 2'b01) rule_error($sformatf("%s burst type %0d, expected INCR", dir, burst));
    if (len + 1 > max_burst_beats) begin
      rule_error($sformatf("%s of %0d beats at 0x%0h, at most %0d allowed", dir, len + 1, addr,
                           max_burst_beats));
    end
    if (addr[4:0] != 0) rule_error($sformatf("%s address 0x%0h is not 32-byte aligned", dir, addr));
    if (((addr & 64'h7f) >> 5) + len + 1 > BurstBeats) begin
      rule_error($sformatf("%s at 0x%0h of %0d beats leaves its 128-byte block", dir, addr, len + 1));
    end
    last_byte = (addr & ~64'h1f) + (len + 1) * 32 - 1;
    if ((last_byte >> 12) != (addr >> 12)) begin
      rule_error($sformatf("%s at 0x%0h of %0d beats crosses a 4 KiB boundary", dir, addr, len + 1));
    end
  endfunction

  // Read address
  function void take_ar();
    rd_burst_t burst;
    rd_id_e id;
    burst.id = vif.arid;
    burst.addr = vif.araddr;
    burst.len = vif.arlen;
    burst.beat = 0;
    burst.due = now() + latency;
    id = rd_id_e'(vif.arid);
    if (id.name() == "") rule_error($sformatf("AR ID %0d is not a read client ID", vif.arid));
    check_burst("AR", vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst);
    check_dict_id(burst.id, burst.addr & ~64'h1f, (burst.addr & ~64'h1f) + (burst.len + 1) * 32);
    for (int unsigned b = 0; b <= burst.len; b++) begin
      if (!beat_readable((burst.addr & ~64'h1f) + 32 * b)) begin
        rule_error($sformatf("AR ID %0d reads beat 0x%0h, which holds no byte of any buffer", burst.id,
                             (burst.addr & ~64'h1f) + 32 * b));
      end
    end
    if (keep_reads) begin
      rd_request_t request;
      request.cycle = now();
      request.id = burst.id;
      request.addr = burst.addr;
      request.len = burst.len;
      read_requests.push_back(request);
    end
    rd_q[burst.id].push_back(burst);
    if (burst.id == RdIdDecDict) check_dict_client(burst.addr & ~64'h1f, (burst.addr & ~64'h1f) + (burst.len + 1) * 32);
    reads_in_flight++;
    if (reads_in_flight > max_reads_seen) max_reads_seen = reads_in_flight;
    if (reads_in_flight > max_reads) begin
      rule_error($sformatf("%0d reads in flight, at most %0d allowed", reads_in_flight, max_reads));
    end
  endfunction

  // Write address
  function void take_aw();
    wr_burst_t burst;
    wr_id_e id;
    burst.id = vif.awid;
    burst.addr = vif.awaddr;
    burst.len = vif.awlen;
    burst.beat = 0;
    burst.resp = RespOkay;
    id = wr_id_e'(vif.awid);
    if (id.name() == "") rule_error($sformatf("AW ID %0d is not a write client ID", vif.awid));
    check_burst("AW", vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst);
    ctx_target(burst.id, burst.addr & ~64'h1f, burst.ctx_owner, burst.ctx_part);
    check_save_order(burst.id, burst.addr & ~64'h1f, burst.ctx_owner, burst.ctx_part);
    aw_q.push_back(burst);
    while (w_early.size() != 0 && aw_q.size() != 0) begin
      apply_w(w_early.pop_front());
    end
  endfunction

  // Write data beat, once its address is known
  function void apply_w(wr_beat_t beat);
    longint unsigned base;
    longint unsigned key;
    longint unsigned lo;
    longint unsigned hi;
    bit any;
    bit [1:0] resp;
    base = (aw_q[0].addr & ~64'h1f) + aw_q[0].beat * 32;
    key = base >> 5;
    if (beat.last != (aw_q[0].beat == aw_q[0].len)) begin
      rule_error($sformatf("WLAST %0d on beat %0d of a %0d-beat burst at 0x%0h", beat.last,
                           aw_q[0].beat, aw_q[0].len + 1, aw_q[0].addr));
    end

    // Store strobed bytes, each inside an allowed region
    any = 0;
    lo = 0;
    hi = 0;
    for (int i = 0; i < 32; i++) begin
      if (beat.strb[i]) begin
        case ((aw_q[0].ctx_part != PartBuffer) ? allowed_ctx(base + i, aw_q[0].ctx_owner, aw_q[0].ctx_part)
                                               : allowed_for(base + i, aw_q[0].id))
          0: abz_fatal($sformatf("write outside every allowed buffer at 0x%0h (ID %0d, cycle %0d)%s",
                                 base + i, aw_q[0].id, now(), former_owner(base + i)));
          2: abz_fatal($sformatf("write ID %0d at 0x%0h lands in a buffer of another client (cycle %0d)",
                                 aw_q[0].id, base + i, now()));
          3: abz_fatal($sformatf("write ID %0d at 0x%0h lands in guard memory %s (cycle %0d)",
                                 aw_q[0].id, base + i, guard_name(base + i), now()));
          default: ;
        endcase
        if (!any) lo = base + i;
        hi = base + i + 1;
        any = 1;
      end
    end
    if (any) begin
      // A beat that draws an injected error is not stored
      resp = take_inject(1'b1, lo, hi);
      if (resp != RespOkay && aw_q[0].resp == RespOkay) aw_q[0].resp = resp;
      if (resp == RespOkay) begin
        if (!lines.exists(key)) lines[key] = fill_line(key);
        for (int i = 0; i < 32; i++) begin
          if (beat.strb[i]) lines[key][i*8+:8] = beat.data[i*8+:8];
        end
        bytes_written += $countones(beat.strb);
        if (is_watched(base)) write_cycle[key] = now();
      end
    end
    write_beats++;

    // Close the burst on its last beat
    if (aw_q[0].beat == aw_q[0].len || beat.last) begin
      wr_resp_t response;
      response.id = aw_q[0].id;
      response.resp = aw_q[0].resp;
      response.due = now() + latency;
      response.ctx_owner = aw_q[0].ctx_owner;
      response.ctx_part = aw_q[0].ctx_part;
      b_q[response.id].push_back(response);
      void'(aw_q.pop_front());
    end else begin
      aw_q[0].beat++;
    end
  endfunction

  function void take_w();
    wr_beat_t beat;
    beat.data = vif.wdata;
    beat.strb = vif.wstrb;
    beat.last = vif.wlast;
    if (aw_q.size() != 0) begin
      apply_w(beat);
    end else begin
      rule_error("W beat before its AW handshake");
      w_early.push_back(beat);
    end
  endfunction

  // Read data beat taken
  function void take_r();
    if (!r_busy) begin
      rule_error("R handshake without a beat on offer");
      return;
    end
    read_beats++;

    // Note when a failed beat is transferred
    if (vif.rresp != RespOkay) begin
      failed_beat_cycle[(rd_q[r_id][0].addr & ~64'h1f) + rd_q[r_id][0].beat * 32] = now();
      if (r_id == RdIdDecDict) begin
        longint unsigned beat_addr;
        beat_addr = (rd_q[r_id][0].addr & ~64'h1f) + rd_q[r_id][0].beat * 32;
        foreach (dict_regions[i]) begin
          if (beat_addr < dict_regions[i].hi && beat_addr + 32 > dict_regions[i].lo) dict_failed[i] = 1;
        end
        dict_open = -1;
      end
    end
    if (keep_reads) read_beat_cycle[(rd_q[r_id][0].addr & ~64'h1f) + rd_q[r_id][0].beat * 32] = now();

    rd_q[r_id][0].beat++;
    r_locked = 1;
    if (rd_q[r_id][0].beat > rd_q[r_id][0].len) begin
      void'(rd_q[r_id].pop_front());
      reads_in_flight--;
      r_locked = 0;
    end
    r_busy = 0;
  endfunction

  function void take_b();
    if (!b_busy) begin
      rule_error("B handshake without a response on offer");
      return;
    end
    if (vif.bresp != RespOkay) failed_resp_cycle.push_back(now());
    if (b_q[b_id][0].ctx_part != PartBuffer) save_response(b_q[b_id][0].ctx_owner, b_q[b_id][0].ctx_part, b_q[b_id][0].resp);
    void'(b_q[b_id].pop_front());
    b_busy = 0;
  endfunction

  function bit beat_held(rd_burst_t burst);
    longint unsigned beat_addr;
    beat_addr = (burst.addr & ~64'h1f) + burst.beat * 32;
    return beat_addr < hold_hi && beat_addr + 32 > hold_lo;
  endfunction

  // Tell whether the engine waits for a beat that is held back
  function bit hold_reached();
    foreach (rd_q[i]) begin
      if (rd_q[i].size() != 0 && rd_q[i][0].due <= now() && beat_held(rd_q[i][0])) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Choose the next R beat
  function void offer_r();
    int candidates[$];
    longint unsigned beat_addr;
    rd_burst_t burst;
    if (r_busy) return;
    vif.rvalid = 0;
    if (!rng.chance(r_valid_pct)) return;
    if (r_locked && !interleave) begin
      if (beat_held(rd_q[r_id][0])) return;
      candidates.push_back(r_id);
    end else begin
      foreach (rd_q[i]) begin
        if (rd_q[i].size() != 0 && rd_q[i][0].due <= now() && !beat_held(rd_q[i][0])) candidates.push_back(i);
      end
      if (candidates.size() == 0) return;
      r_id = candidates[rng.range(0, candidates.size() - 1)];
    end
    burst = rd_q[r_id][0];
    beat_addr = (burst.addr & ~64'h1f) + burst.beat * 32;
    r_busy = 1;
    vif.rvalid = 1;
    vif.rid = burst.id;
    vif.rdata = lines.exists(beat_addr >> 5) ? lines[beat_addr>>5] : fill_line(beat_addr >> 5);
    vif.rresp = take_inject(1'b0, beat_addr, beat_addr + 32, burst.id);
    vif.rlast = burst.beat == burst.len;

    // Keep the place of an injected read error inside its burst
    if (vif.rresp != RespOkay) begin
      inject_beat_at[beat_addr] = burst.beat;
      abz_info($sformatf("mem: the error is on beat %0d of a %0d-beat burst", burst.beat, burst.len + 1));
    end
  endfunction

  // Choose the next B response
  function void offer_b();
    int candidates[$];
    if (b_busy) return;
    vif.bvalid = 0;
    if (!rng.chance(b_valid_pct)) return;
    foreach (b_q[i]) begin
      if (b_q[i].size() != 0 && b_q[i][0].due <= now()) candidates.push_back(i);
    end
    if (candidates.size() == 0) return;
    b_id = candidates[rng.range(0, candidates.size() - 1)];
    b_busy = 1;
    vif.bvalid = 1;
    vif.bid = b_q[b_id][0].id;
    vif.bresp = b_q[b_id][0].resp;
  endfunction

  // Ready rules of the manager, checked once the engine has been out of reset a while
  function void check_readies();
    if (awake < 8) return;
    if (vif.rvalid && !vif.rready) rule_error("RREADY low while an R beat is on offer");
    if (vif.bvalid && !vif.bready) rule_error("BREADY low while a B response is on offer");
  endfunction

  task run();
    reset();
    vif.rid = 0;
    vif.rdata = 0;
    vif.rresp = 0;
    vif.rlast = 0;
    vif.bid = 0;
    vif.bresp = 0;
    forever begin
      @(posedge vif.clk_i);
      awake = vif.rst_ni ? awake + 1 : 0;
      if (vif.rst_ni) begin
        check_readies();
        if (vif.awvalid && vif.awready) take_aw();
        if (vif.wvalid && vif.wready) take_w();
        if (vif.arvalid && vif.arready) take_ar();
        if (vif.rvalid && vif.rready) take_r();
        if (vif.bvalid && vif.bready) take_b();
      end
      @(negedge vif.clk_i);
      vif.arready = rng.chance(ar_ready_pct);
      vif.awready = rng.chance(aw_ready_pct);
      vif.wready = rng.chance(w_ready_pct);
      offer_r();
      offer_b();
    end
  endtask
endclass
