// Host driver: rings, descriptors, doorbells and record collection

class abz_queue;
  int unsigned     qid;
  bit              enabled;
  longint unsigned sq_base;
  longint unsigned cq_base;
  int unsigned     sq_log2;
  int unsigned     cq_log2;
  int unsigned     sq_size;
  int unsigned     cq_size;
  int unsigned     sq_tail;
  int unsigned     sq_rung;
  int unsigned     cq_head;
  int unsigned     cq_rung;
  bit              cq_phase;
  bit              use_irq;
  int unsigned     records;
  abz_job          pending[$];
endclass

class abz_host;
  abz_mem_model         mem;
  abz_axil_agent        axil;
  abz_scoreboard        sb;
  virtual abz_tb_ctl_if ctl;
  abz_rng               rng;
  abz_queue             queues[NumQueues];

  longint unsigned next_addr = 64'h0000_0012_3400_0000;
  int unsigned next_uid = 1;
  int unsigned poll_interval = 4;
  int unsigned stall_limit = 400000;
  bit running;
  bit hold_cq[NumQueues];
  int unsigned active_collectors;
  longint unsigned last_progress;
  longint unsigned first_doorbell;
  longint unsigned last_record;

  function new(abz_mem_model mem, abz_axil_agent axil, abz_scoreboard sb,
               virtual abz_tb_ctl_if ctl, longint unsigned seed);
    this.mem = mem;
    this.axil = axil;
    this.sb = sb;
    this.ctl = ctl;
    rng = new(seed ^ 64'h686f7374);
    foreach (queues[q]) begin
      queues[q] = new();
      queues[q].qid = q;
    end
  endfunction

  // Host memory allocation with a gap after each buffer
  function longint unsigned alloc(longint unsigned len, int unsigned align = 64,
                                  int unsigned offset = 0);
    longint unsigned addr;
    addr = (next_addr + align - 1) / align * align + offset;
    next_addr = addr + len + 64 + rng.range(0, 3) * 256;
    return addr;
  endfunction

  function abz_buf plain_buf(longint unsigned len, int unsigned offset = 0);
    abz_buf buffer;
    abz_buf::piece_t piece;
    buffer = new();
    buffer.sg = 0;
    buffer.len = len;
    buffer.addr = alloc(len, 4096, offset);
    piece.addr = buffer.addr;
    piece.len = len;
    buffer.pieces.push_back(piece);
    return buffer;
  endfunction

  // SG buffer of about the given number of entries, every piece at a random byte offset
  function abz_buf sg_buf(longint unsigned len, int unsigned entries, bit zero_entries = 1,
                          int unsigned tail_entries = 0);
    abz_buf buffer;
    longint unsigned left;
    bytes_t list;
    buffer = new();
    buffer.sg = 1;
    buffer.len = len;
    left = len;
    if (entries == 0) entries = 1;
    for (int i = 0; i < entries; i++) begin
      abz_buf::piece_t piece;
      if (i == entries - 1) piece.len = left;
      else if (zero_entries && rng.chance(8)) piece.len = 0;
      else piece.len = rng.range(0, 2 * left / (entries - i));
      if (piece.len > left) piece.len = left;
      piece.addr = alloc(piece.len, 64, rng.range(0, 63));
      left -= piece.len;
      buffer.pieces.push_back(piece);
    end

    // Entries past the length are never used
    for (int i = 0; i < tail_entries; i++) begin
      abz_buf::piece_t piece;
      piece.len = rng.range(1, 200);
      piece.addr = alloc(piece.len, 64, rng.range(0, 63));
      buffer.pieces.push_back(piece);
    end
    buffer.sg_count = buffer.pieces.size();
    buffer.addr = alloc(16 * buffer.sg_count, 64, rng.range(0, 63));
    list = new[16 * buffer.sg_count];
    foreach (buffer.pieces[i]) begin
      sg_entry_t entry;
      entry.addr = buffer.pieces[i].addr;
      entry.len = buffer.pieces[i].len;
      entry.reserved = rng.range(0, 1) ? 32'h0 : rng.next();
      for (int b = 0; b < 16; b++) list[16*i+b] = entry[b*8+:8];
    end
    mem.write_bytes(buffer.addr, list);
    return buffer;
  endfunction

  // Context buffer with 256 bytes of unallowed memory on each side, filled with noise so that
  // an unsaved buffer never passes the state block check
  function abz_ctx_buf ctx_buf(opcode_e direction, string name);
    abz_ctx_buf buffer;
    buffer = ctx_buf_at(alloc(CtxBytes + 512, 64) + 256, direction, name);
    mem.guard(buffer.addr - 256, 256, {"the guard ahead of ", buffer.describe()});
    mem.guard(buffer.addr + CtxBytes, 256, {"the guard behind ", buffer.describe()});
    return buffer;
  endfunction

  // Context buffer at a given address, which the test keeps clear of other buffers
  function abz_ctx_buf ctx_buf_at(longint unsigned addr, opcode_e direction, string name);
    abz_ctx_buf buffer;
    bytes_t noise;
    buffer = new();
    buffer.direction = direction;
    buffer.name = name;
    buffer.addr = addr;
    noise = new[CtxBytes];
    foreach (noise[i]) noise[i] = rng.byte_val();
    mem.write_bytes(buffer.addr, noise);
    return buffer;
  endfunction

  // Queue bring-up
  task setup_queue(int unsigned q, int unsigned sq_log2 = 6, int unsigned cq_log2 = 6,
                   int unsigned weight = 1, bit use_irq = 0, int unsigned coal_count = 1,
                   int unsigned coal_time = 0);
    abz_queue ring;
    bytes_t zeros;
    ring = queues[q];
    ring.sq_log2 = sq_log2;
    ring.cq_log2 = cq_log2;
    ring.sq_size = 1 << sq_log2;
    ring.cq_size = 1 << cq_log2;
    ring.sq_base = alloc(64 * ring.sq_size, 64);
    ring.cq_base = alloc(32 * ring.cq_size, 32);
    ring.sq_tail = 0;
    ring.sq_rung = 0;
    ring.cq_head = 0;
    ring.cq_rung = 0;
    ring.cq_phase = 1;
    ring.records = 0;
    ring.use_irq = use_irq;
    ring.pending.delete();

    // Zero the CQ and let the engine write it
    zeros = new[32 * ring.cq_size];
    mem.write_bytes(ring.cq_base, zeros);
    mem.revoke(-1 - q);
    mem.allow(ring.cq_base, 32 * ring.cq_size, -1 - q, $sformatf("CQ %0d", q), WrIdRecord);
    mem.watch(ring.cq_base, 32 * ring.cq_size);
    mem.allow_read(ring.sq_base, 64 * ring.sq_size);

    axil.write(qreg(q, QSqBaseLo), ring.sq_base[31:0]);
    axil.write(qreg(q, QSqBaseHi), ring.sq_base[63:32]);
    axil.write(qreg(q, QCqBaseLo), ring.cq_base[31:0]);
    axil.write(qreg(q, QCqBaseHi), ring.cq_base[63:32]);
    axil.write(qreg(q, QSqSize), sq_log2);
    axil.write(qreg(q, QCqSize), cq_log2);
    axil.write(qreg(q, QWeight), weight);
    axil.write(qreg(q, QCoalCount), coal_count);
    axil.write(qreg(q, QCoalTime), coal_time);
    axil.write(qreg(q, QIntMask), use_irq ? 32'h0 : 32'h3);
    axil.write(qreg(q, QCtrl), 1);
    ring.enabled = 1;
    abz_info($sformatf("host: ring %0d up, SQ %0d at 0x%0h, CQ %0d at 0x%0h, weight %0d, %s", q,
                       ring.sq_size, ring.sq_base, ring.cq_size, ring.cq_base, weight,
                       abz_pick(use_irq, "interrupts", "polling")));
  endtask

  task enable_engine(bit on = 1);
    axil.write(RegCtrl, on);
  endtask

  // Descriptor from a job's buffers, unless the test wrote its own
  function void build_desc(abz_job job);
    if (job.raw_desc) return;
    job.desc = '0;
    job.desc.opcode = job.opcode;
    job.desc.flags.src_sg = job.src_buf != null && job.src_buf.sg;
    job.desc.flags.dst_sg = job.dst_buf != null && job.dst_buf.sg;
    job.desc.flags.verify = job.verify;
    job.desc.framing = job.framing;
    job.desc.effort = effort_t'(job.effort);
    job.desc.job_id = job.job_id;
    if (job.src_buf != null) begin
      job.desc.src_addr = job.src_buf.addr;
      job.desc.src_len = job.src_buf.len;
      job.desc.src_sg_count = job.src_buf.sg ? job.src_buf.sg_count : 0;
    end
    if (job.dst_buf != null) begin
      job.desc.dst_addr = job.dst_buf.addr;
      job.desc.dst_len = job.dst_buf.len;
      job.desc.dst_sg_count = job.dst_buf.sg ? job.dst_buf.sg_count : 0;
    end
    if (job.dict_buf != null) begin
      job.desc.flags.dict = 1'b1;
      job.desc.load_addr = job.dict_buf.addr;
      job.desc.dict_len = job.dict_buf.len;
    end
    job.desc.flags.cont = job.cont;
    job.desc.flags.more = job.more;
    if (job.cont) begin
      job.desc.load_addr = job.ctx_in.addr;
      job.desc.stream_seq = job.stream_seq;
    end
    if (job.more) job.desc.ctx_out_addr = job.ctx_out.addr;
  endfunction

  // Dictionary read IDs: the compressor source client, and the decompressor's dictionary
  // client for a decompress job or the inflate pass of a verify job
  function int dict_id_mask(abz_job job);
    if (job.expect_kind == abz_job::ExpectErr &&
        (job.expect_err == ErrDescField || job.expect_err == ErrDescOpcode)) return 0;
    if (job.opcode == OpDecompress) return 1 << RdIdDecDict;
    if (job.verify) return (1 << RdIdCompSrc) | (1 << RdIdDecDict);
    return 1 << RdIdCompSrc;
  endfunction

  // Place a job's source in memory and its descriptor in the next SQ slot
  task submit(abz_job job, bit doorbell = 1);
    abz_queue ring;
    bytes_t bytes;
    ring = queues[job.qid];
    if (job.uid == 0) job.uid = next_uid++;
    if (job.job_id == 0) job.job_id = 32'h5000_0000 + job.uid;
    while (ring.pending.size() >= ring.sq_size - 1) @(negedge ctl.clk_i);
    if (job.src_buf != null) begin
      job.src_buf.put(mem, job.src);
      job.src_buf.allow_read(mem);
    end
    if (job.dict_buf != null) begin
      job.dict_buf.put(mem, job.dict);
      mem.allow_dict_read(job.dict_buf.addr, job.dict_buf.len, dict_id_mask(job),
                          $sformatf("the dictionary of job %0d", job.uid));
    end
    if (job.dst_buf != null && job.dst_buf.sg) mem.allow_read(job.dst_buf.addr, 16 * job.dst_buf.sg_count);
    if (job.dst_buf != null) begin
      job.dst_buf.allow(mem, job.uid, $sformatf("job %0d", job.uid),
                        job.opcode == OpDecompress ? WrIdDecompOut : WrIdCompOut);
    end
    build_desc(job);
    if (job.raw_desc) job.desc.job_id = job.job_id;
    bytes = new[SqeBytes];
    foreach (bytes[i]) bytes[i] = job.desc[i*8+:8];
    job.sq_slot = ring.sq_tail;
    job.sq_next = (ring.sq_tail + 1) % ring.sq_size;
    mem.write_bytes(ring.sq_base + 64 * ring.sq_tail, bytes);
    ring.sq_tail = (ring.sq_tail + 1) % ring.sq_size;
    ring.pending.push_back(job);
    if (job.stream != null) job.stream.register(job);
    else sb.expect_job(job);
    if (doorbell) ring_doorbell(job.qid);
  endtask

  task ring_doorbell(int unsigned q);
    abz_queue ring;
    longint unsigned now;
    ring = queues[q];
    if (ring.sq_rung == ring.sq_tail) return;
    axil.write(qreg(q, QSqTail), ring.sq_tail);
    now = axil.last_write_cycle;
    foreach (ring.pending[i]) begin
      if (ring.pending[i].submit_cycle == 0) ring.pending[i].submit_cycle = now;
    end
    if (first_doorbell == 0) first_doorbell = now;
    ring.sq_rung = ring.sq_tail;
  endtask

  // Take every new record of a ring, then release the slots
  task drain_cq(int unsigned q);
    abz_queue ring;
    int unsigned taken;
    ring = queues[q];
    taken = 0;
    forever begin
      bytes_t bytes;
      cqe_t cqe;
      longint unsigned slot_addr;
      byte unsigned top;
      slot_addr = ring.cq_base + 32 * ring.cq_head;
      top = mem.read_byte(slot_addr + 31);
      if (top[7] != ring.cq_phase) break;
      mem.read_bytes(slot_addr, 32, bytes);
      foreach (bytes[i]) cqe[i*8+:8] = bytes[i];
      take_record(ring, cqe, mem.write_cycle.exists(slot_addr >> 5) ?
                  mem.write_cycle[slot_addr>>5] : ctl.cycle);
      ring.cq_head = (ring.cq_head + 1) % ring.cq_size;
      if (ring.cq_head == 0) ring.cq_phase = !ring.cq_phase;
      taken++;
    end
    if (running && !hold_cq[q] && ring.cq_head != ring.cq_rung) begin
      ring.cq_rung = ring.cq_head;
      axil.write(qreg(q, QCqHead), ring.cq_head);
    end
  endtask

  function void take_record(abz_queue ring, cqe_t cqe, longint unsigned cycle);
    abz_job job;
    last_progress = ctl.cycle;
    if (cycle > last_record) last_record = cycle;
    ring.records++;
    if (ring.pending.size() == 0) begin
      abz_error($sformatf("ring %0d: record for job_id 0x%08h with no job pending", ring.qid,
                          cqe.job_id));
      sb.stray_records++;
      return;
    end
    job = ring.pending.pop_front();
    job.done_cycle = cycle;
    mem.revoke(job.uid);
    if (job.stream != null) job.stream.complete(job, cqe);
    else sb.complete(job, cqe);
  endfunction

  // Collector of one ring, by polling or on its interrupt
  task collect(int unsigned q);
    abz_queue ring;
    ring = queues[q];
    active_collectors++;
    while (running) begin
      if (ring.use_irq) begin
        while (running && !ctl.irq[q]) @(negedge ctl.clk_i);
        if (!running) break;
        axil.write(qreg(q, QIntStatus), 32'h1 << IntCq);
      end else begin
        repeat (poll_interval) @(negedge ctl.clk_i);
        if (ctl.irq[q] && ctl.rst_ni) abz_error($sformatf("irq_o[%0d] high with Q_INT_MASK set", q));
      end
      if (ring.enabled) drain_cq(q);
    end
    active_collectors--;
  endtask

  task start();
    running = 1;
    last_progress = ctl.cycle;
    foreach (queues[q]) begin
      automatic int unsigned qq = q;
      fork
        collect(qq);
      join_none
    end
  endtask

  task stop();
    running = 0;
    while (active_collectors != 0) @(negedge ctl.clk_i);
  endtask

  function int unsigned outstanding();
    int unsigned count;
    count = 0;
    foreach (queues[q]) count += queues[q].pending.size();
    return count;
  endfunction

  // Wait for every submitted job, failing the test when progress stops
  task wait_all(string what = "jobs");
    while (outstanding() != 0) begin
      @(negedge ctl.clk_i);
      if (ctl.cycle - last_progress > stall_limit) begin
        foreach (queues[q]) begin
          foreach (queues[q].pending[i]) abz_info({"  still pending: ", queues[q].pending[i].describe()});
        end
        abz_fatal($sformatf("no record for %0d cycles while waiting for %s (%0d outstanding)",
                            stall_limit, what, outstanding()));
      end
    end
  endtask

  // Forget jobs lost to a reset
  function void drop_pending();
    foreach (queues[q]) begin
      foreach (queues[q].pending[i]) begin
        mem.revoke(queues[q].pending[i].uid);
        if (queues[q].pending[i].stream != null) queues[q].pending[i].stream.forget(queues[q].pending[i]);
        sb.forget(queues[q].pending[i]);
      end
      queues[q].pending.delete();
      queues[q].enabled = 0;
    end
  endfunction
endclass
