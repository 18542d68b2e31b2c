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
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     adv_i,
    input  logic                                     read_valid_i,
    input  logic      [  AddrBits-1:0]               read_addr_i,
    input  logic      [   RowBits-1:0]               read_row_next_i,
    input  logic      [MatchDistW-1:0]               read_distance_i,
    input  logic                                     write_i,
    input  logic      [  SlotBits-1:0]               write_slot_i,
    input  logic      [   Lanes*8-1:0]               write_group_i,
    input  ecc_inj_t                                 inject_i,
    input  logic      [   Lanes*8-1:0]               compare_group_i,
    input  logic      [   CmpLenW-1:0]               limit_i,
    output lane_len_t                                result_o,
    output logic                                     corrected_o,
    output logic                                     uncorrectable_o,
    input  logic                                     save_sel_i,
    input  logic      [   RowBits-1:0]               save_row_i,
    output logic      [  WinBanks-1:0][WinWordW-1:0] save_data_o,
    output logic      [  WinBanks-1:0]               save_corrected_o,
    output logic      [  WinBanks-1:0]               save_uncorrectable_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned BankDepth = WindowSize / (WinBanks * WinWordBytes);

  typedef struct packed {
    logic                  valid;
    logic [AddrBits-1:0]   addr;
    logic [MatchDistW-1:0] distance;
    logic [FetchWords-1:0] fwd_cur;
    logic [FetchWords-1:0] fwd_next;
  } lane_rd_t;

  lane_rd_t                                    rd_d;
  lane_rd_t                                    cmp_rd_q;
  logic     [      MatchDistW:0]               back;
  logic     [MatchDistW-LaneW:0]               back_words;
  logic     [      SlotBits-1:0]               first_word;
  logic     [       RowBits-1:0]               row;
  logic     [      WinBanks-1:0][WinWordW-1:0] rd_data;
  logic     [      WinBanks-1:0]               rd_corrected;
  logic     [      WinBanks-1:0]               rd_uncorrectable;
  logic     [    CmpBytes*8-1:0]               cur;

  // Mark the fetched words that hold the group itself or the next, which are not in the RAM yet
  assign back       = (MatchDistW + 1)'(read_distance_i) + (MatchDistW + 1)'(Lanes - 1 - Lane);
  assign back_words = (MatchDistW - LaneW + 1)'(back >> LaneW);
  for (genvar word = 0; word < FetchWords; word++) begin : g_fwd
    assign rd_d.fwd_cur[word]  = (back_words == (MatchDistW - LaneW + 1)'(word));
    assign rd_d.fwd_next[word] = (back_words + 1'b1 == (MatchDistW - LaneW + 1)'(word));
  end

  assign rd_d.valid    = read_valid_i;
  assign rd_d.addr     = read_addr_i;
  assign rd_d.distance = read_distance_i;

  // Split the copy in four word banks so three consecutive words come back
  assign first_word    = read_addr_i[AddrBits-1:LaneW];
  assign row           = first_word[SlotBits-1:WinBankSelW];

  for (genvar bank = 0; bank < WinBanks; bank++) begin : g_bank
    logic [RowBits-1:0] rd_addr;
    logic               bank_wr;

    // Banks below the first word's bank hold the words of the next row
    if (bank == WinBanks - 1) begin : g_last
      assign rd_addr = row;
    end else begin : g_wrap
      assign rd_addr = (WinBankSelW'(bank) < first_word[WinBankSelW-1:0]) ? read_row_next_i : row;
    end
    assign bank_wr = write_i && (write_slot_i[WinBankSelW-1:0] == WinBankSelW'(bank));

    abz_ram_1r1w_ecc #(
        .DataW(WinWordW),
        .Depth(BankDepth)
    ) u_ram (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .wr_en_i           (bank_wr),
        .wr_addr_i         (write_slot_i[SlotBits-1:WinBankSelW]),
        .wr_data_i         (write_group_i),
        .inj_i             (bank_wr ? inject_i : '0),
        .rd_en_i           (adv_i),
        .rd_addr_i         (save_sel_i ? save_row_i : rd_addr),
        .rd_data_o         (rd_data[bank]),
        .rd_corrected_o    (rd_corrected[bank]),
        .rd_uncorrectable_o(rd_uncorrectable[bank])
    );
  end

  // Hand whole rows to the history save, which takes the read port while no group is compared.
  // Its row is a flop, so the select adds no gate to the candidate address path.
  assign save_data_o          = rd_data;
  assign save_corrected_o     = rd_corrected;
  assign save_uncorrectable_o = rd_uncorrectable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_rd_q <= '0;
    end else if (adv_i) begin
      cmp_rd_q <= rd_d;
    end
  end

  // Line up the compared group and its successor from this lane's first byte
  assign cur = (CmpBytes * 8)'({write_group_i, compare_group_i} >> (Lane * 8));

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
    limit = cmp_rd_q.valid ? limit_i : '0;

    // Count the equal bytes up to the first difference with a priority encoder
    for (int idx = 0; idx < CmpBytes; idx++) begin
      same[idx] = (CmpLenW'(idx) < limit) && (cand[idx*8+:8] == cur[idx*8+:8]);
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

    result_o.len          = len;
    result_o.distance     = cmp_rd_q.distance;
    next_addr             = cmp_rd_q.addr + AddrBits'(CmpBytes - Lane);
    next_row_inc          = next_addr[AddrBits-1-:RowBits] + 1'b1;
    result_o.next_addr    = WinAddrW'(next_addr);
    result_o.next_row_inc = WinBankAddrW'(next_row_inc);
  end

  `ABZ_ASSERT(LenBound_A, result_o.len <= CmpLenW'(CmpBytes - Lane))
  `ABZ_ASSERT(SaveNotWithCompare_A, save_sel_i |-> !read_valid_i)

endmodule
