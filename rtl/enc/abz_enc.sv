// Header encoder and bit packer

`include "abz_assert.svh"

module abz_enc
  import abz_pkg::*;
  import abz_enc_pkg::*;
#(
    // Output beats queued ahead of the write engine
    parameter int unsigned OutDepth = EncOutDepth
) (
    input logic clk_i,
    input logic rst_ni,

    // Code banks from the tree builder
    output logic     [1:0] cb_full_o,
    input  logic           cb_wr_valid_i,
    input  cb_wr_t         cb_wr_i,
    input  logic           cb_done_valid_i,
    input  cb_done_t       cb_done_i,

    // Rings in the token buffer
    output logic                      raw_rd_en_o,
    output logic     [  RawAddrW-1:0] raw_rd_addr_o,
    input  logic     [   RawRowW-1:0] raw_rd_data_i,
    input  logic                      raw_rd_uncorr_i,
    output logic                      match_rd_en_o,
    output logic     [MatchAddrW-1:0] match_rd_addr_o,
    input  tok_row_t                  match_rd_data_i,
    input  logic                      match_rd_uncorr_i,
    output logic     [   RawPtrW-1:0] raw_free_ptr_o,
    output logic     [ MatchPtrW-1:0] match_free_ptr_o,

    // Source summary of each job
    input  logic     sum_valid_i,
    output logic     sum_ready_o,
    input  job_sum_t sum_i,

    // Dictionary of each job
    input  logic      dict_valid_i,
    output logic      dict_ready_o,
    input  job_head_t dict_i,

    // Compressed stream and job results
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output beat_t     out_o,
    output logic      done_valid_o,
    input  logic      done_ready_i,
    output job_done_t done_o
);

  `ABZ_ASSERT_RESET_SEEN
  localparam int unsigned Banks = 2;
  localparam int unsigned LaneDepth = Banks * 256;
  localparam int unsigned HdrDepth = Banks * (1 << HdrWordsW) / HdrReadWords;
  localparam int unsigned HighSyms = NumLitLen - EobSym;
  localparam int unsigned InflightW = $clog2(OutDepth + 1) + 1;
  localparam int unsigned FlushDepth = EncDoneDepth;

  // Code bank state
  logic     [       Banks-1:0]               full_q;
  cb_done_t [       Banks-1:0]               bank_info_q;
  // Keep the length and distance codes in flops, because a cycle reads three of each
  code_t    [       Banks-1:0][HighSyms-1:0] ll_hi_q;
  code_t    [       Banks-1:0][ NumDist-1:0] dist_q;
  code_t    [       Banks-1:0]               eob_code;
  logic                                      expect_bank_q;
  logic     [       Banks-1:0]               draining_q;
  logic     [       Banks-1:0]               ready_bank;
  logic                                      release_valid;
  logic                                      release_bank;
  logic     [ReleaseDelay-1:0]               rel_valid_q;
  logic     [ReleaseDelay-1:0]               rel_bank_q;

  logic                                      lit_wr;
  logic                                      hdr_wr;

  assign lit_wr = cb_wr_valid_i && (cb_wr_i.kind == CbLitLen) && (cb_wr_i.addr < 9'(EobSym));
  assign hdr_wr = cb_wr_valid_i && (cb_wr_i.kind == CbHeader);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ll_hi_q <= '0;
      dist_q  <= '0;
    end else if (cb_wr_valid_i) begin
      if ((cb_wr_i.kind == CbLitLen) && (cb_wr_i.addr >= 9'(EobSym)) &&
          (cb_wr_i.addr < 9'(NumLitLen))) begin
        ll_hi_q[cb_wr_i.bank][5'(cb_wr_i.addr-9'(EobSym))] <= code_t'(cb_wr_i.data[CodeW-1:0]);
      end
      if ((cb_wr_i.kind == CbDist) && (cb_wr_i.addr < 9'(NumDist))) begin
        dist_q[cb_wr_i.bank][5'(cb_wr_i.addr)] <= code_t'(cb_wr_i.data[CodeW-1:0]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cb_done_valid_i) begin
      bank_info_q[cb_done_i.bank] <= cb_done_i;
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_eob
    assign eob_code[b] = ll_hi_q[b][0];
  end

  // Free a bank once its last lookups have left the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q        <= '0;
      draining_q    <= '0;
      rel_valid_q   <= '0;
      rel_bank_q    <= '0;
      expect_bank_q <= 1'b0;
    end else begin
      rel_valid_q <= {rel_valid_q[ReleaseDelay-2:0], release_valid};
      rel_bank_q  <= {rel_bank_q[ReleaseDelay-2:0], release_bank};
      for (int unsigned b = 0; b < Banks; b++) begin
        if (cb_done_valid_i && (cb_done_i.bank == 1'(b))) begin
          full_q[b] <= 1'b1;
        end else if (rel_valid_q[ReleaseDelay-1] && (rel_bank_q[ReleaseDelay-1] == 1'(b))) begin
          full_q[b] <= 1'b0;
        end
        if (release_valid && (release_bank == 1'(b))) begin
          draining_q[b] <= 1'b1;
        end else if (rel_valid_q[ReleaseDelay-1] && (rel_bank_q[ReleaseDelay-1] == 1'(b))) begin
          draining_q[b] <= 1'b0;
        end
      end
      if (cb_done_valid_i) begin
        expect_bank_q <= !cb_done_i.bank;
      end
    end
  end

  // Hide a bank from the sequencer while it drains, or a short block could see it twice
  assign cb_full_o  = full_q;
  assign ready_bank = full_q & ~draining_q;

  // Literal tables, one copy per lane
  logic  [Lanes-1:0]                lane_rd_en;
  logic  [Lanes-1:0][LaneAddrW-1:0] lane_rd_addr;
  code_t [Lanes-1:0]                lane_rd_data;

  for (genvar i = 0; i < Lanes; i++) begin : g_lane
    logic [CodeW-1:0] rd_data;

    abz_ram_1r1w #(
        .Width(CodeW),
        .Depth(LaneDepth)
    ) u_lit_table (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (lit_wr),
        .wr_addr_i({cb_wr_i.bank, cb_wr_i.addr[7:0]}),
        .wr_data_i(cb_wr_i.data[CodeW-1:0]),
        .rd_en_i  (lane_rd_en[i]),
        .rd_addr_i(lane_rd_addr[i]),
        .rd_data_o(rd_data)
    );

    assign lane_rd_data[i] = code_t'(rd_data);
  end

  // Header words, two a cycle from an even and an odd table
  logic                                  hdr_rd_en;
  logic [    HdrAddrW-1:0]               hdr_rd_addr;
  logic [HdrReadWords-1:0][HdrWordW-1:0] hdr_rd_data;

  for (genvar w = 0; w < HdrReadWords; w++) begin : g_hdr
    abz_ram_1r1w #(
        .Width(HdrWordW),
        .Depth(HdrDepth)
    ) u_hdr_words (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (hdr_wr && (cb_wr_i.addr[0] == 1'(w))),
        .wr_addr_i({cb_wr_i.bank, cb_wr_i.addr[HdrWordsW-1:1]}),
        .wr_data_i(cb_wr_i.data),
        .rd_en_i  (hdr_rd_en),
        .rd_addr_i(hdr_rd_addr),
        .rd_data_o(hdr_rd_data[w])
    );
  end

  // Issue credit: every item in flight may still add one output word
  logic     [         InflightW-1:0] inflight_q;
  logic     [$clog2(OutDepth+1)-1:0] out_count;
  logic                              issue;
  logic                              issue_ok;
  logic                              pack_valid;
  pack_in_t                          pack_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + InflightW'(issue) - InflightW'(pack_valid);
    end
  end

  assign issue_ok = (InflightW'(out_count) + inflight_q) < InflightW'(OutDepth);

  // Sequencer
  logic                                   item_valid;
  item_t                                  item;
  logic                                   flush_push;
  logic                                   flush_room;
  flush_info_t                            flush_info;
  logic                                   fi_valid;
  logic                                   fi_ready;
  flush_info_t                            fi_data;
  logic        [$clog2(FlushDepth+1)-1:0] fi_count;
  logic        [$clog2(FlushDepth+1)-1:0] done_count;

  abz_enc_ctrl u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cb_full_i        (ready_bank),
      .bank_info_i      (bank_info_q),
      .eob_code_i       (eob_code),
      .release_valid_o  (release_valid),
      .release_bank_o   (release_bank),
      .hdr_rd_en_o      (hdr_rd_en),
      .hdr_rd_addr_o    (hdr_rd_addr),
      .raw_rd_en_o      (raw_rd_en_o),
      .raw_rd_addr_o    (raw_rd_addr_o),
      .match_rd_en_o    (match_rd_en_o),
      .match_rd_addr_o  (match_rd_addr_o),
      .match_rd_data_i  (match_rd_data_i),
      .match_rd_uncorr_i(match_rd_uncorr_i),
      .raw_free_ptr_o   (raw_free_ptr_o),
      .match_free_ptr_o (match_free_ptr_o),
      .sum_valid_i      (sum_valid_i),
      .sum_ready_o      (sum_ready_o),
      .sum_i            (sum_i),
      .dict_valid_i     (dict_valid_i),
      .dict_ready_o     (dict_ready_o),
      .dict_i           (dict_i),
      .flush_push_o     (flush_push),
      .flush_room_i     (flush_room),
      .flush_o          (flush_info),
      .issue_ok_i       (issue_ok),
      .issue_o          (issue),
      .item_valid_o     (item_valid),
      .item_o           (item)
  );

  // Hold job ends until the packer reaches them, bounded by the result queue
  logic fi_in_ready;

  assign flush_room = fi_in_ready && ((fi_count + done_count) < ($clog2(
      FlushDepth + 1
  ))'(FlushDepth));

  // Keep the four job ends in flops, which take less area than the three macros of their width
  abz_fifo #(
      .T    (flush_info_t),
      .Depth(FlushDepth)
  ) u_flush_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (flush_push),
      .in_ready_o (fi_in_ready),
      .in_data_i  (flush_info),
      .out_valid_o(fi_valid),
      .out_ready_i(fi_ready),
      .out_data_o (fi_data),
      .count_o    (fi_count)
  );

  // Code assembly
  abz_enc_pipe u_pipe (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .item_valid_i   (item_valid),
      .item_i         (item),
      .raw_rd_data_i  (raw_rd_data_i),
      .raw_rd_uncorr_i(raw_rd_uncorr_i),
      .hdr_rd_data_i  (hdr_rd_data),
      .lane_rd_en_o   (lane_rd_en),
      .lane_rd_addr_o (lane_rd_addr),
      .lane_rd_data_i (lane_rd_data),
      .ll_hi_i        (ll_hi_q),
      .dist_i         (dist_q),
      .pack_valid_o   (pack_valid),
      .pack_o         (pack_in)
  );

  // Packer and output queues
  abz_enc_pack #(
      .OutDepth(OutDepth)
  ) u_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (pack_valid),
      .in_i         (pack_in),
      .flush_valid_i(fi_valid),
      .flush_ready_o(fi_ready),
      .flush_i      (fi_data),
      .beat_valid_o (out_valid_o),
      .beat_ready_i (out_ready_i),
      .beat_o       (out_o),
      .out_count_o  (out_count),
      .done_valid_o (done_valid_o),
      .done_ready_i (done_ready_i),
      .done_o       (done_o),
      .done_count_o (done_count)
  );

  // Checks
  `ABZ_ASSERT(BankWriteFree_A, cb_wr_valid_i |-> !full_q[cb_wr_i.bank])
  `ABZ_ASSERT(BankDoneFree_A, cb_done_valid_i |-> !full_q[cb_done_i.bank])
  `ABZ_ASSERT(BankOrder_A, cb_done_valid_i |-> cb_done_i.bank == expect_bank_q)
  `ABZ_ASSERT(BankReleaseFull_A,
              release_valid |-> full_q[release_bank] && !draining_q[release_bank])
  `ABZ_ASSERT(DrainingFull_A, (draining_q & ~full_q) == '0)
  `ABZ_ASSERT(HeaderAddr_A, hdr_wr |-> cb_wr_i.addr < 9'(1 << HdrWordsW))
  `ABZ_ASSERT(LitLenAddr_A,
              cb_wr_valid_i && cb_wr_i.kind == CbLitLen |-> cb_wr_i.addr < 9'(NumLitLen))
  `ABZ_ASSERT(DistAddr_A, cb_wr_valid_i && cb_wr_i.kind == CbDist |-> cb_wr_i.addr < 9'(NumDist))
  `ABZ_ASSERT(WrKind_A, cb_wr_valid_i |-> cb_wr_i.kind != 2'd3)
  `ABZ_ASSERT(InflightRange_A, inflight_q <= InflightW'(OutDepth))
  `ABZ_ASSERT(FlushQueueRoom_A, flush_push |-> fi_in_ready)
  `ABZ_ASSERT_KNOWN(FullKnown_A, full_q)

endmodule
