// Job dispatch to the datapaths

module abz_cmd_dispatch
  import abz_pkg::*;
  import abz_cmd_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Queue heads
    input  logic       [NumQueues-1:0]              dispatch_ok_i,
    input  head_t      [NumQueues-1:0]              head_i,
    input  ring_idx_t  [NumQueues-1:0]              resv_slot_i,
    input  logic       [NumQueues-1:0]              resv_phase_i,
    input  ring_idx_t  [NumQueues-1:0]              sq_next_i,
    input  logic       [NumQueues-1:0][WeightW-1:0] weight_i,
    output logic       [NumQueues-1:0]              dispatch_o,
    // Loaded state blocks of cont jobs
    input  logic       [NumQueues-1:0]              load_ready_i,
    input  logic       [NumQueues-1:0]              load_failed_i,
    // Validity comes with load_ready_i and load_failed_i, and a compress slot has no bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  load_slot_t                              comp_slot_i,
    input  load_slot_t                              decomp_slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Tags
    input  logic       [  NumTags-1:0]              tags_free_i,
    output logic                                    alloc_valid_o,
    output tag_alloc_t                              alloc_o,
    // Compressor
    output logic                                    cjob_valid_o,
    input  logic                                    cjob_ready_i,
    output cjob_t                                   cjob_o,
    output logic                                    csrc_req_valid_o,
    input  logic                                    csrc_req_ready_i,
    output csrc_req_t                               csrc_req_o,
    output logic                                    cdst_req_valid_o,
    input  logic                                    cdst_req_ready_i,
    output buf_req_t                                cdst_req_o,
    // Decompressor
    output logic                                    djob_valid_o,
    input  logic                                    djob_ready_i,
    output djob_t                                   djob_o,
    output logic                                    dsrc_req_valid_o,
    input  logic                                    dsrc_req_ready_i,
    output buf_req_t                                dsrc_req_o,
    output logic                                    ddst_req_valid_o,
    input  logic                                    ddst_req_ready_i,
    output buf_req_t                                ddst_req_o,
    output logic                                    idle_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  // Dispatch classes, in arbiter order
  typedef enum logic [1:0] {
    ClassCompress,
    ClassDecompress,
    ClassLocal
  } class_e;

  localparam int unsigned NumClasses = 3;

  logic      [         NumQueues-1:0] req_comp;
  logic      [         NumQueues-1:0] req_decomp;
  logic      [         NumQueues-1:0] req_local;
  logic                               comp_free;
  logic                               decomp_free;
  logic                               tag_avail;
  tag_t                               free_tag;

  logic                               comp_valid;
  qid_t                               comp_idx;
  logic                               decomp_valid;
  qid_t                               decomp_idx;
  logic      [         NumQueues-1:0] local_gnt;
  qid_t                               local_idx;

  logic      [        NumClasses-1:0] class_req;
  logic      [        NumClasses-1:0] class_gnt;
  logic      [$clog2(NumClasses)-1:0] class_idx;
  logic                               fire;
  qid_t                               qid;
  // The queue reads the wait flag of its head
  /* verilator lint_off UNUSEDSIGNAL */
  head_t                              head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [         NumQueues-1:0] runs;
  logic      [         NumQueues-1:0] settled;
  err_e                               load_err;
  stream_t                            comp_stream;
  stream_t                            decomp_stream;
  dict_ref_t                          comp_dict;
  dict_ref_t                          decomp_dict;

  logic                               cjob_valid_q;
  logic                               csrc_valid_q;
  logic                               cdst_valid_q;
  cjob_t                              cjob_q;
  csrc_req_t                          csrc_q;
  buf_req_t                           cdst_q;
  logic                               djob_valid_q;
  logic                               dsrc_valid_q;
  logic                               ddst_valid_q;
  djob_t                              djob_q;
  buf_req_t                           dsrc_q;
  buf_req_t                           ddst_q;

  // Lowest free tag
  always_comb begin
    free_tag = '0;
    for (int t = NumTags - 1; t >= 0; t--) begin
      if (tags_free_i[t]) begin
        free_tag = tag_t'(t);
      end
    end
  end

  assign tag_avail   = (tags_free_i != '0);
  assign comp_free   = !cjob_valid_q && !csrc_valid_q && !cdst_valid_q;
  assign decomp_free = !djob_valid_q && !dsrc_valid_q && !ddst_valid_q;

  // Sort ready heads by the datapath they need. A cont job runs once its state block has
  // passed and completes without a datapath once it has failed.
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      runs[q] = !head_i[q].cont || load_ready_i[q];
      settled[q] = (head_i[q].kind == KindLocal) || (head_i[q].cont && load_failed_i[q]);
      req_comp[q] = dispatch_ok_i[q] && (head_i[q].kind == KindCompress) && runs[q] && comp_free
          && tag_avail;
      req_decomp[q] = dispatch_ok_i[q] && (head_i[q].kind == KindDecompress) && runs[q]
          && decomp_free && tag_avail;
      req_local[q] = dispatch_ok_i[q] && settled[q] && tag_avail;
    end
  end

  abz_cmd_sched u_sched_comp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_comp),
      .weight_i   (weight_i),
      .take_i     (fire && class_gnt[ClassCompress]),
      .gnt_valid_o(comp_valid),
      .gnt_idx_o  (comp_idx)
  );

  abz_cmd_sched u_sched_decomp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_decomp),
      .weight_i   (weight_i),
      .take_i     (fire && class_gnt[ClassDecompress]),
      .gnt_valid_o(decomp_valid),
      .gnt_idx_o  (decomp_idx)
  );

  abz_rr_arb #(
      .N(NumQueues)
  ) u_arb_local (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_local),
      .advance_i(fire && class_gnt[ClassLocal]),
      .gnt_o    (local_gnt),
      .gnt_idx_o(local_idx)
  );

  // One dispatch a cycle, classes in turn
  assign class_req[ClassCompress]   = comp_valid;
  assign class_req[ClassDecompress] = decomp_valid;
  assign class_req[ClassLocal]      = (req_local != '0);

  abz_rr_arb #(
      .N(NumClasses)
  ) u_arb_class (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (class_req),
      .advance_i(fire),
      .gnt_o    (class_gnt),
      .gnt_idx_o(class_idx)
  );

  assign fire = (class_req != '0);

  always_comb begin
    unique case (class_idx)
      2'(ClassCompress): qid = comp_idx;
      2'(ClassDecompress): qid = decomp_idx;
      default: qid = local_idx;
    endcase
  end

  assign head = head_i[qid];

  // Name one buffer of the head job
  function automatic buf_req_t buffer(tag_t tag, addr_t addr, len_t len, logic sg,
                                      logic [SgCountW-1:0] sg_count);
    buf_req_t request;
    request.tag      = tag;
    request.addr     = addr;
    request.len      = len;
    request.sg       = sg;
    request.sg_count = sg_count;
    return request;
  endfunction

  always_comb begin
    dispatch_o = '0;
    if (fire) begin
      dispatch_o[qid] = 1'b1;
    end
  end

  // Stream fields of a job entering a datapath. The history of a cont job travels as its
  // dictionary.
  always_comb begin
    comp_stream              = '0;
    comp_stream.cont         = head.cont;
    comp_stream.more         = head.more;
    comp_stream.save         = head.more;
    comp_stream.ctx_addr     = head.ctx_out_addr;
    comp_stream.adler32      = 32'd1;
    comp_stream.hist_adler32 = 32'd1;
    comp_dict                = head.dict;
    decomp_stream            = comp_stream;
    decomp_dict              = head.dict;
    if (head.cont) begin
      comp_stream.crc32          = comp_slot_i.crc32;
      comp_stream.adler32        = comp_slot_i.adler32;
      comp_stream.total_len      = comp_slot_i.total_len;
      comp_stream.hist_adler32   = comp_slot_i.hist_adler32;
      comp_dict                  = comp_slot_i.hist;
      decomp_stream.crc32        = decomp_slot_i.crc32;
      decomp_stream.adler32      = decomp_slot_i.adler32;
      decomp_stream.total_len    = decomp_slot_i.total_len;
      decomp_stream.hist_adler32 = decomp_slot_i.hist_adler32;
      decomp_stream.bit_count    = decomp_slot_i.bit_count;
      decomp_stream.bits         = decomp_slot_i.bits;
      decomp_dict                = decomp_slot_i.hist;
    end
  end

  // Enter the job into the tag table
  assign load_err = (head.kind == KindDecompress) ? decomp_slot_i.err : comp_slot_i.err;

  always_comb begin
    alloc_valid_o     = fire;
    alloc_o           = '0;
    alloc_o.tag       = free_tag;
    alloc_o.qid       = qid;
    alloc_o.local_job = class_gnt[ClassLocal];
    alloc_o.local_err = (head.kind == KindLocal) ? head.err : load_err;
    alloc_o.opcode    = head.opcode;
    alloc_o.job_id    = head.job_id;
    alloc_o.slot      = resv_slot_i[qid];
    alloc_o.phase     = resv_phase_i[qid];
    alloc_o.sq_head   = sq_next_i[qid];
    alloc_o.save      = head.more && !class_gnt[ClassLocal];
    alloc_o.framing   = head.framing;
    alloc_o.ctx_addr  = head.ctx_out_addr;
    alloc_o.seq       = head.stream_seq;
  end

  // Hold each request until its unit takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cjob_valid_q <= 1'b0;
      csrc_valid_q <= 1'b0;
      cdst_valid_q <= 1'b0;
      cjob_q       <= '0;
      csrc_q       <= '0;
      cdst_q       <= '0;
      djob_valid_q <= 1'b0;
      dsrc_valid_q <= 1'b0;
      ddst_valid_q <= 1'b0;
      djob_q       <= '0;
      dsrc_q       <= '0;
      ddst_q       <= '0;
    end else begin
      if (cjob_ready_i) begin
        cjob_valid_q <= 1'b0;
      end
      if (csrc_req_ready_i) begin
        csrc_valid_q <= 1'b0;
      end
      if (cdst_req_ready_i) begin
        cdst_valid_q <= 1'b0;
      end
      if (djob_ready_i) begin
        djob_valid_q <= 1'b0;
      end
      if (dsrc_req_ready_i) begin
        dsrc_valid_q <= 1'b0;
      end
      if (ddst_req_ready_i) begin
        ddst_valid_q <= 1'b0;
      end

      if (fire && class_gnt[ClassCompress]) begin
        cjob_valid_q <= 1'b1;
        csrc_valid_q <= 1'b1;
        cdst_valid_q <= 1'b1;
        cjob_q.tag <= free_tag;
        cjob_q.framing <= head.framing;
        cjob_q.effort <= head.effort;
        cjob_q.verify <= head.verify;
        cjob_q.src_len <= head.src_len;
        cjob_q.dict <= comp_dict;
        cjob_q.stream <= comp_stream;
        csrc_q.src <= buffer(free_tag, head.src_addr, head.src_len, head.src_sg, head.src_sg_count);
        csrc_q.dict <= comp_dict;
        cdst_q <= buffer(free_tag, head.dst_addr, head.dst_len, head.dst_sg, head.dst_sg_count);
      end

      if (fire && class_gnt[ClassDecompress]) begin
        djob_valid_q <= 1'b1;
        dsrc_valid_q <= 1'b1;
        ddst_valid_q <= 1'b1;
        djob_q.tag <= free_tag;
        djob_q.framing <= head.framing;
        djob_q.src_len <= head.src_len;
        djob_q.dst_len <= head.dst_len;
        djob_q.dict <= decomp_dict;
        djob_q.stream <= decomp_stream;
        dsrc_q <= buffer(free_tag, head.src_addr, head.src_len, head.src_sg, head.src_sg_count);
        ddst_q <= buffer(free_tag, head.dst_addr, head.dst_len, head.dst_sg, head.dst_sg_count);
      end
    end
  end

  assign cjob_valid_o     = cjob_valid_q;
  assign cjob_o           = cjob_q;
  assign csrc_req_valid_o = csrc_valid_q;
  assign csrc_req_o       = csrc_q;
  assign cdst_req_valid_o = cdst_valid_q;
  assign cdst_req_o       = cdst_q;
  assign djob_valid_o     = djob_valid_q;
  assign djob_o           = djob_q;
  assign dsrc_req_valid_o = dsrc_valid_q;
  assign dsrc_req_o       = dsrc_q;
  assign ddst_req_valid_o = ddst_valid_q;
  assign ddst_req_o       = ddst_q;
  assign idle_o           = comp_free && decomp_free;

  // Handshakes and dispatch rules
  `ABZ_ASSERT_HANDSHAKE(CjobHold_A, cjob_valid_o, cjob_ready_i, cjob_o)
  `ABZ_ASSERT_HANDSHAKE(CsrcHold_A, csrc_req_valid_o, csrc_req_ready_i, csrc_req_o)
  `ABZ_ASSERT_HANDSHAKE(CdstHold_A, cdst_req_valid_o, cdst_req_ready_i, cdst_req_o)
  `ABZ_ASSERT_HANDSHAKE(DjobHold_A, djob_valid_o, djob_ready_i, djob_o)
  `ABZ_ASSERT_HANDSHAKE(DsrcHold_A, dsrc_req_valid_o, dsrc_req_ready_i, dsrc_req_o)
  `ABZ_ASSERT_HANDSHAKE(DdstHold_A, ddst_req_valid_o, ddst_req_ready_i, ddst_req_o)
  `ABZ_ASSERT(DispatchOneHot_A, $onehot0(dispatch_o))
  `ABZ_ASSERT(LocalGrant_A, fire && class_gnt[ClassLocal] |-> local_gnt[local_idx])
  `ABZ_ASSERT(DispatchReady_A, fire |-> dispatch_ok_i[qid] && tags_free_i[free_tag])
  `ABZ_ASSERT(
      KindMatchesClass_A,
      fire && !class_gnt[ClassLocal] |-> (class_gnt[ClassCompress] == (head.kind == KindCompress)) && (class_gnt[ClassDecompress] == (head.kind == KindDecompress)))
  `ABZ_ASSERT(LocalSettled_A, fire && class_gnt[ClassLocal] |-> settled[qid])
  `ABZ_ASSERT(ContLoaded_A, fire && head.cont && !class_gnt[ClassLocal] |-> load_ready_i[qid])
  `ABZ_ASSERT(
      ContSlotOwned_A,
      fire && head.cont && (head.kind != KindLocal) |-> ((head.kind == KindDecompress) ? decomp_slot_i.qid : comp_slot_i.qid) == qid)
  `ABZ_ASSERT(
      SameTagAcrossRequests_A,
      cjob_valid_q && csrc_valid_q && cdst_valid_q |-> cjob_q.tag == csrc_q.src.tag && csrc_q.src.tag == cdst_q.tag)

endmodule
