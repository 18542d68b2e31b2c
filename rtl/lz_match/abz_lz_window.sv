// Match finder window and compare

module abz_lz_window
  import abz_pkg::*;
  import abz_lz_match_pkg::*;
#(
    parameter int unsigned WindowSize = WindowBytes
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   adv_i,
    // Each stage reads a few fields of the shared control word
    /* verilator lint_off UNUSEDSIGNAL */
    input  lz_ctl_t                wrd_ctl_i,
    input  lz_ctl_t                cmp_ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lane_cand_t [Lanes-1:0] cand_i,
    input  cont_req_t              cont_i,
    input  logic                   cmp_cut_i,
    input  ecc_inj_t               inj_i,
    output lane_len_t  [Lanes-1:0] len_o,
    output logic                   cont_o,
    output logic                   ecc_err_o,
    output ecc_evt_t               evt_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned AddrBits = $clog2(WindowSize);
  localparam int unsigned SlotBits = AddrBits - LaneW;
  localparam int unsigned BankDepth = WindowSize / (WinBanks * WinWordBytes);
  localparam int unsigned BankAddrBits = $clog2(BankDepth);

  typedef struct packed {
    logic                  valid;
    logic [AddrBits-1:0]   addr;
    logic [MatchDistW-1:0] distance;
    logic [FetchWords-1:0] fwd_cur;
    logic [FetchWords-1:0] fwd_next;
  } lane_rd_t;

  typedef struct packed {
    lane_len_t [Lanes-1:0] lens;
    logic                  cont;
    logic                  ecc_err;
  } cmp_res_t;

  lane_rd_t [    Lanes-1:0]                             rd_d;
  lane_rd_t [    Lanes-1:0]                             cmp_rd_q;
  logic                                                 cmp_cont_q;
  logic     [MatchLenW-1:0]                             cmp_rem_q;
  logic                                                 fresh_q;
  cmp_res_t                                             res_d;
  cmp_res_t                                             res_hold_q;
  cmp_res_t                                             res_now;
  cmp_res_t                                             sel_res_q;
  logic                                                 res_sbe;
  logic                                                 res_dbe;
  logic                                                 wr_en;
  logic                                                 inj_armed_q;
  ecc_inj_t                                             inj_kind_q;

  logic     [    Lanes-1:0][WinBanks-1:0][WinWordW-1:0] rd_data;
  logic     [    Lanes-1:0][WinBanks-1:0]               rd_corrected;
  logic     [    Lanes-1:0][WinBanks-1:0]               rd_uncorrectable;

  // Form each lane's read address, lane 0 taking the continuation when scheduled
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_rd_addr
    if (lane == 0) begin : g_cont
      assign rd_d[lane].valid = wrd_ctl_i.valid && (cont_i.valid || cand_i[lane].valid);
      assign rd_d[lane].addr = cont_i.valid ? cont_i.addr[AddrBits-1:0]
          : {wrd_ctl_i.base[SlotBits-1:0], {LaneW{1'b0}}} + cand_i[lane].pos[AddrBits-1:0];
      assign rd_d[lane].distance = cont_i.valid ? cont_i.distance : cand_i[lane].distance;
    end else begin : g_own
      assign rd_d[lane].valid = wrd_ctl_i.valid && cand_i[lane].valid;
      assign rd_d[lane].addr = {wrd_ctl_i.base[SlotBits-1:0], {LaneW{1'b0}}}
                             + cand_i[lane].pos[AddrBits-1:0];
      assign rd_d[lane].distance = cand_i[lane].distance;
    end

    // Mark the fetched words that hold this group or the next, which are not in the RAM yet
    logic [      MatchDistW:0] back;
    logic [MatchDistW-LaneW:0] back_words;

    assign back = (MatchDistW + 1)'(rd_d[lane].distance) + (MatchDistW + 1)'(Lanes - 1 - lane);
    assign back_words = (MatchDistW - LaneW + 1)'(back >> LaneW);
    for (genvar word = 0; word < FetchWords; word++) begin : g_fwd
      assign rd_d[lane].fwd_cur[word]  = (back_words == (MatchDistW - LaneW + 1)'(word));
      assign rd_d[lane].fwd_next[word] = (back_words + 1'b1 == (MatchDistW - LaneW + 1)'(word));
    end
  end

  // Write each group in the cycle of its own reads. A read of the slot being written returns the
  // old word, which is the oldest group of the window.
  assign wr_en = adv_i && wrd_ctl_i.valid;

  // One copy per lane, each split in four word banks so three consecutive words come back
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_copy
    logic [    SlotBits-1:0] word;
    logic [BankAddrBits-1:0] row;
    logic [BankAddrBits-1:0] row_inc;

    assign word = rd_d[lane].addr[AddrBits-1:LaneW];
    assign row  = word[SlotBits-1:WinBankSelW];

    // Take the continuation's next row precomputed, to keep the increment off the selection path
    if (lane == 0) begin : g_cont_row
      assign row_inc = cont_i.valid ? cont_i.row_inc[BankAddrBits-1:0] : row + 1'b1;
    end else begin : g_own_row
      assign row_inc = row + 1'b1;
    end

    for (genvar bank = 0; bank < WinBanks; bank++) begin : g_bank
      logic [BankAddrBits-1:0] rd_addr;
      logic                    bank_wr;

      // Banks below the first word's bank hold the words of the next row
      if (bank == WinBanks - 1) begin : g_last
        assign rd_addr = row;
      end else begin : g_wrap
        assign rd_addr = (WinBankSelW'(bank) < word[WinBankSelW-1:0]) ? row_inc : row;
      end
      assign bank_wr = wr_en && (wrd_ctl_i.slot[WinBankSelW-1:0] == WinBankSelW'(bank));

      abz_ram_1r1w_ecc #(
          .DataW(WinWordW),
          .Depth(BankDepth)
      ) u_ram (
          .clk_i             (clk_i),
          .rst_ni            (rst_ni),
          .wr_en_i           (bank_wr),
          .wr_addr_i         (wrd_ctl_i.slot[SlotBits-1:WinBankSelW]),
          .wr_data_i         (wrd_ctl_i.bytes),
          .inj_i             ((bank_wr && inj_armed_q) ? inj_kind_q : '0),
          .rd_en_i           (adv_i),
          .rd_addr_i         (rd_addr),
          .rd_data_o         (rd_data[lane][bank]),
          .rd_corrected_o    (rd_corrected[lane][bank]),
          .rd_uncorrectable_o(rd_uncorrectable[lane][bank])
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_rd_q   <= '0;
      cmp_cont_q <= 1'b0;
      cmp_rem_q  <= '0;
      fresh_q    <= 1'b0;
    end else begin
      fresh_q <= adv_i;
      if (adv_i) begin
        cmp_rd_q   <= rd_d;
        cmp_cont_q <= wrd_ctl_i.valid && cont_i.valid;
        cmp_rem_q  <= cont_i.rem;
      end
    end
  end

  // Compare each candidate with the group and its successor
  always_comb begin
    logic [3*Lanes*8-1:0] cur;
    logic [    LaneW+1:0] span;
    res_d = '0;
    res_d.cont = cmp_cont_q;
    res_sbe = 1'b0;
    res_dbe = 1'b0;
    cur = {{(Lanes * 8) {1'b0}}, wrd_ctl_i.bytes, cmp_ctl_i.bytes};
    span       = cmp_cut_i ? (LaneW + 2)'(cmp_ctl_i.nbytes)
               : (LaneW + 2)'(Lanes) + (LaneW + 2)'(wrd_ctl_i.nbytes);
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [FetchWords*WinWordW-1:0] fetch;
      logic [         CmpBytes*8-1:0] cand;
      logic [        WinBankSelW-1:0] first_bank;
      logic [              LaneW-1:0] offset;
      logic [            CmpLenW-1:0] limit;
      logic [           AddrBits-1:0] next_addr;
      logic [       BankAddrBits-1:0] next_row_inc;
      logic [            CmpLenW-1:0] len;
      logic [           CmpBytes-1:0] same;
      logic [              CmpLenW:0] reach;
      first_bank = cmp_rd_q[lane].addr[LaneW+:WinBankSelW];
      offset     = cmp_rd_q[lane].addr[LaneW-1:0];
      for (int word = 0; word < FetchWords; word++) begin
        if (cmp_rd_q[lane].fwd_cur[word]) begin
          fetch[word*WinWordW+:WinWordW] = cmp_ctl_i.bytes;
        end else if (cmp_rd_q[lane].fwd_next[word]) begin
          fetch[word*WinWordW+:WinWordW] = wrd_ctl_i.bytes;
        end else begin
          fetch[word*WinWordW+:WinWordW] = rd_data[lane][first_bank+WinBankSelW'(word)];
        end
      end
      cand  = fetch[offset*8+:CmpBytes*8];

      // Bound the compare by the block or job end and, for a continuation, by 258 bytes
      limit = (span > (LaneW + 2)'(lane)) ? CmpLenW'(span - (LaneW + 2)'(lane)) : '0;
      if (lane == 0 && cmp_cont_q && (MatchLenW'(limit) > cmp_rem_q)) begin
        limit = CmpLenW'(cmp_rem_q);
      end
      if (!cmp_rd_q[lane].valid || !cmp_ctl_i.valid || (cmp_ctl_i.err != ErrNone)) begin
        limit = '0;
      end

      // Count the equal bytes up to the first difference with a priority encoder
      for (int idx = 0; idx < CmpBytes; idx++) begin
        same[idx] = (CmpLenW'(idx) < limit) && (cand[idx*8+:8] == cur[(lane+idx)*8+:8]);
      end
      len = CmpLenW'(CmpBytes);
      for (int idx = CmpBytes - 1; idx >= 0; idx--) begin
        if (!same[idx]) begin
          len = CmpLenW'(idx);
        end
      end

      // Count ECC results only for words that hold compared bytes
      reach = (CmpLenW + 1)'(offset) + (CmpLenW + 1)'(limit);
      for (int word = 0; word < FetchWords; word++) begin
        logic                   used;
        logic [WinBankSelW-1:0] bank;
        used = (limit != '0) && (reach > (CmpLenW + 1)'(word * WinWordBytes))
             && !cmp_rd_q[lane].fwd_cur[word] && !cmp_rd_q[lane].fwd_next[word];
        bank = first_bank + WinBankSelW'(word);
        if (used && rd_uncorrectable[lane][bank]) begin
          res_dbe = 1'b1;
        end
        if (used && rd_corrected[lane][bank]) begin
          res_sbe = 1'b1;
        end
      end

      res_d.lens[lane].len          = len;
      res_d.lens[lane].distance     = cmp_rd_q[lane].distance;
      next_addr                     = cmp_rd_q[lane].addr + AddrBits'(CmpBytes - lane);
      next_row_inc                  = next_addr[AddrBits-1-:BankAddrBits] + 1'b1;
      res_d.lens[lane].next_addr    = WinAddrW'(next_addr);
      res_d.lens[lane].next_row_inc = WinBankAddrW'(next_row_inc);
    end
    res_d.ecc_err = res_dbe;
  end

  // Keep the result of the fresh read while the pipeline is stalled
  assign res_now = fresh_q ? res_d : res_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_hold_q <= '0;
      sel_res_q  <= '0;
    end else begin
      res_hold_q <= res_now;
      if (adv_i) begin
        sel_res_q <= res_now;
      end
    end
  end

  assign len_o     = sel_res_q.lens;
  assign cont_o    = sel_res_q.cont;
  assign ecc_err_o = sel_res_q.ecc_err;

  // Apply an armed injection to the next group written, in every copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_armed_q <= 1'b0;
      inj_kind_q  <= '0;
    end else if (inj_i.single || inj_i.dual) begin
      inj_armed_q <= 1'b1;
      inj_kind_q  <= inj_i;
    end else if (wr_en) begin
      inj_armed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o <= '0;
    end else begin
      evt_o.corrected     <= fresh_q && cmp_ctl_i.valid && res_sbe;
      evt_o.uncorrectable <= fresh_q && cmp_ctl_i.valid && res_dbe;
    end
  end

  `ABZ_ASSERT(LenBound_A, fresh_q |-> res_d.lens[Lanes-1].len <= CmpLenW'(CmpBytes - Lanes + 1))
  `ABZ_ASSERT(ContOnValid_A, cont_i.valid |-> wrd_ctl_i.valid)

endmodule
