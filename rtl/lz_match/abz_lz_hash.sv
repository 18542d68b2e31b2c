// Match finder hash and bank arbiter

module abz_lz_hash
  import abz_pkg::*;
  import abz_lz_match_pkg::*;
#(
    parameter int unsigned TableBanks = HashBanks,
    parameter int unsigned TableRows  = HashRows
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       adv_i,
    // Each stage reads a few fields of the shared control word
    /* verilator lint_off UNUSEDSIGNAL */
    input  lz_ctl_t                    hash_ctl_i,
    input  lz_ctl_t                    next_ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output lane_req_t [     Lanes-1:0] lane_req_o,
    output bank_req_t [TableBanks-1:0] bank_req_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned BankBits = $clog2(TableBanks);
  localparam int unsigned RowBits = $clog2(TableRows);
  localparam int unsigned HashBits = HashTagW + RowBits + BankBits;

  typedef struct packed {
    logic                eligible;
    logic [BankBits-1:0] bank;
    logic [RowBits-1:0]  row;
    logic [HashTagW-1:0] tag;
  } lane_hash_t;

  logic       [(Lanes+3)*8-1:0] span;
  logic       [      LaneW+1:0] avail;
  logic       [      Lanes-1:0] live_lanes;
  lane_hash_t [      Lanes-1:0] hash_d;
  lane_hash_t [      Lanes-1:0] hash_q;
  logic       [      Lanes-1:0] served;

  // Hash four bytes from every lane, reaching into the next group
  assign span = {next_ctl_i.bytes[23:0], hash_ctl_i.bytes};
  assign avail = (LaneW + 2)'(hash_ctl_i.nbytes)
               + (hash_ctl_i.last ? '0 : (LaneW + 2)'(next_ctl_i.nbytes));
  assign live_lanes = {Lanes{1'b1}} << hash_ctl_i.pad;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_hash
    logic [        31:0] word;
    logic [HashBits-1:0] upper;

    assign word = span[lane*8+:32];
    assign upper = HashBits'((word * HashMult) >> (32 - HashBits));

    assign hash_d[lane].eligible = hash_ctl_i.valid && (hash_ctl_i.err == ErrNone)
                                 && ((LaneW + 2)'(lane + 4) <= avail)
                                 && live_lanes[lane];
    assign hash_d[lane].bank = upper[HashTagW+RowBits+:BankBits];
    assign hash_d[lane].row = upper[HashTagW+:RowBits];
    assign hash_d[lane].tag = upper[HashTagW-1:0] ^ word[31-:HashTagW];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_q <= '0;
    end else if (adv_i) begin
      hash_q <= hash_d;
    end
  end

  // Serve a lane when the lowest lane on its bank asks for the same row
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic claimed;
      claimed      = 1'b0;
      served[lane] = hash_q[lane].eligible;
      for (int lower = 0; lower < lane; lower++) begin
        if (!claimed && hash_q[lower].eligible && (hash_q[lower].bank == hash_q[lane].bank)) begin
          claimed      = 1'b1;
          served[lane] = hash_q[lane].eligible && (hash_q[lower].row == hash_q[lane].row);
        end
      end
      lane_req_o[lane].served = served[lane];
      lane_req_o[lane].bank   = BankW'(hash_q[lane].bank);
      lane_req_o[lane].tag    = hash_q[lane].tag;
    end
  end

  // Give each bank its row and the highest served lane as the insert
  always_comb begin
    for (int bank = 0; bank < TableBanks; bank++) begin
      bank_req_o[bank] = '0;
      for (int lane = Lanes - 1; lane >= 0; lane--) begin
        if (served[lane] && (hash_q[lane].bank == BankBits'(bank))) begin
          if (!bank_req_o[bank].used) begin
            bank_req_o[bank].ins_lane = LaneW'(lane);
            bank_req_o[bank].ins_tag  = hash_q[lane].tag;
          end
          bank_req_o[bank].used = 1'b1;
          bank_req_o[bank].row  = RowW'(hash_q[lane].row);
        end
      end
    end
  end

  `ABZ_ASSERT(
      ServedEligible_A,
      (served & ~{hash_q[7].eligible, hash_q[6].eligible, hash_q[5].eligible, hash_q[4].eligible, hash_q[3].eligible, hash_q[2].eligible, hash_q[1].eligible, hash_q[0].eligible}) == '0)
  `ABZ_ASSERT(LaneZeroServed_A, hash_q[0].eligible |-> served[0])

endmodule
