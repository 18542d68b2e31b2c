// Command processor register file

module abz_cmd_regs
  import abz_pkg::*;
  import abz_cmd_pkg::*;
#(
    parameter int unsigned Queues = NumQueues
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // AXI4-Lite subordinate
    input  logic                             s_axil_awvalid_i,
    output logic                             s_axil_awready_o,
    input  logic     [  AxilAddrW-1:0]       s_axil_awaddr_i,
    input  logic                             s_axil_wvalid_i,
    output logic                             s_axil_wready_o,
    input  logic     [  AxilDataW-1:0]       s_axil_wdata_i,
    input  logic     [AxilDataW/8-1:0]       s_axil_wstrb_i,
    output logic                             s_axil_bvalid_o,
    input  logic                             s_axil_bready_i,
    output logic     [            1:0]       s_axil_bresp_o,
    input  logic                             s_axil_arvalid_i,
    output logic                             s_axil_arready_o,
    input  logic     [  AxilAddrW-1:0]       s_axil_araddr_i,
    output logic                             s_axil_rvalid_o,
    input  logic                             s_axil_rready_i,
    output logic     [  AxilDataW-1:0]       s_axil_rdata_o,
    output logic     [            1:0]       s_axil_rresp_o,
    // Configuration and register events
    output logic                             engine_enable_o,
    output q_cfg_t   [  NumQueues-1:0]       q_cfg_o,
    output reg_evt_t                         reg_evt_o,
    // Status shown in the map
    input  q_stat_t  [  NumQueues-1:0]       q_stat_i,
    input  logic                             quiescent_i,
    input  logic                             axi_idle_i,
    input  logic     [  NumQueues-1:0]       irq_i,
    // Integrity
    output logic     [  NumInjIds-1:0]       ecc_inj_arm_o,
    output logic                             ecc_inj_dual_o,
    input  logic     [  NumMemIds-1:0][15:0] ecc_corr_cnt_i,
    input  logic     [  NumMemIds-1:0][15:0] ecc_uncorr_cnt_i
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned StrbW = AxilDataW / 8;
  localparam int unsigned MemSelW = 3;
  localparam int unsigned EccInjDoubleBit = 8;

  // Decoded register address
  typedef struct packed {
    logic [AxilAddrW-1:0] word;
    logic                 in_engine;
    logic                 in_queue;
    qid_t                 qid;
    logic [QueueOffW-1:0] offset;
  } reg_addr_t;

  localparam int unsigned BlockW = AxilAddrW - QueueBlockShift;
  localparam logic [BlockW-1:0] FirstQueueBlock = BlockW'(QueueBlockBase >> QueueBlockShift);
  localparam logic [BlockW-1:0] EndQueueBlock = FirstQueueBlock + BlockW'(Queues);

  function automatic reg_addr_t decode_addr(logic [AxilAddrW-1:0] addr);
    reg_addr_t              result;
    logic      [BlockW-1:0] block;
    block            = addr[AxilAddrW-1:QueueBlockShift];
    result.word      = {addr[AxilAddrW-1:2], 2'b00};
    result.in_engine = (addr < QueueBlockBase);
    result.in_queue  = !result.in_engine && (block < EndQueueBlock);
    result.qid       = qid_t'(block - FirstQueueBlock);
    result.offset    = {addr[QueueOffW-1:2], 2'b00};
    return result;
  endfunction

  logic                      live_q;

  logic                      aw_held_q;
  logic      [AxilAddrW-1:0] aw_addr_q;
  logic                      w_held_q;
  logic      [AxilDataW-1:0] w_data_q;
  logic      [    StrbW-1:0] w_strb_q;
  logic                      b_valid_q;
  axi_resp_e                 b_resp_q;
  logic                      r_valid_q;
  logic      [AxilDataW-1:0] r_data_q;

  logic                      engine_enable_q;
  // Keep queue settings in flops, because every queue and both address adders read them at once
  q_cfg_t    [NumQueues-1:0] q_cfg_q;
  logic      [NumInjIds-1:0] ecc_arm_q;
  logic                      ecc_dual_q;

  logic                      do_write;
  reg_addr_t                 wr_dec;
  logic                      wr_full_strb;
  logic                      wr_ring_locked;
  logic                      wr_refused;
  axi_resp_e                 wr_resp;
  logic      [AxilDataW-1:0] wr_data;
  logic                      wr_q_enabled;
  logic                      wr_q_busy;

  logic                      do_read;
  reg_addr_t                 rd_dec;
  logic      [AxilDataW-1:0] rd_data;

  // Out-of-reset flag keeps every ready low during reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Write channel handshakes
  assign s_axil_awready_o = live_q && !aw_held_q;
  assign s_axil_wready_o  = live_q && !w_held_q;
  assign s_axil_bvalid_o  = b_valid_q;
  assign s_axil_bresp_o   = b_resp_q;
  assign do_write         = aw_held_q && w_held_q && !b_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      b_valid_q <= 1'b0;
      b_resp_q  <= RespOkay;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr_i;
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end
      if (do_write) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        b_valid_q <= 1'b1;
        b_resp_q  <= wr_resp;
      end else if (s_axil_bready_i) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // Decide whether the write is refused
  assign wr_dec       = decode_addr(aw_addr_q);
  assign wr_data      = w_data_q;
  assign wr_full_strb = (w_strb_q == '1);
  assign wr_q_enabled = q_stat_i[wr_dec.qid].enabled;
  assign wr_q_busy    = q_stat_i[wr_dec.qid].busy;

  always_comb begin
    wr_ring_locked = 1'b0;
    if (wr_dec.in_queue) begin
      unique case (wr_dec.offset)
        QRegSqBaseLo, QRegSqBaseHi, QRegCqBaseLo, QRegCqBaseHi, QRegSqSize, QRegCqSize: begin
          wr_ring_locked = wr_q_enabled || wr_q_busy;
        end
        QRegCtrl: begin
          wr_ring_locked = wr_data[0] && !wr_q_enabled && wr_q_busy;
        end
        default: begin
          wr_ring_locked = 1'b0;
        end
      endcase
    end
  end

  assign wr_refused = !wr_full_strb || wr_ring_locked;
  assign wr_resp    = wr_refused ? RespSlvErr : RespOkay;

  // Apply register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_enable_q <= 1'b0;
      ecc_arm_q       <= '0;
      ecc_dual_q      <= 1'b0;
      for (int q = 0; q < NumQueues; q++) begin
        q_cfg_q[q]            <= '0;
        q_cfg_q[q].weight     <= WeightW'(1);
        q_cfg_q[q].coal_count <= CoalCountW'(1);
      end
    end else begin
      ecc_arm_q <= '0;
      if (do_write && !wr_refused) begin
        if (wr_dec.in_engine) begin
          unique case (wr_dec.word)
            RegCtrl: begin
              engine_enable_q <= wr_data[0];
            end
            RegEccInject: begin
              if (wr_data[MemSelW-1:0] < MemSelW'(NumInjIds)) begin
                ecc_arm_q[wr_data[MemSelW-1:0]] <= 1'b1;
                ecc_dual_q                      <= wr_data[EccInjDoubleBit];
              end
            end
            default: begin
            end
          endcase
        end else if (wr_dec.in_queue) begin
          unique case (wr_dec.offset)
            QRegSqBaseLo: q_cfg_q[wr_dec.qid].sq_base[31:0] <= wr_data;
            QRegSqBaseHi: q_cfg_q[wr_dec.qid].sq_base[63:32] <= wr_data;
            QRegCqBaseLo: q_cfg_q[wr_dec.qid].cq_base[31:0] <= wr_data;
            QRegCqBaseHi: q_cfg_q[wr_dec.qid].cq_base[63:32] <= wr_data;
            QRegSqSize: q_cfg_q[wr_dec.qid].sq_log2 <= wr_data[RingLog2W-1:0];
            QRegCqSize: q_cfg_q[wr_dec.qid].cq_log2 <= wr_data[RingLog2W-1:0];
            QRegWeight: q_cfg_q[wr_dec.qid].weight <= wr_data[WeightW-1:0];
            QRegCoalCount: q_cfg_q[wr_dec.qid].coal_count <= wr_data[CoalCountW-1:0];
            QRegCoalTime: q_cfg_q[wr_dec.qid].coal_time <= wr_data[CoalTimeW-1:0];
            QRegIntMask: q_cfg_q[wr_dec.qid].int_mask <= wr_data[IntBits-1:0];
            default: begin
            end
          endcase
        end
      end
    end
  end

  // Forward queue control writes as events
  always_comb begin
    reg_evt_o      = '0;
    reg_evt_o.qid  = wr_dec.qid;
    reg_evt_o.data = wr_data;
    reg_evt_o.kind = EvEnable;
    if (do_write && !wr_refused && wr_dec.in_queue) begin
      unique case (wr_dec.offset)
        QRegCtrl: begin
          reg_evt_o.valid = 1'b1;
          reg_evt_o.kind  = EvEnable;
        end
        QRegSqTail: begin
          reg_evt_o.valid = 1'b1;
          reg_evt_o.kind  = EvSqTail;
        end
        QRegCqHead: begin
          reg_evt_o.valid = 1'b1;
          reg_evt_o.kind  = EvCqHead;
        end
        QRegIntStatus: begin
          reg_evt_o.valid = 1'b1;
          reg_evt_o.kind  = EvIntClear;
        end
        QRegErrClear: begin
          reg_evt_o.valid = wr_data[0];
          reg_evt_o.kind  = EvErrClear;
        end
        default: begin
        end
      endcase
    end
  end

  assign engine_enable_o  = engine_enable_q;
  assign q_cfg_o          = q_cfg_q;
  assign ecc_inj_arm_o    = ecc_arm_q;
  assign ecc_inj_dual_o   = ecc_dual_q;

  // Read channel
  assign s_axil_arready_o = live_q && !r_valid_q;
  assign s_axil_rvalid_o  = r_valid_q;
  assign s_axil_rdata_o   = r_data_q;
  assign s_axil_rresp_o   = RespOkay;
  assign do_read          = s_axil_arvalid_i && s_axil_arready_o;
  assign rd_dec           = decode_addr(s_axil_araddr_i);

  // Read multiplexer
  always_comb begin
    q_stat_t                 stat;
    q_cfg_t                  cfg;
    logic    [NumQueues-1:0] busy_all;
    logic    [NumQueues-1:0] error_all;
    rd_data = '0;
    stat    = q_stat_i[rd_dec.qid];
    cfg     = q_cfg_q[rd_dec.qid];
    for (int q = 0; q < NumQueues; q++) begin
      busy_all[q]  = q_stat_i[q].busy;
      error_all[q] = q_stat_i[q].error;
    end
    if (rd_dec.in_engine) begin
      if (rd_dec.word >= RegEccCount && rd_dec.word < RegEccCount + AxilAddrW'(4 * NumMemIds)) begin
        rd_data = {
          ecc_uncorr_cnt_i[rd_dec.word[MemSelW+1:2]], ecc_corr_cnt_i[rd_dec.word[MemSelW+1:2]]
        };
      end else begin
        unique case (rd_dec.word)
          RegId: rd_data = EngineId;
          RegCap: rd_data = EngineCap;
          RegCtrl: rd_data = {31'd0, engine_enable_q};
          RegStatus: rd_data = {8'd0, error_all, busy_all, 6'd0, axi_idle_i, quiescent_i};
          RegIrq: rd_data = AxilDataW'(irq_i);
          default: rd_data = '0;
        endcase
      end
    end else if (rd_dec.in_queue) begin
      unique case (rd_dec.offset)
        QRegCtrl: rd_data = {31'd0, stat.enabled};
        QRegStatus: rd_data = {28'd0, stat.head_valid, stat.error, stat.busy, stat.enabled};
        QRegSqBaseLo: rd_data = cfg.sq_base[31:0];
        QRegSqBaseHi: rd_data = cfg.sq_base[63:32];
        QRegCqBaseLo: rd_data = cfg.cq_base[31:0];
        QRegCqBaseHi: rd_data = cfg.cq_base[63:32];
        QRegSqSize: rd_data = AxilDataW'(cfg.sq_log2);
        QRegCqSize: rd_data = AxilDataW'(cfg.cq_log2);
        QRegWeight: rd_data = AxilDataW'(cfg.weight);
        QRegCoalCount: rd_data = AxilDataW'(cfg.coal_count);
        QRegCoalTime: rd_data = AxilDataW'(cfg.coal_time);
        QRegSqTail: rd_data = AxilDataW'(stat.sq_tail);
        QRegCqHead: rd_data = AxilDataW'(stat.cq_head);
        QRegSqHead: rd_data = AxilDataW'(stat.sq_head);
        QRegCqTail: rd_data = {stat.cq_phase, 15'd0, stat.cq_tail};
        QRegIntStatus: rd_data = AxilDataW'(stat.int_status);
        QRegIntMask: rd_data = AxilDataW'(cfg.int_mask);
        QRegErrCause: rd_data = AxilDataW'(stat.err_cause);
        QRegErrInfo: rd_data = stat.err_info;
        QRegDiscard: rd_data = AxilDataW'(stat.discard);
        default: rd_data = '0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
    end else begin
      if (do_read) begin
        r_valid_q <= 1'b1;
        r_data_q  <= rd_data;
      end else if (s_axil_rready_i) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // Manager side of the register port
  `ABZ_ASSERT_HANDSHAKE(AwHold_A, s_axil_awvalid_i, s_axil_awready_o, s_axil_awaddr_i)
  `ABZ_ASSERT_HANDSHAKE(WHold_A, s_axil_wvalid_i, s_axil_wready_o, {s_axil_wdata_i, s_axil_wstrb_i})
  `ABZ_ASSERT_HANDSHAKE(ArHold_A, s_axil_arvalid_i, s_axil_arready_o, s_axil_araddr_i)

  // Handshake and reset checks
  `ABZ_ASSERT_HANDSHAKE(BHold_A, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `ABZ_ASSERT_HANDSHAKE(RHold_A, s_axil_rvalid_o, s_axil_rready_i, s_axil_rdata_o)
  `ABZ_ASSERT(NoWriteWhileResponding_A, do_write |-> !b_valid_q)
  `ABZ_ASSERT(ArmOneHot_A, $onehot0(ecc_inj_arm_o))
  `ABZ_ASSERT_KNOWN(BValidKnown_A, s_axil_bvalid_o)
  `ABZ_ASSERT_KNOWN(RValidKnown_A, s_axil_rvalid_o)
  `ABZ_ASSERT(ReadyNeedsLive_A, s_axil_awready_o || s_axil_wready_o || s_axil_arready_o |-> live_q)

endmodule
