// Match finder window lane

module abz_lz_window_lane
  import abz_pkg::*;
  import abz_lz_match_pkg::*;
#(
    parameter  int unsigned WindowSize = WindowBytes,
    parameter  int unsigned Lane       = 0,
    localparam int unsigned AddrBits   = $clog2(WindowSize),
    localparam int unsigned SlotBits   = AddrBits - LaneW,
    localparam int unsigned RowBits    = $clog2(WindowSize / (WinBanks * WinWordBytes))
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      adv_i,
    input  logic                                      read_valid_i,
    input  logic      [   AddrBits-1:0]               read_addr_i,
    input  logic      [    RowBits-1:0]               read_row_next_i,
    input  logic      [ MatchDistW-1:0]               read_distance_i,
    input  logic                                      deep_i,
    input  logic                                      walk_i,
    input  logic      [ WalkDepthW-1:0]               depth_i,
    input  logic      [      LinkW-1:0]               room_i,
    input  logic                                      write_i,
    input  logic      [   SlotBits-1:0]               write_slot_i,
    input  logic      [    Lanes*8-1:0]               write_group_i,
    input  logic      [Lanes*LinkW-1:0]               write_links_i,
    input  ecc_inj_t                                  inject_i,
    input  ecc_inj_t                                  link_inject_i,
    input  logic      [    Lanes*8-1:0]               compare_group_i,
    input  logic      [Lanes*LinkW-1:0]               compare_links_i,
    input  logic      [    CmpLenW-1:0]               limit_i,
    output lane_len_t                                 result_o,
    output logic                                      corrected_o,
    output logic                                      uncorrectable_o,
    output logic                                      walking_o,
    output logic                                      link_corrected_o,
    output logic                                      link_uncorrectable_o,
    input  logic                                      save_sel_i,
    input  logic      [    RowBits-1:0]               save_row_i,
    output logic      [   WinBanks-1:0][WinWordW-1:0] save_data_o,
    output logic      [   WinBanks-1:0]               save_corrected_o,
    output logic      [   WinBanks-1:0]               save_uncorrectable_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned BankDepth = WindowSize / (WinBanks * WinWordBytes);
  localparam int unsigned ByteCodeW = abz_secded_pkg::code_width(WinWordW);
  localparam int unsigned LinkCodeW = abz_secded_pkg::code_width(LinkW);
  localparam int unsigned WordW = ByteCodeW + Lanes * LinkCodeW;

  typedef struct packed {
    logic                  valid;
    logic [AddrBits-1:0]   addr;
    logic [AddrBits-1:0]   addr_up;
    logic [MatchDistW-1:0] distance;
    logic [MatchDistW:0]   back;
    logic [FetchWords-1:0] fwd_cur;
    logic [FetchWords-1:0] fwd_next;
  } lane_rd_t;

  lane_rd_t                                      rd_d;
  lane_rd_t                                      cmp_rd_q;
  lane_rd_t                                      walk_rd;
  logic      [      MatchDistW:0]                back;
  logic      [MatchDistW-LaneW:0]                back_words;
  logic      [       RowBits-1:0]                sel_row_next;
  logic      [      SlotBits-1:0]                first_word;
  logic      [       RowBits-1:0]                row;
  logic      [     ByteCodeW-1:0]                byte_code;
  logic      [         Lanes-1:0][LinkCodeW-1:0] link_code;
  logic      [         WordW-1:0]                wr_word;
  logic      [      WinBanks-1:0][    WordW-1:0] rd_word;
  logic      [      WinBanks-1:0][ WinWordW-1:0] rd_data;
  logic      [      WinBanks-1:0]                byte_corrected;
  logic      [      WinBanks-1:0]                byte_uncorrectable;
  logic      [      WinBanks-1:0]                rd_corrected;
  logic      [      WinBanks-1:0]                rd_uncorrectable;
  logic                                          rd_en;
  logic                                          rd_valid_q;
  logic      [    CmpBytes*8-1:0]                cur;
  lane_len_t                                     step;
  logic                                          whole;

  // Walk state of the group in the compare stage
  logic                                          deep_q;
  logic                                          walking_q;
  logic                                          step_q;
  logic      [    WalkDepthW-1:0]                step_num_q;
  logic      [    WalkDepthW-1:0]                depth_q;
  logic      [         LinkW-1:0]                room_q;
  lane_len_t                                     best_q;
  logic      [   WinBankSelW-1:0]                link_bank;
  logic      [         LaneW-1:0]                link_offset;
  logic      [     LinkCodeW-1:0]                link_code_rd;
  logic      [         LinkW-1:0]                link_ram;
  logic                                          link_sbe;
  logic                                          link_dbe;
  logic      [         LinkW-1:0]                link;
  logic                                          link_checked;
  logic                                          link_used;
  logic                                          go;
  logic                                          better;

  // Mark the fetched words that hold the group itself or the next, which are not in the RAM yet
  assign back       = (MatchDistW + 1)'(read_distance_i) + (MatchDistW + 1)'(Lanes - 1 - Lane);
  assign back_words = (MatchDistW - LaneW + 1)'(back >> LaneW);
  for (genvar word = 0; word < FetchWords; word++) begin : g_fwd
    assign rd_d.fwd_cur[word]  = (back_words == (MatchDistW - LaneW + 1)'(word));
    assign rd_d.fwd_next[word] = (back_words + 1'b1 == (MatchDistW - LaneW + 1)'(word));
  end

  assign rd_d.valid    = read_valid_i;
  assign rd_d.addr     = read_addr_i;
  assign rd_d.addr_up  = {read_row_next_i, read_addr_i[LaneW+WinBankSelW-1:0]};
  assign rd_d.distance = read_distance_i;
  assign rd_d.back     = back;

  // Split the copy in four word banks so three consecutive words come back. A walking lane reads
  // its next step in place of the group's own read.
  assign first_word    = walking_q ? walk_rd.addr[AddrBits-1:LaneW] : read_addr_i[AddrBits-1:LaneW];
  assign sel_row_next  = walking_q ? walk_rd.addr_up[AddrBits-1-:RowBits] : read_row_next_i;
  assign row           = first_word[SlotBits-1:WinBankSelW];
  assign rd_en         = adv_i || walking_q;

  // Encode the bytes and each link of the group once for all four banks
  abz_secded_enc #(
      .DataW(WinWordW)
  ) u_byte_enc (
      .data_i(write_group_i),
      .code_o(byte_code)
  );

  for (genvar slot = 0; slot < Lanes; slot++) begin : g_link_enc
    abz_secded_enc #(
        .DataW(LinkW)
    ) u_link_enc (
        .data_i(write_links_i[slot*LinkW+:LinkW]),
        .code_o(link_code[slot])
    );
  end

  // Flip one or two bits of the bytes, or of the first link, for an armed injection
  always_comb begin
    logic [LinkCodeW-1:0] first_link;
    first_link    = link_code[0];
    first_link[0] = first_link[0] ^ (link_inject_i.single || link_inject_i.dual);
    first_link[1] = first_link[1] ^ link_inject_i.dual;
    wr_word       = {link_code[Lanes-1:1], first_link, byte_code};
    wr_word[0]    = wr_word[0] ^ (inject_i.single || inject_i.dual);
    wr_word[1]    = wr_word[1] ^ inject_i.dual;
  end

  for (genvar bank = 0; bank < WinBanks; bank++) begin : g_bank
    logic [RowBits-1:0] rd_addr;
    logic               bank_wr;

    // Banks below the first word's bank hold the words of the next row
    if (bank == WinBanks - 1) begin : g_last
      assign rd_addr = row;
    end else begin : g_wrap
      assign rd_addr = (WinBankSelW'(bank) < first_word[WinBankSelW-1:0]) ? sel_row_next : row;
    end
    assign bank_wr = write_i && (write_slot_i[WinBankSelW-1:0] == WinBankSelW'(bank));

    abz_ram_1r1w #(
        .Width(WordW),
        .Depth(BankDepth)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (bank_wr),
        .wr_addr_i(write_slot_i[SlotBits-1:WinBankSelW]),
        .wr_data_i(wr_word),
        .rd_en_i  (rd_en),
        .rd_addr_i(save_sel_i ? save_row_i : rd_addr),
        .rd_data_o(rd_word[bank])
    );

    abz_secded_dec #(
        .DataW(WinWordW)
    ) u_byte_dec (
        .code_i         (rd_word[bank][ByteCodeW-1:0]),
        .data_o         (rd_data[bank]),
        .corrected_o    (byte_corrected[bank]),
        .uncorrectable_o(byte_uncorrectable[bank])
    );

    assign rd_corrected[bank]     = rd_valid_q && byte_corrected[bank];
    assign rd_uncorrectable[bank] = rd_valid_q && byte_uncorrectable[bank];
  end

  // Hand whole rows to the history save, which takes the read port while no group is compared.
  // Its row is a flop, so the select adds no gate to the candidate address path.
  assign save_data_o          = rd_data;
  assign save_corrected_o     = rd_corrected;
  assign save_uncorrectable_o = rd_uncorrectable;

  // Line up the compared group and its successor from this lane's first byte
  assign cur                  = (CmpBytes * 8)'({write_group_i, compare_group_i} >> (Lane * 8));

  // Compare the candidate with the group and its successor
  always_comb begin
    logic [FetchWords*WinWordW-1:0] fetch;
    logic [         CmpBytes*8-1:0] cand;
    logic [        WinBankSelW-1:0] first_bank;
    logic [              LaneW-1:0] offset;
    logic [            CmpLenW-1:0] limit;
    logic [           AddrBits-1:0] next_addr;
    logic [            RowBits-1:0] next_row_inc;
    logic [            CmpLenW-1:0] len;
    logic [           CmpBytes-1:0] same;
    logic [              CmpLenW:0] reach;
    corrected_o     = 1'b0;
    uncorrectable_o = 1'b0;
    first_bank      = cmp_rd_q.addr[LaneW+:WinBankSelW];
    offset          = cmp_rd_q.addr[LaneW-1:0];
    for (int word = 0; word < FetchWords; word++) begin
      if (cmp_rd_q.fwd_cur[word]) begin
        fetch[word*WinWordW+:WinWordW] = compare_group_i;
      end else if (cmp_rd_q.fwd_next[word]) begin
        fetch[word*WinWordW+:WinWordW] = write_group_i;
      end else begin
        fetch[word*WinWordW+:WinWordW] = rd_data[first_bank+WinBankSelW'(word)];
      end
    end
    cand  = fetch[offset*8+:CmpBytes*8];

    // A deep group compares only in the cycle after each of its reads
    limit = (cmp_rd_q.valid && (step_q || !deep_q)) ? limit_i : '0;

    // Count the equal bytes up to the first difference with a priority encoder
    whole = 1'b1;
    for (int idx = 0; idx < CmpBytes; idx++) begin
      same[idx] = (CmpLenW'(idx) < limit) && (cand[idx*8+:8] == cur[idx*8+:8]);
      if ((CmpLenW'(idx) < limit) && !same[idx]) begin
        whole = 1'b0;
      end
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
           && !cmp_rd_q.fwd_cur[word] && !cmp_rd_q.fwd_next[word];
      bank = first_bank + WinBankSelW'(word);
      if (used && rd_uncorrectable[bank]) begin
        uncorrectable_o = 1'b1;
      end
      if (used && rd_corrected[bank]) begin
        corrected_o = 1'b1;
      end
    end

    step.len          = len;
    step.distance     = cmp_rd_q.distance;
    next_addr         = cmp_rd_q.addr + AddrBits'(CmpBytes - Lane);
    next_row_inc      = next_addr[AddrBits-1-:RowBits] + 1'b1;
    step.next_addr    = WinAddrW'(next_addr);
    step.next_row_inc = WinBankAddrW'(next_row_inc);
  end

  // Pick the candidate's link from the first word, or from the compared group when the
  // candidate lies in it, which only a 16-bit position wrap can give
  assign link_bank    = cmp_rd_q.addr[LaneW+:WinBankSelW];
  assign link_offset  = cmp_rd_q.addr[LaneW-1:0];
  assign link_code_rd = rd_word[link_bank][ByteCodeW+link_offset*LinkCodeW+:LinkCodeW];
  assign link_checked = !cmp_rd_q.fwd_cur[0];
  assign link         = link_checked ? link_ram : compare_links_i[link_offset*LinkW+:LinkW];

  abz_secded_dec #(
      .DataW(LinkW)
  ) u_link_dec (
      .code_i         (link_code_rd),
      .data_o         (link_ram),
      .corrected_o    (link_sbe),
      .uncorrectable_o(link_dbe)
  );

  // Follow the link to the next candidate
  always_comb begin
    logic [MatchDistW-LaneW:0] words;
    walk_rd          = cmp_rd_q;
    walk_rd.addr     = cmp_rd_q.addr - AddrBits'(link);
    walk_rd.addr_up  = cmp_rd_q.addr_up - AddrBits'(link);
    walk_rd.distance = cmp_rd_q.distance + MatchDistW'(link);
    walk_rd.back     = cmp_rd_q.back + (MatchDistW + 1)'(link);
    words            = (MatchDistW - LaneW + 1)'(walk_rd.back >> LaneW);
    for (int word = 0; word < FetchWords; word++) begin
      walk_rd.fwd_cur[word]  = (words == (MatchDistW - LaneW + 1)'(word));
      walk_rd.fwd_next[word] = (words + 1'b1 == (MatchDistW - LaneW + 1)'(word));
    end

    // Stop at the depth, at a compare that reaches the bound or meets an uncorrectable word, at
    // a missing or uncorrectable link, or past the reachable distance
    link_used = walking_q && (step_num_q != depth_q) && !(cmp_rd_q.valid && whole)
              && !uncorrectable_o;
    go = link_used && (link != '0) && !(link_checked && link_dbe)
       && (walk_rd.distance <= MatchDistW'(room_q));
    walk_rd.valid = go;
  end

  assign link_corrected_o = link_used && link_checked && link_sbe;
  assign link_uncorrectable_o = link_used && link_checked && link_dbe;

  // Keep the longest candidate of the walk, the nearest on a tie. A continuation read is taken
  // as it is.
  assign better = step_q && (!walking_q
                || (cmp_rd_q.valid && !uncorrectable_o && (step.len > best_q.len)));

  assign result_o = (deep_q && !better) ? best_q : step;
  assign walking_o = walking_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_rd_q   <= '0;
      rd_valid_q <= 1'b0;
      deep_q     <= 1'b0;
      walking_q  <= 1'b0;
      step_q     <= 1'b0;
      step_num_q <= '0;
      depth_q    <= '0;
      room_q     <= '0;
      best_q     <= '0;
    end else begin
      rd_valid_q <= rd_en;
      if (adv_i) begin
        cmp_rd_q   <= rd_d;
        deep_q     <= deep_i;
        walking_q  <= walk_i;
        step_q     <= read_valid_i || walk_i;
        step_num_q <= WalkDepthW'(1);
        depth_q    <= depth_i;
        room_q     <= room_i;
        best_q     <= '0;
      end else begin
        if (walking_q) begin
          cmp_rd_q   <= walk_rd;
          walking_q  <= go;
          step_num_q <= step_num_q + 1'b1;
        end
        step_q <= walking_q && go;
        if (better) begin
          best_q <= step;
        end
      end
    end
  end

  `ABZ_ASSERT(LenBound_A, result_o.len <= CmpLenW'(CmpBytes - Lane))
  `ABZ_ASSERT(SaveNotWithCompare_A, save_sel_i |-> !read_valid_i)
  `ABZ_ASSERT(WalkHoldsPipeline_A, walking_q |-> !adv_i && !write_i && !save_sel_i)
  `ABZ_ASSERT(WalkWithinDepth_A, walking_q |-> step_num_q >= 1 && step_num_q <= depth_q)
  `ABZ_ASSERT(WalkDeepOnly_A, walking_q |-> deep_q)
  `ABZ_ASSERT(WalkDistance_A,
              walking_q |-> cmp_rd_q.distance != '0 && cmp_rd_q.distance <= MatchDistW'(room_q))
  `ABZ_ASSERT(BestDistance_A,
              deep_q && best_q.len != '0
              |-> best_q.distance != '0 && best_q.distance <= MatchDistW'(DeepMaxDist))
  `ABZ_ASSERT(RoomBound_A, deep_q |-> room_q <= LinkW'(DeepMaxDist))
  `ABZ_COVER(WalkAtDepth_C, walking_q && step_num_q == depth_q)
  `ABZ_COVER(WalkLaterWins_C, walking_q && step_num_q > 1 && better)
  `ABZ_COVER(WalkFollowsTagMiss_C, walking_q && step_num_q == 1 && !cmp_rd_q.valid && go)
  `ABZ_COVER(WalkReachesBound_C, walking_q && cmp_rd_q.valid && whole && step_num_q > 1)
  `ABZ_COVER(WalkPastRoom_C, link_used && link != '0 && !go && !(link_checked && link_dbe))

endmodule
