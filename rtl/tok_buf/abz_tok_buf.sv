// Token buffer and histogram

`include "abz_assert.svh"

module abz_tok_buf
  import abz_pkg::*;
  import abz_enc_pkg::*;
#(
    // Raw ring rows, a power of two. A smaller ring than the default is for layout only, because
    // it cannot hold two blocks of the full size.
    parameter int unsigned RawRingRows = RawRows,
    localparam int unsigned MatchRingRows = RawRingRows * (MatchRows / RawRows),
    localparam int unsigned RawRingAddrW = $clog2(RawRingRows),
    localparam int unsigned MatchRingAddrW = $clog2(MatchRingRows)
) (
    input logic clk_i,
    input logic rst_ni,

    // Job framing, one entry per job; the tag travels with the groups
    input  logic  job_valid_i,
    output logic  job_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cjob_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Groups from the match finder
    input  logic      grp_valid_i,
    output logic      grp_ready_o,
    input  lz_group_t grp_i,

    // Blocks to the tree builder
    output logic      blk_valid_o,
    input  logic      blk_ready_i,
    output blk_info_t blk_o,

    // Histogram read port
    input  logic                  hist_rd_en_i,
    input  logic [LitLenSymW-1:0] hist_rd_ll_sym_i,
    input  logic [  DistSymW-1:0] hist_rd_dist_sym_i,
    output logic [     FreqW-1:0] hist_rd_ll_cnt_o,
    output logic [     FreqW-1:0] hist_rd_dist_cnt_o,
    input  logic                  hist_release_i,

    // Ring reads and release from the encoder
    input  logic                      raw_rd_en_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // A reduced ring uses only the low bits of the ring addresses
    input  logic     [  RawAddrW-1:0] raw_rd_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [   RawRowW-1:0] raw_rd_data_o,
    output logic                      raw_rd_uncorr_o,
    input  logic                      match_rd_en_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [MatchAddrW-1:0] match_rd_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output tok_row_t                  match_rd_data_o,
    output logic                      match_rd_uncorr_o,
    input  logic     [   RawPtrW-1:0] raw_free_ptr_i,
    input  logic     [ MatchPtrW-1:0] match_free_ptr_i,

    // Integrity
    input  ecc_inj_t raw_ecc_inj_i,
    input  ecc_inj_t match_ecc_inj_i,
    output ecc_evt_t raw_ecc_evt_o,
    output ecc_evt_t match_ecc_evt_o
);

  `ABZ_ASSERT_RESET_SEEN
  localparam int unsigned HistBanks = 2;
  localparam int unsigned BlkDelay = 3;
  localparam int unsigned StageToks = 2 * RowTokens;

  // Input acceptance
  logic                 accept;
  logic                 job_end;
  logic                 blk_end;
  logic                 has_bytes;
  logic                 raw_ok;
  logic                 match_ok;
  logic                 bank_ok;
  logic                 pend_valid_q;
  logic                 init_done;

  logic [  RawPtrW-1:0] raw_wr_ptr_q;
  logic [  RawPtrW-1:0] raw_free_q;
  logic [  RawPtrW-1:0] raw_used;
  logic [          1:0] raw_slot_q;
  logic [MatchPtrW-1:0] match_wr_ptr_q;
  logic [MatchPtrW-1:0] match_free_q;
  logic [MatchPtrW-1:0] match_used;

  logic                 cnt_bank_q;
  logic                 rd_bank_q;
  logic [HistBanks-1:0] tree_owned_q;

  assign job_end     = grp_i.job_last || (grp_i.err != ErrNone);
  assign blk_end     = grp_i.block_last || job_end;
  assign has_bytes   = (grp_i.nbytes != '0);
  assign raw_used    = raw_wr_ptr_q - raw_free_q;
  assign match_used  = match_wr_ptr_q - match_free_q;

  // Take a new raw row only while the encoder has freed one
  assign raw_ok      = (raw_slot_q != '0) || !has_bytes || (raw_used < RawPtrW'(RawRingRows));
  assign match_ok    = (match_used <= MatchPtrW'(MatchRingRows - 2));
  assign bank_ok     = !tree_owned_q[cnt_bank_q];

  assign grp_ready_o = init_done && job_valid_i && raw_ok && match_ok && bank_ok && !pend_valid_q;
  assign accept      = grp_valid_i && grp_ready_o;
  assign job_ready_o = accept && job_end;

  // Register the free pointers before the ring checks
  // The checks then see rows freed a cycle late, which only delays a group, and grp_ready_o no
  // longer waits on a subtract behind the encoder's pointers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_free_q   <= '0;
      match_free_q <= '0;
    end else begin
      raw_free_q   <= raw_free_ptr_i;
      match_free_q <= match_free_ptr_i;
    end
  end

  // Block position counters
  logic [     GroupIdxW-1:0] grp_idx_q;
  logic [       BlkPosW-1:0] blk_bytes_q;
  logic [       TokCntW-1:0] blk_toks_q;
  logic [       BlkPosW-1:0] blk_bytes_d;
  logic [       TokCntW-1:0] blk_toks_d;

  // Gather the match starts of this group
  tok_t [MaxMatchStarts-1:0] new_toks;
  logic [MaxMatchStarts-1:0] new_valid;
  logic [               1:0] new_count;

  always_comb begin
    new_count = '0;
    for (int unsigned j = 0; j < MaxMatchStarts; j++) begin
      new_valid[j]         = grp_i.starts[j].valid;
      new_toks[j].start    = {grp_idx_q[GroupIdxW-2:0], grp_i.starts[j].lane};
      new_toks[j].len      = grp_i.starts[j].len;
      new_toks[j].distance = grp_i.starts[j].distance;
      new_count            = new_count + 2'(new_valid[j]);
    end
  end

  assign blk_bytes_d = blk_bytes_q + BlkPosW'(grp_i.nbytes);
  assign blk_toks_d  = blk_toks_q + TokCntW'(new_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_idx_q   <= '0;
      blk_bytes_q <= '0;
      blk_toks_q  <= '0;
    end else if (accept) begin
      if (blk_end) begin
        grp_idx_q   <= '0;
        blk_bytes_q <= '0;
        blk_toks_q  <= '0;
      end else begin
        grp_idx_q   <= grp_idx_q + 1'b1;
        blk_bytes_q <= blk_bytes_d;
        blk_toks_q  <= blk_toks_d;
      end
    end
  end

  // Raw ring staging row
  logic     [RowGroups-1:0][Lanes*8-1:0] raw_stage_q;
  logic     [RowGroups-1:0][Lanes*8-1:0] raw_row;
  logic                                  raw_wr_en;
  ecc_inj_t                              raw_inj_q;

  always_comb begin
    raw_row = raw_stage_q;
    if (has_bytes) begin
      raw_row[raw_slot_q] = grp_i.bytes;
    end
  end

  assign raw_wr_en = accept && ((has_bytes && (raw_slot_q == 2'(RowGroups - 1))) ||
                                (blk_end && ((raw_slot_q != '0) || has_bytes)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_slot_q   <= '0;
      raw_wr_ptr_q <= '0;
    end else if (raw_wr_en) begin
      raw_slot_q   <= '0;
      raw_wr_ptr_q <= raw_wr_ptr_q + 1'b1;
    end else if (accept && has_bytes) begin
      raw_slot_q <= raw_slot_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      raw_stage_q <= raw_row;
    end
  end

  // Hold an injection request until the next write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_inj_q <= '0;
    end else if (raw_wr_en) begin
      raw_inj_q <= raw_ecc_inj_i;
    end else begin
      raw_inj_q <= raw_inj_q | raw_ecc_inj_i;
    end
  end

  abz_ram_1r1w_ecc #(
      .DataW(RawRowW),
      .Depth(RawRingRows)
  ) u_raw_ring (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wr_en_i           (raw_wr_en),
      .wr_addr_i         (raw_wr_ptr_q[RawRingAddrW-1:0]),
      .wr_data_i         (raw_row),
      .inj_i             (raw_wr_en ? raw_inj_q : '0),
      .rd_en_i           (raw_rd_en_i),
      .rd_addr_i         (raw_rd_addr_i[RawRingAddrW-1:0]),
      .rd_data_o         (raw_rd_data_o),
      .rd_corrected_o    (raw_ecc_evt_o.corrected),
      .rd_uncorrectable_o(raw_ecc_evt_o.uncorrectable)
  );

  assign raw_rd_uncorr_o = raw_ecc_evt_o.uncorrectable;

  // Match ring staging
  tok_t     [RowTokens-2:0] tok_stage_q;
  logic     [          1:0] tok_fill_q;
  tok_t     [StageToks-1:0] tok_all;
  logic     [          2:0] tok_total;
  logic                     row_full;
  logic                     row_rest;
  tok_row_t                 full_row;
  tok_row_t                 rest_row;
  logic                     match_wr_en;
  tok_row_t                 match_wr_row;
  tok_row_t                 pend_row_q;
  ecc_inj_t                 match_inj_q;

  // Append the new starts behind the staged ones
  always_comb begin
    int unsigned fill;
    tok_all = '0;
    for (int unsigned i = 0; i < RowTokens - 1; i++) begin
      tok_all[i] = tok_stage_q[i];
    end
    fill = int'(tok_fill_q);
    for (int unsigned j = 0; j < MaxMatchStarts; j++) begin
      if (new_valid[j]) begin
        tok_all[fill] = new_toks[j];
        fill          = fill + 1;
      end
    end
    tok_total = 3'(tok_fill_q) + 3'(new_count);
    row_full  = (tok_total >= 3'(RowTokens));
    full_row  = tok_all[RowTokens-1:0];
    rest_row  = row_full ? tok_all[StageToks-1:RowTokens] : tok_all[RowTokens-1:0];
    row_rest  = blk_end && (row_full ? (tok_total != 3'(RowTokens)) : (tok_total != '0));
  end

  // Write the full row now and a block's last partial row in the next cycle
  always_comb begin
    match_wr_en  = 1'b0;
    match_wr_row = full_row;
    if (pend_valid_q) begin
      match_wr_en  = 1'b1;
      match_wr_row = pend_row_q;
    end else if (accept && row_full) begin
      match_wr_en = 1'b1;
    end else if (accept && row_rest) begin
      match_wr_en  = 1'b1;
      match_wr_row = rest_row;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_fill_q     <= '0;
      pend_valid_q   <= 1'b0;
      match_wr_ptr_q <= '0;
    end else begin
      if (match_wr_en) begin
        match_wr_ptr_q <= match_wr_ptr_q + 1'b1;
      end
      pend_valid_q <= accept && row_full && row_rest;
      if (accept) begin
        if (blk_end) begin
          tok_fill_q <= '0;
        end else begin
          tok_fill_q <= 2'(row_full ? tok_total - 3'(RowTokens) : tok_total);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      tok_stage_q <= rest_row[RowTokens-2:0];
      pend_row_q  <= rest_row;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_inj_q <= '0;
    end else if (match_wr_en) begin
      match_inj_q <= match_ecc_inj_i;
    end else begin
      match_inj_q <= match_inj_q | match_ecc_inj_i;
    end
  end

  abz_ram_1r1w_ecc #(
      .DataW($bits(tok_row_t)),
      .Depth(MatchRingRows)
  ) u_match_ring (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wr_en_i           (match_wr_en),
      .wr_addr_i         (match_wr_ptr_q[MatchRingAddrW-1:0]),
      .wr_data_i         (match_wr_row),
      .inj_i             (match_wr_en ? match_inj_q : '0),
      .rd_en_i           (match_rd_en_i),
      .rd_addr_i         (match_rd_addr_i[MatchRingAddrW-1:0]),
      .rd_data_o         (match_rd_data_o),
      .rd_corrected_o    (match_ecc_evt_o.corrected),
      .rd_uncorrectable_o(match_ecc_evt_o.uncorrectable)
  );

  assign match_rd_uncorr_o = match_ecc_evt_o.uncorrectable;

  // Symbol counts
  logic [Lanes-1:0] cnt_lit;

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      cnt_lit[i] = grp_i.lit_mask[i] && (i < int'(grp_i.nbytes));
    end
  end

  abz_tok_hist u_hist (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (init_done),
      .cnt_valid_i       (accept),
      .cnt_bank_i        (cnt_bank_q),
      .cnt_lit_i         (cnt_lit),
      .cnt_bytes_i       (grp_i.bytes),
      .cnt_match_i       (new_valid),
      .cnt_starts_i      (grp_i.starts),
      .rd_bank_i         (rd_bank_q),
      .hist_rd_en_i      (hist_rd_en_i),
      .hist_rd_ll_sym_i  (hist_rd_ll_sym_i),
      .hist_rd_dist_sym_i(hist_rd_dist_sym_i),
      .hist_rd_ll_cnt_o  (hist_rd_ll_cnt_o),
      .hist_rd_dist_cnt_o(hist_rd_dist_cnt_o),
      .hist_release_i    (hist_release_i)
  );

  // Bank ownership
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_bank_q   <= 1'b0;
      rd_bank_q    <= 1'b0;
      tree_owned_q <= '0;
    end else begin
      if (accept && blk_end) begin
        cnt_bank_q               <= !cnt_bank_q;
        tree_owned_q[cnt_bank_q] <= 1'b1;
      end
      if (hist_release_i) begin
        rd_bank_q               <= !rd_bank_q;
        tree_owned_q[rd_bank_q] <= 1'b0;
      end
    end
  end

  // Hand the block over once its last counts are written
  blk_info_t                blk_info;
  blk_info_t [BlkDelay-1:0] blk_dly_q;
  logic      [BlkDelay-1:0] blk_dly_valid_q;
  logic                     blk_fifo_ready;
  logic      [         1:0] blk_count;

  always_comb begin
    blk_info             = '0;
    blk_info.tag         = grp_i.tag;
    blk_info.hist_bank   = cnt_bank_q;
    blk_info.final_block = job_end;
    blk_info.err         = grp_i.err;
    blk_info.framing     = job_i.framing;
    blk_info.raw_len     = blk_bytes_d;
    blk_info.tokens      = blk_toks_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_dly_valid_q <= '0;
      blk_dly_q       <= '0;
    end else begin
      blk_dly_valid_q <= {blk_dly_valid_q[BlkDelay-2:0], accept && blk_end};
      blk_dly_q       <= {blk_dly_q[BlkDelay-2:0], blk_info};
    end
  end

  abz_fifo #(
      .T    (blk_info_t),
      .Depth(HistBanks)
  ) u_blk_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (blk_dly_valid_q[BlkDelay-1]),
      .in_ready_o (blk_fifo_ready),
      .in_data_i  (blk_dly_q[BlkDelay-1]),
      .out_valid_o(blk_valid_o),
      .out_ready_i(blk_ready_i),
      .out_data_o (blk_o),
      .count_o    (blk_count)
  );

  // Checks
  `ABZ_ASSERT_HANDSHAKE(BlkHandshake_A, blk_valid_o, blk_ready_i, blk_o)
  `ABZ_ASSERT_HANDSHAKE(GrpInHandshake_A, grp_valid_i, grp_ready_o, grp_i)
  `ABZ_ASSERT_HANDSHAKE(JobInHandshake_A, job_valid_i, job_ready_o, job_i)
  `ABZ_ASSERT(BlkFifoRoom_A, blk_dly_valid_q[BlkDelay-1] |-> blk_fifo_ready)
  `ABZ_ASSERT(BlkFifoBanks_A, blk_count <= 2'(HistBanks))
  `ABZ_ASSERT(GroupFull_A, accept && !job_end |-> grp_i.nbytes == (LaneW + 1)'(Lanes))
  `ABZ_ASSERT(GroupBytes_A, accept |-> grp_i.nbytes <= (LaneW + 1)'(Lanes))
  `ABZ_ASSERT(JobInfo_A, accept |-> job_valid_i)
  `ABZ_ASSERT(RawUsed_A, raw_used <= RawPtrW'(RawRingRows))
  `ABZ_ASSERT(MatchUsed_A, match_used <= MatchPtrW'(MatchRingRows))
  `ABZ_STATIC_ASSERT(RingRowsRange_A, RawRingRows >= 2 && RawRingRows <= RawRows)
  `ABZ_STATIC_ASSERT(RingRowsPower_A, RawRingRows == 2 ** $clog2(RawRingRows))
  `ABZ_ASSERT(BlockBytes_A, accept |-> blk_bytes_d <= BlkPosW'(BlockMaxBytes))
  `ABZ_ASSERT(BlockTokens_A, accept |-> blk_toks_d <= TokCntW'(BlockMaxTokens))
  `ABZ_ASSERT(HistReadOwned_A, hist_rd_en_i |-> tree_owned_q[rd_bank_q])
  `ABZ_ASSERT(HistReleaseOwned_A, hist_release_i |-> tree_owned_q[rd_bank_q])
  `ABZ_ASSERT(BlkBankOwned_A, blk_valid_o |-> tree_owned_q[blk_o.hist_bank])
  `ABZ_ASSERT(NoPendingTwice_A, pend_valid_q |-> !accept)
  `ABZ_ASSERT_KNOWN(GrpReadyKnown_A, grp_ready_o)
  `ABZ_ASSERT_KNOWN(BlkValidKnown_A, blk_valid_o)

endmodule
