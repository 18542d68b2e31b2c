// Read engine scatter-gather harness

module abz_dma_rd_sg_formal
  import abz_pkg::*;
  import abz_formal_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     req_valid_i,
    input buf_req_t                 req_i,
    input logic                     out_ready_i,
    input logic     [1:0][2:0][ 7:0] ent_addr_i,
    input logic     [1:0][2:0][ 4:0] ent_len_i,
    input logic     [          7:0] list_base_i,
    input logic     [AxiDataW-1:0]  noise_i,
    input logic                     m_axi_arready_i,
    input logic                     m_axi_rvalid_i,
    input logic                     m_axi_rid_sel_i,
    input logic     [          1:0] m_axi_rresp_i
);

  localparam int unsigned PosW = 12;
  localparam int unsigned JobLenW = 7;
  localparam int unsigned EntLenW = 5;
  localparam int unsigned RegionBit = 8;
  localparam int unsigned RespDepth = 16;
  localparam int unsigned RespPtrW = $clog2(RespDepth);
  localparam int unsigned FlightW = 6;
  localparam int unsigned NumIds = 2;
`ifdef FORMAL_WALK
  localparam bit Walks = 1'b1;
  localparam logic [AxiIdW-1:0] ListId = AxiIdW'(RdIdCompDstSg);
`else
  localparam bit Walks = 1'b0;
  localparam logic [AxiIdW-1:0] ListId = AxiIdW'(RdIdCompSrcSg);
`endif
  localparam int unsigned ProgressBound = 16;
  localparam logic [AxiIdW-1:0] DataId = AxiIdW'(RdIdCompSrc);

  logic                  sqe_req_ready;
  logic                  sqe_valid;
  beat_t                 sqe_beat;
  logic                  dsrc_req_ready;
  logic                  dsrc_valid;
  beat_t                 dsrc_beat;
  logic                  csrc_req_valid;
  csrc_req_t             csrc_req;
  logic                  ddict_req_ready;
  logic                  ddict_valid;
  beat_t                 ddict_beat;
  logic                  csrc_req_ready;
  logic                  csrc_valid;
  beat_t                 csrc_beat;
  logic                  cdst_walk_valid;
  logic                  cdst_walk_ready;
  logic                  cdst_ext_valid;
  extent_t               cdst_ext;
  logic                  ddst_walk_ready;
  logic                  ddst_ext_valid;
  extent_t               ddst_ext;
  logic                  arvalid;
  logic [  AxiIdW-1:0]   arid;
  addr_t                 araddr;
  logic [ AxiLenW-1:0]   arlen;
  logic [         2:0]   arsize;
  logic [         1:0]   arburst;
  logic                  rready;
  logic [  AxiIdW-1:0]   rid;
  logic [AxiDataW-1:0]   rdata;
  logic                  rlast;
  logic                  rd_idle;
  logic                  req_ready;
  logic                  req_take;
  logic                  move;
  logic                  out_stall;

  // Send the jobs to the compressor source or to the compressor destination walk
  assign csrc_req_valid  = req_valid_i && !Walks;
  assign cdst_walk_valid = req_valid_i && Walks;
  assign req_ready       = Walks ? cdst_walk_ready : csrc_req_ready;
  assign req_take        = req_valid_i && req_ready;
  assign csrc_req.src    = req_i;
  assign csrc_req.dict   = '0;

  abz_dma_rd #(
      .SqeRead   (1'b0),
      .DecompRead(1'b0),
      .DstWalks  (Walks)
  ) u_dut (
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
      .csrc_ready_i     (out_ready_i),
      .csrc_o           (csrc_beat),
      .dsrc_req_valid_i (1'b0),
      .dsrc_req_ready_o (dsrc_req_ready),
      .dsrc_req_i       ('0),
      .dsrc_valid_o     (dsrc_valid),
      .dsrc_ready_i     (1'b1),
      .dsrc_o           (dsrc_beat),
      .ddict_req_valid_i(1'b0),
      .ddict_req_ready_o(ddict_req_ready),
      .ddict_req_i      ('0),
      .ddict_valid_o    (ddict_valid),
      .ddict_ready_i    (1'b1),
      .ddict_o          (ddict_beat),
      .cdst_walk_valid_i(cdst_walk_valid),
      .cdst_walk_ready_o(cdst_walk_ready),
      .cdst_walk_i      (req_i),
      .cdst_ext_valid_o (cdst_ext_valid),
      .cdst_ext_ready_i (out_ready_i),
      .cdst_ext_o       (cdst_ext),
      .ddst_walk_valid_i(1'b0),
      .ddst_walk_ready_o(ddst_walk_ready),
      .ddst_walk_i      ('0),
      .ddst_ext_valid_o (ddst_ext_valid),
      .ddst_ext_ready_i (1'b1),
      .ddst_ext_o       (ddst_ext),
      .m_axi_arvalid_o  (arvalid),
      .m_axi_arready_i  (m_axi_arready_i),
      .m_axi_arid_o     (arid),
      .m_axi_araddr_o   (araddr),
      .m_axi_arlen_o    (arlen),
      .m_axi_arsize_o   (arsize),
      .m_axi_arburst_o  (arburst),
      .m_axi_rvalid_i   (m_axi_rvalid_i),
      .m_axi_rready_o   (rready),
      .m_axi_rid_i      (rid),
      .m_axi_rdata_i    (rdata),
      .m_axi_rresp_i    (m_axi_rresp_i),
      .m_axi_rlast_i    (rlast),
      .rd_idle_o        (rd_idle)
  );

  logic ar_take;
  logic r_take;

  assign ar_take = arvalid && m_axi_arready_i;
  assign r_take  = m_axi_rvalid_i && rready;

  // Memory model: bursts of each ID answered in AR order
  logic [AxiIdW-1:0] mem_id        [NumIds];
  logic [    PosW-6:0] resp_beat_addr_q[NumIds][RespDepth];
  logic [         1:0] resp_len_q      [NumIds][RespDepth];
  logic [RespPtrW-1:0] resp_wr_q       [NumIds];
  logic [RespPtrW-1:0] resp_rd_q       [NumIds];
  logic [  RespPtrW:0] resp_count_q    [NumIds];
  logic [         1:0] resp_beat_q     [NumIds];
  logic [  NumIds-1:0] r_hit;
  logic [  NumIds-1:0] ar_hit;
  logic                r_sel;
  addr_t               r_addr;

  assign mem_id[0] = ListId;
  assign mem_id[1] = DataId;

  always_comb begin
    for (int unsigned c = 0; c < NumIds; c++) begin
      r_hit[c]  = m_axi_rvalid_i && (rid == mem_id[c]);
      ar_hit[c] = ar_take && (arid == mem_id[c]);
    end
  end

  assign r_sel  = r_hit[1];
  assign r_addr = addr_t'({resp_beat_addr_q[r_sel][resp_rd_q[r_sel]], 5'd0})
                + addr_t'({resp_beat_q[r_sel], 5'd0});
  assign rlast  = (resp_beat_q[r_sel] == resp_len_q[r_sel][resp_rd_q[r_sel]]);
  assign rid    = m_axi_rid_sel_i ? mem_id[1] : mem_id[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumIds; c++) begin
        resp_wr_q[c]    <= '0;
        resp_rd_q[c]    <= '0;
        resp_count_q[c] <= '0;
        resp_beat_q[c]  <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < NumIds; c++) begin
        if (ar_hit[c]) begin
          resp_wr_q[c] <= resp_wr_q[c] + 1'b1;
        end
        if (r_hit[c] && r_take) begin
          resp_beat_q[c] <= rlast ? 2'd0 : resp_beat_q[c] + 2'd1;
          if (rlast) begin
            resp_rd_q[c] <= resp_rd_q[c] + 1'b1;
          end
        end
        resp_count_q[c] <= resp_count_q[c] + (RespPtrW + 1)'(ar_hit[c])
                         - (RespPtrW + 1)'(r_hit[c] && r_take && rlast);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumIds; c++) begin
      if (ar_hit[c]) begin
        resp_beat_addr_q[c][resp_wr_q[c]] <= araddr[PosW-1:5];
        resp_len_q[c][resp_wr_q[c]]       <= arlen[1:0];
      end
    end
  end

  // Fill list beats from two sets of three entries, one for the regions of even jobs and one for
  // odd jobs, each from the same base inside its region, and fill every other byte with noise
  function automatic logic [7:0] list_byte(input addr_t addr, input logic [7:0] noise);
    logic       region;
    logic [7:0] offset;
    logic [1:0] entry;
    region = addr[RegionBit];
    offset = addr[7:0] - list_base_i;
    entry  = offset[5:4];
    if ((addr[AxiAddrW-1:RegionBit+3] != '0) || (addr[7:0] < list_base_i) || (offset >= 8'd48)) begin
      return noise;
    end
    case (offset[3:0])
      4'd0: return ent_addr_i[region][entry];
      4'd8: return {3'd0, ent_len_i[region][entry]};
      4'd12, 4'd13, 4'd14, 4'd15: return noise;
      default: return 8'd0;
    endcase
  endfunction

  always_comb begin
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      rdata[8*b+:8] = list_byte(r_addr + addr_t'(b), noise_i[8*b+:8]);
    end
    if (r_sel) begin
`ifdef FORMAL_SG_DATA
      rdata = rd_beat(r_addr, DataId, 1'b1);
`else
      rdata = '0;
`endif
    end
  end

  // Bursts in flight from AR handshake to RLAST
  logic [FlightW-1:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + FlightW'(ar_take) - FlightW'(r_take && rlast);
    end
  end

  // Entries of each job, from the list start that its address names
  logic [2:0] next_job;
  logic       next_slot;
  logic [7:0] req_offset;
  logic [1:0] req_start;
  addr_t [2:0] req_ent_addr;
  len_t  [2:0] req_ent_len;

  assign next_slot  = next_job[0];
  assign req_offset = req_i.addr[7:0] - list_base_i;
  assign req_start  = req_offset[5:4];

  always_comb begin
    for (int unsigned i = 0; i < 3; i++) begin
      req_ent_addr[i] = '0;
      req_ent_len[i]  = '0;
      if (2'(i) + req_start < 2'd3) begin
        req_ent_addr[i] = addr_t'(ent_addr_i[next_slot][2'(i)+req_start]);
        req_ent_len[i]  = len_t'(ent_len_i[next_slot][2'(i)+req_start]);
      end
    end
  end

  logic       out_valid;
  logic       out_take;
  logic       ext_take;
  logic       csrc_take;
  logic [1:0] open_jobs;
  logic       list_ar;
  logic       list_ar_ok;
  logic       list_ar_current;
  logic       ext_ok;
  logic       lanes_ok;
  logic       count_ok;
  logic       out_multi;

  assign out_valid = Walks ? cdst_ext_valid : csrc_valid;
  assign out_take  = out_valid && out_ready_i;
  assign ext_take  = out_take && Walks;
  assign csrc_take = out_take && !Walks;

  abz_dma_sg_track #(
      .PosW     (PosW),
      .JobLenW  (JobLenW),
      .EntLenW  (EntLenW),
      .RegionBit(RegionBit),
      .DataId   (DataId),
      .ListId   (ListId),
      .MarkOnly (1'b1)
  ) u_track (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_take_i       (req_take),
      .req_i            (req_i),
      .req_ent_addr_i   (req_ent_addr),
      .req_ent_len_i    (req_ent_len),
      .ar_valid_i       (arvalid),
      .ar_ready_i       (m_axi_arready_i),
      .ar_id_i          (arid),
      .ar_addr_i        (araddr),
      .ar_len_i         (arlen),
      .r_take_i         (r_take),
      .r_id_i           (rid),
      .r_err_i          (m_axi_rresp_i[1]),
      .r_last_i         (rlast),
      .ext_take_i       (ext_take),
      .ext_i            (cdst_ext),
      .out_take_i       (csrc_take),
      .out_i            (csrc_beat),
      .next_job_o       (next_job),
      .open_jobs_o      (open_jobs),
      .list_ar_o        (list_ar),
      .list_ar_ok_o     (list_ar_ok),
      .list_ar_current_o(list_ar_current),
      .ext_ok_o         (ext_ok),
      .lanes_ok_o       (lanes_ok),
      .count_ok_o       (count_ok),
      .out_multi_o      (out_multi)
  );

  // Count the cycles in which a walk with an open job neither moved nor waited on its
  // environment. A list or data read, an R beat, an extent or a stream beat is a move, because a
  // job's first stream beat can come more than 16 cycles after its request.
  logic [4:0] idle_cycles_q;

  assign move = req_take || out_take || ar_take || r_take;
  assign out_stall = (out_valid && !out_ready_i) || (arvalid && !m_axi_arready_i)
                  || ((in_flight_q != '0) && !m_axi_rvalid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_cycles_q <= '0;
    end else if ((open_jobs == '0) || move) begin
      idle_cycles_q <= '0;
    end else if (!out_stall && (idle_cycles_q != '1)) begin
      idle_cycles_q <= idle_cycles_q + 5'd1;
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

  // Hold the requests until taken and the memory contents for ever
  always_ff @(posedge clk_i) begin
    if (init_q) begin
      assume (list_base_i == $past(list_base_i));
      for (int unsigned r = 0; r < 2; r++) begin
        for (int unsigned i = 0; i < 3; i++) begin
          assume (ent_addr_i[r][i] == $past(ent_addr_i[r][i]));
          assume (ent_len_i[r][i] == $past(ent_len_i[r][i]));
        end
      end
      if ($past(rst_ni) && $past(req_valid_i && !req_ready)) begin
        assume (req_valid_i && (req_i == $past(req_i)));
      end
    end
  end

  // Name a list of one to three entries inside the region of the job's number, keep at most two
  // jobs open and answer only bursts in flight, on the ID that asked
  always_comb begin
    assume (list_base_i <= 8'd208);
`ifdef FORMAL_SG_BASES
    assume (list_base_i inside {8'h00, 8'h09, 8'h37, 8'h6c});
`endif
    assume (!req_valid_i || (open_jobs < 2'd2));
    assume (req_i.sg && (req_i.sg_count != '0) && (req_i.sg_count <= 16'd3));
    assume (req_i.addr[AxiAddrW-1:RegionBit+3] == '0);
    assume (req_i.addr[RegionBit+:3] == next_job);
    assume (req_i.addr[7:0] >= list_base_i);
    assume ((req_offset[3:0] == '0) && (req_offset < 8'd48));
    assume (32'(req_start) + 32'(req_i.sg_count) <= 32'd3);
    assume (req_i.len[LenW-1:JobLenW] == '0);
    for (int unsigned c = 0; c < NumIds; c++) begin
      assume (!r_hit[c] || (resp_count_q[c] != '0));
    end
  end

  // Fail only list beats
  always_comb begin
    if (r_sel) begin
      assume (!m_axi_rresp_i[1]);
    end
`ifndef FORMAL_SG_ERRORS
    assume (!m_axi_rresp_i[1]);
`endif
  end

  // Check the shape of every burst and that a list burst reads only its own list
  always_comb begin
    if (rst_ni && arvalid) begin
      assert (araddr[4:0] == '0);
      assert ({1'b0, araddr[6:5]} + arlen[2:0] <= 3'(BurstBeats - 1));
      assert (arlen <= 8'(BurstBeats - 1));
      assert ((arsize == 3'd5) && (arburst == 2'b01));
      assert ((arid == ListId) || (!Walks && (arid == DataId)));
    end
    if (rst_ni && list_ar) begin
      assert (list_ar_ok);
    end
  end

`ifdef FORMAL_SG_ORDER
  // Check that the walk presents a list read of the next job only after the last extent of the
  // current one
  always_comb begin
    if (rst_ni && list_ar) begin
      assert (list_ar_current);
    end
  end
`endif

`ifdef FORMAL_SG_EXT
  // Check that each extent is the next piece of the list and that the last one ends the job
  // where its list and length say, with their error
  always_comb begin
    if (rst_ni && cdst_ext_valid) begin
      assert (ext_ok);
    end
  end
`endif

`ifdef FORMAL_SG_DATA
  // Check that every delivered byte is the byte of its entry
  always_comb begin
    if (rst_ni && csrc_valid) begin
      assert (lanes_ok);
    end
  end
`endif

`ifdef FORMAL_SG_ENDS
  // Check that each stream ends where its list and length say, with their error
  always_comb begin
    if (rst_ni && csrc_valid) begin
      assert (count_ok);
    end
  end
`endif

`ifdef FORMAL_SG_COVER
  // Reach a job end without error, an end on a failed list beat and a list read of a second job,
  // and for a walk an end on a short list. A walk's ends must take bytes from two entries, and a
  // stream's end must carry bytes. A stream that carries bytes and ends on a short list comes
  // after the bound.
  logic end_take;
  err_e end_err;
  logic end_full;

  assign end_take = out_take && (Walks ? cdst_ext.last : csrc_beat.last);
  assign end_err  = Walks ? cdst_ext.err : csrc_beat.err;
  assign end_full = Walks ? out_multi : (u_track.out_end != '0);

  always_comb begin
    if (rst_ni) begin
      cover (end_take && (end_err == ErrNone) && end_full);
`ifdef FORMAL_WALK
      cover (end_take && (end_err == ErrSgShort) && end_full);
`endif
      cover (end_take && (end_err == ErrSgRead));
      cover (list_ar && (open_jobs != '0) && (u_track.job_out_q != '0));
    end
  end
`endif

`ifdef FORMAL_SG_PROGRESS
  // Check that an open job moves within the bound, where the memory answers
  always_comb begin
    if (rst_ni) begin
      assert (idle_cycles_q < 5'(ProgressBound));
    end
  end
`endif
`endif

endmodule
