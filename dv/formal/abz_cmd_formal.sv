// Command processor formal harness

module abz_cmd_formal
  import abz_pkg::*;
  import abz_cmd_pkg::*;
  import abz_formal_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    // register writes: what, which queue and which value
    input logic       reg_valid_i,
    input logic [3:0] reg_sel_i,
    input logic       reg_queue_i,
    input logic [1:0] reg_value_i,
    // descriptor reads
    input logic       sqe_req_ready_i,
    input logic       sqe_pick_i,
    input logic       sqe_fail_i,
    input logic [1:0] sqe_op_i,
    // stream flags of a descriptor and direction of a state block
    input logic [1:0] sqe_stream_i,
    input logic       ctx_dir_i,
    // datapaths and write engine
    input logic       cjob_ready_i,
    input logic       csrc_req_ready_i,
    input logic       cdst_req_ready_i,
    input logic       cdone_pick_i,
    input logic       cwr_pick_i,
    input logic       djob_ready_i,
    input logic       dsrc_req_ready_i,
    input logic       ddst_req_ready_i,
    input logic       ddone_pick_i,
    input logic       dwr_pick_i,
    input logic       cctx_pick_i,
    input logic       dctx_pick_i,
    input logic       fail_i,
    // record writes
    input logic       rec_req_ready_i,
    input logic       rec_ready_i,
    input logic       rec_done_pick_i,
    input logic       rec_fail_i
);

  localparam int unsigned NumUsed = 2;
  localparam int unsigned RingLog2 = 2;
  localparam int unsigned SeqW = 4;
  localparam logic [31:0] QueueBase = 32'h1000;
  localparam int unsigned StateBit = 16;
  localparam int unsigned QueueBit = 20;
  localparam logic [AxiAddrW-1:0] CtxInBase = 64'h1_0000;
  localparam logic [AxiAddrW-1:0] CtxOutBase = 64'h2_0000;
  localparam logic [AxiAddrW-1:0] SrcBase = 64'h4000_0000;

  localparam logic [3:0] SelCtrl = 4'd0;
  localparam logic [3:0] SelQCtrl = 4'd1;
  localparam logic [3:0] SelSqSize = 4'd2;
  localparam logic [3:0] SelCqSize = 4'd3;
  localparam logic [3:0] SelSqBase = 4'd4;
  localparam logic [3:0] SelCqBase = 4'd5;
  localparam logic [3:0] SelSqTail = 4'd6;
  localparam logic [3:0] SelCqHead = 4'd7;
  localparam logic [3:0] SelErrClear = 4'd8;

  typedef logic [SeqW-1:0] seq_t;

  // State block that a cont job of either direction accepts, with seq 1 and an empty history
  localparam logic [2*AxiDataW-1:0] StateComp = ctx_good_state(OpCompress);
  localparam logic [2*AxiDataW-1:0] StateDecomp = ctx_good_state(OpDecompress);

  // Register write built from the selection
  logic [AxilAddrW-1:0] reg_addr;
  logic [AxilDataW-1:0] reg_data;
  logic [QueueOffW-1:0] reg_offset;

  always_comb begin
    reg_offset = QRegCtrl;
    reg_data   = 32'(reg_value_i[0]);
    unique case (reg_sel_i)
      SelSqSize: begin
        reg_offset = QRegSqSize;
        reg_data   = 32'(RingLog2);
      end
      SelCqSize: begin
        reg_offset = QRegCqSize;
        reg_data   = 32'(RingLog2);
      end
      SelSqBase: begin
        reg_offset = QRegSqBaseLo;
        reg_data   = reg_queue_i ? QueueBase : '0;
      end
      SelCqBase: begin
        reg_offset = QRegCqBaseLo;
        reg_data   = reg_queue_i ? QueueBase : '0;
      end
      SelSqTail: begin
        reg_offset = QRegSqTail;
        reg_data   = 32'(reg_value_i);
      end
      SelCqHead: begin
        reg_offset = QRegCqHead;
        reg_data   = 32'(reg_value_i);
      end
      SelErrClear: begin
        reg_offset = QRegErrClear;
        reg_data   = 32'd1;
      end
      default: ;
    endcase
    if (reg_sel_i == SelCtrl) begin
      reg_addr = RegCtrl;
    end else begin
      reg_addr = QueueBlockBase + {4'd0, reg_queue_i, reg_offset};
    end
  end

  logic                      awready;
  logic                      wready;
  logic                      bvalid;
  logic      [          1:0] bresp;
  logic                      arready;
  logic                      rvalid;
  logic      [AxilDataW-1:0] rdata;
  logic      [          1:0] rresp;
  logic                      sqe_req_valid;
  buf_req_t                  sqe_req;
  logic                      sqe_valid_q;
  logic                      sqe_ready;
  beat_t                     sqe_beat_q;
  logic                      cjob_valid;
  cjob_t                     cjob;
  logic                      csrc_req_valid;
  csrc_req_t                 csrc_req;
  logic                      cdst_req_valid;
  buf_req_t                  cdst_req;
  logic                      cdone_valid;
  logic                      cdone_ready;
  job_done_t                 cdone;
  logic                      cwr_done_valid;
  logic                      cwr_done_ready;
  wr_done_t                  cwr_done;
  logic                      djob_valid;
  djob_t                     djob;
  logic                      dsrc_req_valid;
  buf_req_t                  dsrc_req;
  logic                      ddst_req_valid;
  buf_req_t                  ddst_req;
  logic                      ddone_valid;
  logic                      ddone_ready;
  job_done_t                 ddone;
  logic                      dwr_done_valid;
  logic                      dwr_done_ready;
  wr_done_t                  dwr_done;
  logic                      cctx_done_valid;
  logic                      cctx_done_ready;
  wr_done_t                  cctx_done;
  logic                      dctx_done_valid;
  logic                      dctx_done_ready;
  wr_done_t                  dctx_done;
  logic                      rec_req_valid;
  buf_req_t                  rec_req;
  logic                      rec_valid;
  logic                      rec_ready;
  beat_t                     rec_beat;
  logic                      rec_done_valid;
  logic                      rec_done_ready;
  wr_done_t                  rec_done;
  logic      [NumInjIds-1:0] ecc_arm;
  logic                      ecc_dual;
  logic      [NumQueues-1:0] irq;

  abz_cmd u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axil_awvalid_i (reg_valid_i),
      .s_axil_awready_o (awready),
      .s_axil_awaddr_i  (reg_addr),
      .s_axil_wvalid_i  (reg_valid_i),
      .s_axil_wready_o  (wready),
      .s_axil_wdata_i   (reg_data),
      .s_axil_wstrb_i   (4'hf),
      .s_axil_bvalid_o  (bvalid),
      .s_axil_bready_i  (1'b1),
      .s_axil_bresp_o   (bresp),
      .s_axil_arvalid_i (1'b0),
      .s_axil_arready_o (arready),
      .s_axil_araddr_i  ('0),
      .s_axil_rvalid_o  (rvalid),
      .s_axil_rready_i  (1'b1),
      .s_axil_rdata_o   (rdata),
      .s_axil_rresp_o   (rresp),
      .sqe_req_valid_o  (sqe_req_valid),
      .sqe_req_ready_i  (sqe_req_ready_i),
      .sqe_req_o        (sqe_req),
      .sqe_valid_i      (sqe_valid_q),
      .sqe_ready_o      (sqe_ready),
      .sqe_i            (sqe_beat_q),
      .cjob_valid_o     (cjob_valid),
      .cjob_ready_i     (cjob_ready_i),
      .cjob_o           (cjob),
      .csrc_req_valid_o (csrc_req_valid),
      .csrc_req_ready_i (csrc_req_ready_i),
      .csrc_req_o       (csrc_req),
      .cdst_req_valid_o (cdst_req_valid),
      .cdst_req_ready_i (cdst_req_ready_i),
      .cdst_req_o       (cdst_req),
      .cdone_valid_i    (cdone_valid),
      .cdone_ready_o    (cdone_ready),
      .cdone_i          (cdone),
      .cwr_done_valid_i (cwr_done_valid),
      .cwr_done_ready_o (cwr_done_ready),
      .cwr_done_i       (cwr_done),
      .djob_valid_o     (djob_valid),
      .djob_ready_i     (djob_ready_i),
      .djob_o           (djob),
      .dsrc_req_valid_o (dsrc_req_valid),
      .dsrc_req_ready_i (dsrc_req_ready_i),
      .dsrc_req_o       (dsrc_req),
      .ddst_req_valid_o (ddst_req_valid),
      .ddst_req_ready_i (ddst_req_ready_i),
      .ddst_req_o       (ddst_req),
      .ddone_valid_i    (ddone_valid),
      .ddone_ready_o    (ddone_ready),
      .ddone_i          (ddone),
      .dwr_done_valid_i (dwr_done_valid),
      .dwr_done_ready_o (dwr_done_ready),
      .dwr_done_i       (dwr_done),
      .cctx_done_valid_i(cctx_done_valid),
      .cctx_done_ready_o(cctx_done_ready),
      .cctx_done_i      (cctx_done),
      .dctx_done_valid_i(dctx_done_valid),
      .dctx_done_ready_o(dctx_done_ready),
      .dctx_done_i      (dctx_done),
      .rec_req_valid_o  (rec_req_valid),
      .rec_req_ready_i  (rec_req_ready_i),
      .rec_req_o        (rec_req),
      .rec_valid_o      (rec_valid),
      .rec_ready_i      (rec_ready),
      .rec_o            (rec_beat),
      .rec_done_valid_i (rec_done_valid),
      .rec_done_ready_o (rec_done_ready),
      .rec_done_i       (rec_done),
      .ecc_inj_arm_o    (ecc_arm),
      .ecc_inj_dual_o   (ecc_dual),
      .ecc_corr_cnt_i   ('0),
      .ecc_uncorr_cnt_i ('0),
      .axi_idle_i       (1'b1),
      .irq_o            (irq)
  );

  // Register writes waiting for their response
  logic       aw_take;
  logic       b_take;
  logic [4:0] wr_pend_q  [2];
  logic [1:0] wr_count_q;
  logic [3:0] b_sel;
  logic       b_queue;
  logic       b_value;
  logic       b_okay;

  assign aw_take = reg_valid_i && awready;
  assign b_take  = bvalid;
  assign b_sel   = wr_pend_q[0][4:1];
  assign b_queue = wr_pend_q[0][0];
  assign b_okay  = b_take && (bresp == 2'b00);

  logic [1:0] b_value_q[2];
  assign b_value = b_value_q[0][0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_count_q   <= '0;
      wr_pend_q[0] <= '0;
      wr_pend_q[1] <= '0;
      b_value_q[0] <= '0;
      b_value_q[1] <= '0;
    end else begin
      if (b_take) begin
        wr_pend_q[0] <= wr_pend_q[1];
        b_value_q[0] <= b_value_q[1];
      end
      if (aw_take) begin
        if (b_take ? (wr_count_q == 2'd2) : (wr_count_q == 2'd1)) begin
          wr_pend_q[1] <= {reg_sel_i, reg_queue_i};
          b_value_q[1] <= reg_value_i;
        end else begin
          wr_pend_q[0] <= {reg_sel_i, reg_queue_i};
          b_value_q[0] <= reg_value_i;
        end
      end
      wr_count_q <= wr_count_q + 2'(aw_take) - 2'(b_take);
    end
  end

  // Descriptor and state block reads answered in order, one or two beats each. A state block
  // read has the state bit set in its address, and the queue bit says whose context it is.
  localparam int unsigned ReadDepth = 3;

  logic                   sqe_take;
  logic                   beat_take;
  logic  [           1:0] fetch_q_q     [ReadDepth];
  logic  [           1:0] fetch_count_q;
  logic                   beat_second_q;
  logic                   fetch_queue;
  logic                   fetch_state;
  logic                   req_state;
  seq_t                   fetch_seq_q   [  NumUsed];
  desc_t                  desc;
  logic  [           7:0] desc_opcode;
  logic  [2*AxiDataW-1:0] state_block;
  logic  [2*AxiDataW-1:0] read_data;
  logic  [           1:0] desc_reads;

  assign sqe_take    = sqe_req_valid && sqe_req_ready_i;
  assign beat_take   = sqe_valid_q && sqe_ready;
  assign fetch_queue = fetch_q_q[0][0];
  assign fetch_state = fetch_q_q[0][1];
  assign req_state   = sqe_req.addr[StateBit];
  assign state_block = ctx_dir_i ? StateDecomp : StateComp;
  assign read_data   = fetch_state ? state_block : desc;

  always_comb begin
    unique case (sqe_op_i)
      2'd0:    desc_opcode = OpNop;
      2'd1:    desc_opcode = OpCompress;
      2'd2:    desc_opcode = OpDecompress;
      default: desc_opcode = 8'h7f;
    endcase
    desc            = '0;
    desc.opcode     = opcode_e'(desc_opcode);
    desc.job_id     = {23'd0, fetch_queue, 4'd0, fetch_seq_q[fetch_queue]};
    desc.src_addr   = SrcBase | (addr_t'({fetch_queue, fetch_seq_q[fetch_queue]}) << 8);
    desc.src_len    = 32'd64;
    desc.dst_len    = 32'd64;
    desc.flags.cont = sqe_stream_i[0];
    desc.flags.more = sqe_stream_i[1];
    if (sqe_stream_i[0]) begin
      desc.load_addr  = CtxInBase | (addr_t'(fetch_queue) << QueueBit);
      desc.stream_seq = 32'd1;
    end
    if (sqe_stream_i[1]) begin
      desc.ctx_out_addr = CtxOutBase | (addr_t'(fetch_queue) << QueueBit);
    end
  end

  always_comb begin
    desc_reads = '0;
    for (int i = 0; i < ReadDepth; i++) begin
      if ((2'(i) < fetch_count_q) && !fetch_q_q[i][1]) begin
        desc_reads = desc_reads + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < ReadDepth; i++) begin
        fetch_q_q[i] <= '0;
      end
      fetch_count_q  <= '0;
      beat_second_q  <= 1'b0;
      sqe_valid_q    <= 1'b0;
      sqe_beat_q     <= '0;
      fetch_seq_q[0] <= '0;
      fetch_seq_q[1] <= '0;
    end else begin
      if (beat_take && sqe_beat_q.last) begin
        for (int i = 0; i < ReadDepth - 1; i++) begin
          fetch_q_q[i] <= fetch_q_q[i+1];
        end
        if ((sqe_beat_q.err == ErrNone) && !fetch_state) begin
          fetch_seq_q[fetch_queue] <= fetch_seq_q[fetch_queue] + 1'b1;
        end
      end
      if (sqe_take) begin
        fetch_q_q[fetch_count_q-2'((beat_take&&sqe_beat_q.last)?1 : 0)] <= {
          req_state, req_state ? sqe_req.addr[QueueBit] : sqe_req.addr[12]
        };
      end
      fetch_count_q <= fetch_count_q + 2'(sqe_take) - 2'(beat_take && sqe_beat_q.last);

      // Raise the next beat when picked, failing it on request
      if (beat_take) begin
        sqe_valid_q   <= 1'b0;
        beat_second_q <= !sqe_beat_q.last;
      end else if (!sqe_valid_q && sqe_pick_i && (fetch_count_q != '0)) begin
        sqe_valid_q       <= 1'b1;
        sqe_beat_q.data   <= beat_second_q ? read_data[511:256] : read_data[255:0];
        sqe_beat_q.nbytes <= sqe_fail_i ? '0 : BeatCntW'(BeatBytes);
        sqe_beat_q.last   <= sqe_fail_i || beat_second_q;
        sqe_beat_q.err    <= sqe_fail_i ? ErrSrcRead : ErrNone;
      end
    end
  end

  // Datapaths and output writes finish their jobs in order
  logic [4:0] cdone_data;
  logic [4:0] cwr_data;
  logic [4:0] ddone_data;
  logic [4:0] dwr_data;

  abz_formal_reply #(
      .DataW(5)
  ) u_cdone (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (cjob_valid && cjob_ready_i),
      .push_data_i({fail_i, cjob.tag}),
      .pick_i     (cdone_pick_i),
      .ready_i    (cdone_ready),
      .valid_o    (cdone_valid),
      .data_o     (cdone_data),
      .count_o    ()
  );

  abz_formal_reply #(
      .DataW(5)
  ) u_cwr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (cdst_req_valid && cdst_req_ready_i),
      .push_data_i({fail_i, cdst_req.tag}),
      .pick_i     (cwr_pick_i),
      .ready_i    (cwr_done_ready),
      .valid_o    (cwr_done_valid),
      .data_o     (cwr_data),
      .count_o    ()
  );

  abz_formal_reply #(
      .DataW(5)
  ) u_ddone (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (djob_valid && djob_ready_i),
      .push_data_i({fail_i, djob.tag}),
      .pick_i     (ddone_pick_i),
      .ready_i    (ddone_ready),
      .valid_o    (ddone_valid),
      .data_o     (ddone_data),
      .count_o    ()
  );

  abz_formal_reply #(
      .DataW(5)
  ) u_dwr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (ddst_req_valid && ddst_req_ready_i),
      .push_data_i({fail_i, ddst_req.tag}),
      .pick_i     (dwr_pick_i),
      .ready_i    (dwr_done_ready),
      .valid_o    (dwr_done_valid),
      .data_o     (dwr_data),
      .count_o    ()
  );

  logic [4:0] cctx_data;
  logic [4:0] dctx_data;

  abz_formal_reply #(
      .DataW(5)
  ) u_cctx (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (cjob_valid && cjob_ready_i && cjob.stream.save),
      .push_data_i({fail_i, cjob.tag}),
      .pick_i     (cctx_pick_i),
      .ready_i    (cctx_done_ready),
      .valid_o    (cctx_done_valid),
      .data_o     (cctx_data),
      .count_o    ()
  );

  abz_formal_reply #(
      .DataW(5)
  ) u_dctx (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (djob_valid && djob_ready_i && djob.stream.save),
      .push_data_i({fail_i, djob.tag}),
      .pick_i     (dctx_pick_i),
      .ready_i    (dctx_done_ready),
      .valid_o    (dctx_done_valid),
      .data_o     (dctx_data),
      .count_o    ()
  );

  always_comb begin
    cctx_done     = '0;
    cctx_done.tag = cctx_data[3:0];
    cctx_done.err = cctx_data[4] ? ErrDstWrite : ErrNone;
    dctx_done     = '0;
    dctx_done.tag = dctx_data[3:0];
    dctx_done.err = dctx_data[4] ? ErrDstWrite : ErrNone;
  end

  always_comb begin
    cdone        = '0;
    cdone.tag    = cdone_data[3:0];
    cdone.err    = cdone_data[4] ? ErrSrcRead : ErrNone;
    ddone        = '0;
    ddone.tag    = ddone_data[3:0];
    ddone.err    = ddone_data[4] ? ErrTruncated : ErrNone;
    cwr_done     = '0;
    cwr_done.tag = cwr_data[3:0];
    cwr_done.err = cwr_data[4] ? ErrDstWrite : ErrNone;
    dwr_done     = '0;
    dwr_done.tag = dwr_data[3:0];
    dwr_done.err = dwr_data[4] ? ErrDstWrite : ErrNone;
  end

  // Record and state block writes: the beats follow their request, the result follows the
  // last beat. A state block write is 64 bytes in two beats at the queue's save address.
  logic       rec_req_take;
  logic       rec_take;
  logic       rec_last_take;
  logic       rec_done_take;
  logic [2:0] rec_beats_owed_q;
  logic [1:0] rec_results_owed_q;
  logic [1:0] rec_beat_q_q       [2];
  logic [1:0] rec_reqs_q;
  logic       rec_beat_second_q;
  logic       rec_beat_queue;
  logic       rec_beat_state;
  logic [6:0] rec_done_data;
  logic       rec_done_queue;
  logic       rec_done_fail;
  logic       rec_done_state;
  logic       rec_req_state;
  logic       rec_req_queue;

  assign rec_ready      = rec_ready_i && (rec_beats_owed_q != '0);
  assign rec_req_take   = rec_req_valid && rec_req_ready_i;
  assign rec_take       = rec_valid && rec_ready;
  assign rec_last_take  = rec_take && (!rec_beat_state || rec_beat_second_q);
  assign rec_done_take  = rec_done_valid && rec_done_ready;
  assign rec_req_state  = (rec_req.len == len_t'(CtxStateBytes));
  assign rec_req_queue  = rec_req_state ? rec_req.addr[QueueBit] : rec_req.addr[12];
  assign rec_beat_queue = rec_beat_q_q[0][0];
  assign rec_beat_state = rec_beat_q_q[0][1];
  assign rec_done_queue = rec_done_data[4];
  assign rec_done_fail  = rec_done_data[5];
  assign rec_done_state = rec_done_data[6];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_beats_owed_q   <= '0;
      rec_results_owed_q <= '0;
      rec_beat_q_q[0]    <= '0;
      rec_beat_q_q[1]    <= '0;
      rec_beat_second_q  <= 1'b0;
      rec_reqs_q         <= '0;
    end else begin
      if (rec_take) begin
        rec_beat_second_q <= rec_beat_state && !rec_beat_second_q;
      end
      if (rec_last_take) begin
        rec_beat_q_q[0] <= rec_beat_q_q[1];
      end
      if (rec_req_take) begin
        if (rec_last_take ? (rec_reqs_q == 2'd2) : (rec_reqs_q == 2'd1)) begin
          rec_beat_q_q[1] <= {rec_req_state, rec_req_queue};
        end else begin
          rec_beat_q_q[0] <= {rec_req_state, rec_req_queue};
        end
      end
      rec_beats_owed_q <= rec_beats_owed_q + (rec_req_take ? (rec_req_state ? 3'd2 : 3'd1) : 3'd0)
          - 3'(rec_take);
      rec_results_owed_q <= rec_results_owed_q + 2'(rec_last_take) - 2'(rec_done_take);
      rec_reqs_q <= rec_reqs_q + 2'(rec_req_take) - 2'(rec_last_take);
    end
  end

  abz_formal_reply #(
      .DataW(7),
      .Depth(4)
  ) u_rec_done (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (rec_req_take),
      .push_data_i({rec_req_state, rec_fail_i, rec_req_queue, rec_req.tag}),
      .pick_i     (rec_done_pick_i && (rec_results_owed_q != '0)),
      .ready_i    (rec_done_ready),
      .valid_o    (rec_done_valid),
      .data_o     (rec_done_data),
      .count_o    ()
  );

  always_comb begin
    rec_done     = '0;
    rec_done.tag = rec_done_data[3:0];
    rec_done.err = rec_done_fail ? ErrDstWrite : ErrNone;
  end

  // Queue state as the host sees it, and the next record each queue owes
  logic [NumUsed-1:0] enabled_q;
  logic [NumUsed-1:0] was_enabled_q;
  logic [NumUsed-1:0] failed_q;
  logic [NumUsed-1:0] bases_set_q;
  logic [NumUsed-1:0] rec_open_q;
  seq_t               rec_next_q     [NumUsed];
  logic               rec_req_rise;
  logic               rec_req_seen_q;
  cqe_t               cqe;
  seq_t               beat_next;
  seq_t               req_next;

  assign rec_req_rise = rec_req_valid && !rec_req_seen_q;
  assign cqe          = cqe_t'(rec_beat.data);
  assign beat_next    = rec_next_q[rec_beat_queue];
  assign req_next     = rec_next_q[rec_req_queue];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q      <= '0;
      failed_q       <= '0;
      bases_set_q    <= 2'b01;
      rec_open_q     <= '0;
      rec_next_q[0]  <= '0;
      rec_next_q[1]  <= '0;
      rec_req_seen_q <= 1'b0;
      was_enabled_q  <= '0;
    end else begin
      rec_req_seen_q <= rec_req_valid && !rec_req_ready_i;
      was_enabled_q  <= enabled_q;

      if (rec_req_take) begin
        rec_open_q[rec_req_queue] <= 1'b1;
      end

      // Advance on a written record, park on a failed one
      if (rec_done_take) begin
        rec_open_q[rec_done_queue] <= 1'b0;
        if (!rec_done_state && !rec_done_fail) begin
          rec_next_q[rec_done_queue] <= rec_next_q[rec_done_queue] + 1'b1;
        end else if (!rec_done_state && enabled_q[rec_done_queue]) begin
          failed_q[rec_done_queue] <= 1'b1;
        end
      end

      // Apply register writes that were accepted
      if (b_okay && (b_sel == SelQCtrl)) begin
        if (b_value && !enabled_q[b_queue]) begin
          enabled_q[b_queue]  <= 1'b1;
          failed_q[b_queue]   <= 1'b0;
          rec_next_q[b_queue] <= '0;
        end else if (!b_value) begin
          enabled_q[b_queue] <= 1'b0;
        end
      end
      if (b_okay && (b_sel == SelErrClear)) begin
        failed_q[b_queue] <= 1'b0;
      end
      if (b_okay && (b_sel == SelSqBase) && b_queue) begin
        bases_set_q[1] <= 1'b1;
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  // Reset once at the start, then run free
  always_comb begin
    assume (init_q ? rst_ni : !rst_ni);
  end

  // Hold a register write until taken and use only the listed registers
  always_ff @(posedge clk_i) begin
    if (init_q && $past(rst_ni) && $past(reg_valid_i && !awready)) begin
      assume (reg_valid_i && ({reg_sel_i, reg_queue_i, reg_value_i} ==
                              $past({reg_sel_i, reg_queue_i, reg_value_i})));
    end
  end

  always_comb begin
    assume (reg_sel_i <= SelErrClear);
    assume (!reg_valid_i || (wr_count_q < 2'd2));
    if (reg_valid_i && (reg_sel_i == SelQCtrl) && reg_value_i[0]) begin
      assume (bases_set_q[reg_queue_i]);
    end
    if (reg_valid_i && (reg_sel_i == SelCqBase)) begin
      assume (reg_queue_i);
    end
  end

  // Set both ring bases of queue 1 together
  logic cq_base_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_base_pend_q <= 1'b0;
    end else if (aw_take && (reg_sel_i == SelSqBase) && reg_queue_i) begin
      cq_base_pend_q <= 1'b1;
    end else if (aw_take && (reg_sel_i == SelCqBase)) begin
      cq_base_pend_q <= 1'b0;
    end
  end

  always_comb begin
    if (cq_base_pend_q) begin
      assume (reg_valid_i && (reg_sel_i == SelCqBase));
    end
  end

`ifdef FORMAL_STREAM
  // Reach a second job of a queue sooner: queue 1 alone, never disabled, and no failures
  always_comb begin
    assume (!reg_valid_i || reg_queue_i || (reg_sel_i == SelCtrl));
    assume (!reg_valid_i || (reg_sel_i != SelQCtrl) || reg_value_i[0]);
    assume (!reg_valid_i || (reg_sel_i != SelErrClear));
    assume (!sqe_fail_i && !fail_i && !rec_fail_i);
  end
`endif

`ifdef FORMAL_RECORD
  // Check that each queue has at most one descriptor read in flight, beside one state block read
  always_comb begin
    if (rst_ni && sqe_take) begin
      assert (fetch_count_q < 2'(ReadDepth));
      assert (req_state || (desc_reads < 2'd2));
    end
  end

  // Check each record request: its own queue's ring, the reserved slot, one at a time. A
  // record chosen in the cycle that a disable takes effect is still written, and its request
  // appears one cycle after the disable's response, so the enable is taken from either cycle.
  // A state block goes to the save address of the queue's job, ahead of its record.
  always_comb begin
    if (rst_ni && rec_req_valid && !rec_req_state) begin
      assert (rec_req.addr[AxiAddrW-1:13] == '0);
      assert (rec_req.addr[11:0] == {5'd0, req_next[RingLog2-1:0], 5'd0});
      assert (rec_req.len == len_t'(CqeBytes));
      assert (!rec_req.sg);
    end
    if (rst_ni && rec_req_valid && rec_req_state) begin
      assert (rec_req.addr == (CtxOutBase | (addr_t'(rec_req_queue) << QueueBit)));
      assert (!rec_req.sg);
    end
    if (rst_ni && rec_req_rise) begin
      assert (enabled_q[rec_req_queue] || was_enabled_q[rec_req_queue]);
      assert (!failed_q[rec_req_queue]);
      assert (!rec_open_q[rec_req_queue]);
    end
  end

  // Check each record's contents against the job that owns the slot
  always_comb begin
    if (rst_ni && rec_take && !rec_beat_state) begin
      assert (rec_beat.last && (rec_beat.nbytes == BeatCntW'(CqeBytes)));
      assert (cqe.qid == 8'(rec_beat_queue));
      assert (cqe.job_id == {23'd0, rec_beat_queue, 4'd0, beat_next});
      assert (cqe.sq_head == 16'(2'(beat_next + 1'b1)));
      assert (cqe.phase == !beat_next[RingLog2]);
    end
    if (rst_ni && rec_take && rec_beat_state) begin
      assert (rec_beat.last == rec_beat_second_q);
      assert (rec_beat.nbytes == BeatCntW'(BeatBytes));
    end
  end

  // Check that a job with cont or more leaves its queue only when every earlier job of the
  // queue has its record written: at its dispatch, at its state block read and on its datapath.
  // The jobs in flight are counted from dispatch to a written record, since the last enable.
  logic [2:0] in_flight_q   [NumUsed];
  logic       comp_seen_q;
  logic       decomp_seen_q;
  logic       dp_queue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q[0] <= '0;
      in_flight_q[1] <= '0;
      comp_seen_q    <= 1'b0;
      decomp_seen_q  <= 1'b0;
    end else begin
      comp_seen_q   <= cjob_valid && !cjob_ready_i;
      decomp_seen_q <= djob_valid && !djob_ready_i;
      for (int q = 0; q < NumUsed; q++) begin
        logic written;
        written = rec_done_take && !rec_done_state && !rec_done_fail && (rec_done_queue == q)
            && (in_flight_q[q] != '0);
        in_flight_q[q] <= in_flight_q[q] + 3'(u_dut.dispatch[q]) - 3'(written);
        if (b_okay && (b_sel == SelQCtrl) && b_value && !enabled_q[b_queue] && (b_queue == q)) begin
          in_flight_q[q] <= '0;
        end
      end
    end
  end

  always_comb begin
    dp_queue = csrc_req.src.addr[8+SeqW];
    if (djob_valid && !decomp_seen_q) begin
      dp_queue = dsrc_req.addr[8+SeqW];
    end
  end

  always_comb begin
    for (int q = 0; q < NumUsed; q++) begin
      if (rst_ni && u_dut.dispatch[q] && u_dut.head[q].wait_idle) begin
        assert (in_flight_q[q] == '0);
      end
    end
    if (rst_ni && sqe_take && req_state) begin
      assert (in_flight_q[sqe_req.addr[QueueBit]] == '0);
    end
    if (rst_ni && cjob_valid && !comp_seen_q && (cjob.stream.cont || cjob.stream.more)) begin
      assert (csrc_req_valid);
      assert (in_flight_q[dp_queue] == 3'd1);
    end
    if (rst_ni && djob_valid && !decomp_seen_q && (djob.stream.cont || djob.stream.more)) begin
      assert (dsrc_req_valid);
      assert (in_flight_q[dp_queue] == 3'd1);
    end
  end
`endif
`endif

endmodule
