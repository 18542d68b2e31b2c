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
  lane_hash_t [      Lanes-1:0]            hash_d;
  lane_hash_t [      Lanes-1:0]            hash_q;
  logic                                    deep_q;
  logic       [      Lanes-1:0]            eligible;
  logic       [      Lanes-1:0]            served;
  logic       [      Lanes-1:0]            deep_served;
  logic       [      Lanes-1:0][Lanes-1:0] same_bank;
  logic       [      Lanes-1:0][Lanes-1:0] same_row;
  logic       [      Lanes-1:0]            row_first;
  logic       [      Lanes-1:0][LaneW-1:0] first_pass;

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
      deep_q <= 1'b0;
    end else if (adv_i) begin
      hash_q <= hash_d;
      deep_q <= hash_ctl_i.valid && (hash_ctl_i.effort != '0);
    end
  end

  // Pair the lanes that share a bank, and those that share a row
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      eligible[lane] = hash_q[lane].eligible;
      for (int other = 0; other < Lanes; other++) begin
        same_bank[lane][other] = hash_q[lane].eligible && hash_q[other].eligible
                               && (hash_q[lane].bank == hash_q[other].bank);
        same_row[lane][other]  = same_bank[lane][other] && (hash_q[lane].row == hash_q[other].row);
      end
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
    end
  end

  // Number the rows of each bank in lane order. A deep group serves the rows numbered k in its
  // pass k, so pass 0 holds exactly the lanes that a fast group serves.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      row_first[lane]  = eligible[lane];
      first_pass[lane] = '0;
      for (int lower = 0; lower < lane; lower++) begin
        if (same_row[lane][lower]) row_first[lane] = 1'b0;
      end
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int lower = 0; lower < lane; lower++) begin
        if (row_first[lower] && same_bank[lane][lower]) first_pass[lane] = first_pass[lane] + 1'b1;
      end
    end
  end

  assign deep_served = deep_q ? eligible : served;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_req_o[lane]        = '0;
      lane_req_o[lane].served = deep_served[lane];
      lane_req_o[lane].bank   = BankW'(hash_q[lane].bank);
      lane_req_o[lane].row    = RowW'(hash_q[lane].row);
      lane_req_o[lane].tag    = hash_q[lane].tag;
      lane_req_o[lane].ins    = deep_served[lane];

      // Take the pass of the lowest lane of the row
      for (int lower = lane; lower >= 0; lower--) begin
        if (deep_q && same_row[lane][lower]) lane_req_o[lane].pass = first_pass[lower];
      end

      // Insert the highest lane of each row, and give every lane the distance to the next lower
      // lane of its row
      for (int higher = lane + 1; higher < Lanes; higher++) begin
        if (same_row[lane][higher] && deep_served[higher]) lane_req_o[lane].ins = 1'b0;
      end
      for (int lower = 0; lower < lane; lower++) begin
        if (same_row[lane][lower]) lane_req_o[lane].lower_dist = LaneW'(lane - lower);
      end
    end
  end

  // Give each bank the row of its first pass
  always_comb begin
    for (int bank = 0; bank < TableBanks; bank++) begin
      bank_req_o[bank] = '0;
      for (int lane = Lanes - 1; lane >= 0; lane--) begin
        if (served[lane] && (hash_q[lane].bank == BankBits'(bank))) begin
          bank_req_o[bank].used = 1'b1;
          bank_req_o[bank].row  = RowW'(hash_q[lane].row);
        end
      end
    end
  end

  `ABZ_ASSERT(ServedEligible_A, (served & ~eligible) == '0)
  `ABZ_ASSERT(LaneZeroServed_A, hash_q[0].eligible |-> served[0])
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_pass_checks
    `ABZ_ASSERT(FastOnePass_A, !deep_q |-> lane_req_o[lane].pass == '0)
    `ABZ_ASSERT(DeepFirstPassServed_A,
                deep_q && eligible[lane] |-> (lane_req_o[lane].pass == '0) == served[lane])
    for (genvar other = 0; other < Lanes; other++) begin : g_pair
      if (other != lane) begin : g_other
        `ABZ_ASSERT(PassOneRowPerBank_A,
                    deep_q && same_bank[lane][other]
                    && (lane_req_o[lane].pass == lane_req_o[other].pass) |-> same_row[lane][other])
      end
    end
  end

endmodule
