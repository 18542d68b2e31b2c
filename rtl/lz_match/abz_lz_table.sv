// Match finder hash banks

module abz_lz_table
  import abz_pkg::*;
  import abz_lz_match_pkg::*;
#(
    parameter int unsigned TableBanks = HashBanks,
    parameter int unsigned TableRows  = HashRows,
    parameter int unsigned WindowSize = WindowBytes
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        adv_i,
    // Each stage reads a few fields of the shared control word
    /* verilator lint_off UNUSEDSIGNAL */
    input  lz_ctl_t                     arb_ctl_i,
    input  lz_ctl_t                     ram_ctl_i,
    input  lz_ctl_t                     cand_ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lane_req_t  [     Lanes-1:0] lane_req_i,
    input  bank_req_t  [TableBanks-1:0] bank_req_i,
    input  ecc_inj_t                    inj_i,
    output lane_cand_t [     Lanes-1:0] cand_o,
    output ecc_evt_t                    evt_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned BankBits = $clog2(TableBanks);
  localparam int unsigned RowBits = $clog2(TableRows);
  localparam int unsigned AddrBits = $clog2(WindowSize);

  typedef struct packed {
    logic               valid;
    logic [JobSeqW-1:0] job;
    logic [RowW-1:0]    row;
    hash_row_t          data;
  } fwd_t;

  // Keep the row-valid flags in flops, because a job start clears all of them in one cycle
  logic       [ TableRows-1:0] row_valid_q      [TableBanks];
  logic       [   JobSeqW-1:0] epoch_q;
  logic                        clear;
  logic       [TableBanks-1:0] flag_set;

  lane_req_t  [     Lanes-1:0] ram_lane_q;
  bank_req_t  [TableBanks-1:0] ram_bank_q;
  lane_req_t  [     Lanes-1:0] cand_lane_q;
  bank_req_t  [TableBanks-1:0] cand_bank_q;
  logic       [TableBanks-1:0] cand_flag_q;
  logic       [TableBanks-1:0] cand_hit1_q;
  logic       [TableBanks-1:0] cand_hit2_q;
  logic       [TableBanks-1:0] hit1_d;
  logic       [TableBanks-1:0] hit2_d;
  hash_row_t  [TableBanks-1:0] cand_row_q;
  logic       [TableBanks-1:0] cand_dbe_q;
  logic       [TableBanks-1:0] cand_sbe_q;
  fwd_t       [TableBanks-1:0] fwd1_q;
  fwd_t       [TableBanks-1:0] fwd2_q;
  lane_cand_t [     Lanes-1:0] cand_d;
  lane_cand_t [     Lanes-1:0] cand_q;

  hash_row_t  [TableBanks-1:0] rd_data;
  logic       [TableBanks-1:0] rd_corrected;
  logic       [TableBanks-1:0] rd_uncorrectable;
  logic       [TableBanks-1:0] flag_read;
  hash_row_t  [TableBanks-1:0] eff_row;
  logic       [TableBanks-1:0] eff_valid;
  logic       [TableBanks-1:0] ram_used;
  logic       [TableBanks-1:0] wr_en;
  hash_row_t  [TableBanks-1:0] wr_data;
  logic                        write_ok;
  logic                        inj_armed_q;
  ecc_inj_t                    inj_kind_q;
  logic       [TableBanks-1:0] inj_bank;
  logic                        any_write;
  logic       [      PosW-1:0] group_pos;

  // Clear every row-valid flag while the first group of a job reads its rows. That group ignores
  // the flags and nothing of its job is written yet, so the clear does not wait for adv_i.
  assign clear = ram_ctl_i.valid && ram_ctl_i.first;

  // Read the flags a stage after the arbiter, from its registered row. The two inserts that this
  // read may miss are forwarded.
  for (genvar bank = 0; bank < TableBanks; bank++) begin : g_flag_read
    assign flag_read[bank] = !ram_ctl_i.first && row_valid_q[bank][ram_bank_q[bank].row[RowBits-1:0]];
  end

  // Stage the lookup while the rows are read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_lane_q  <= '0;
      ram_bank_q  <= '0;
      cand_lane_q <= '0;
      cand_bank_q <= '0;
      cand_flag_q <= '0;
      cand_hit1_q <= '0;
      cand_hit2_q <= '0;
      cand_row_q  <= '0;
      cand_dbe_q  <= '0;
      cand_sbe_q  <= '0;
    end else if (adv_i) begin
      ram_lane_q  <= lane_req_i;
      ram_bank_q  <= bank_req_i;
      cand_lane_q <= ram_lane_q;
      cand_bank_q <= ram_bank_q;
      cand_flag_q <= flag_read;
      cand_hit1_q <= hit1_d;
      cand_hit2_q <= hit2_d;
      cand_row_q  <= rd_data;
      cand_dbe_q  <= rd_uncorrectable;
      cand_sbe_q  <= rd_corrected;
    end
  end

  // Re-read the staged row while stalled, so the RAM output always belongs to that stage
  for (genvar bank = 0; bank < TableBanks; bank++) begin : g_bank
    logic [RowBits-1:0] rd_addr;

    assign rd_addr = adv_i ? bank_req_i[bank].row[RowBits-1:0] : ram_bank_q[bank].row[RowBits-1:0];

    abz_ram_1r1w_ecc #(
        .DataW(HashRowW),
        .Depth(TableRows)
    ) u_ram (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .wr_en_i           (wr_en[bank]),
        .wr_addr_i         (cand_bank_q[bank].row[RowBits-1:0]),
        .wr_data_i         (wr_data[bank]),
        .inj_i             (inj_bank[bank] ? inj_kind_q : '0),
        .rd_en_i           (1'b1),
        .rd_addr_i         (rd_addr),
        .rd_data_o         (rd_data[bank]),
        .rd_corrected_o    (rd_corrected[bank]),
        .rd_uncorrectable_o(rd_uncorrectable[bank])
    );
  end

  // Match the rows read at the RAM stage against the two inserts it will miss, a cycle early
  assign write_ok  = adv_i && cand_ctl_i.valid && (cand_ctl_i.job == epoch_q);
  assign group_pos = {cand_ctl_i.gidx[PosW-LaneW-1:0], {LaneW{1'b0}}};

  always_comb begin
    for (int bank = 0; bank < TableBanks; bank++) begin
      hit1_d[bank] = cand_ctl_i.valid && (cand_ctl_i.job == epoch_q) && cand_bank_q[bank].used
                   && (cand_ctl_i.job == ram_ctl_i.job)
                   && (cand_bank_q[bank].row == ram_bank_q[bank].row);
      hit2_d[bank] = fwd1_q[bank].valid && (fwd1_q[bank].job == ram_ctl_i.job)
                   && (fwd1_q[bank].row == ram_bank_q[bank].row);
    end
  end

  // Forward the two inserts that the RAM read missed
  always_comb begin
    for (int bank = 0; bank < TableBanks; bank++) begin
      logic hit1;
      logic hit2;
      hit1 = cand_hit1_q[bank];
      hit2 = cand_hit2_q[bank];
      ram_used[bank] = cand_bank_q[bank].used && !hit1 && !hit2 && cand_flag_q[bank];
      eff_row[bank] = hit1 ? fwd1_q[bank].data : hit2 ? fwd2_q[bank].data : cand_row_q[bank];
      eff_valid[bank] = hit1 || hit2 || (cand_flag_q[bank] && !cand_dbe_q[bank]);

      wr_en[bank] = write_ok && cand_bank_q[bank].used;
      wr_data[bank].way0.pos = group_pos | PosW'(cand_bank_q[bank].ins_lane);
      wr_data[bank].way0.tag = cand_bank_q[bank].ins_tag;
      wr_data[bank].way1 = eff_row[bank].way0;
      wr_data[bank].way1_valid = eff_valid[bank];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd1_q <= '0;
      fwd2_q <= '0;
    end else if (adv_i) begin
      fwd2_q <= fwd1_q;
      for (int bank = 0; bank < TableBanks; bank++) begin
        fwd1_q[bank] <= '{
            valid: wr_en[bank],
            job: cand_ctl_i.job,
            row: cand_bank_q[bank].row,
            data: wr_data[bank]
        };
      end
    end
  end

  // Take the job of the first group as it looks up
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else if (adv_i && arb_ctl_i.valid && arb_ctl_i.first) begin
      epoch_q <= arb_ctl_i.job;
    end
  end

  // Set the flag of every row written. A flag may be set while stalled, before its row is
  // written, because the next two lookups take that row from the forwarded insert.
  always_comb begin
    for (int bank = 0; bank < TableBanks; bank++) begin
      flag_set[bank] = cand_ctl_i.valid && (cand_ctl_i.job == epoch_q) && cand_bank_q[bank].used;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < TableBanks; bank++) begin
        row_valid_q[bank] <= '0;
      end
    end else if (clear) begin
      for (int bank = 0; bank < TableBanks; bank++) begin
        row_valid_q[bank] <= '0;
      end
    end else begin
      for (int bank = 0; bank < TableBanks; bank++) begin
        if (flag_set[bank]) begin
          row_valid_q[bank][cand_bank_q[bank].row[RowBits-1:0]] <= 1'b1;
        end
      end
    end
  end

  // Pick way 0, then way 1, by tag and distance
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      hash_row_t            row;
      logic                 valid;
      logic      [PosW-1:0] pos;
      logic      [PosW-1:0] dist0;
      logic      [PosW-1:0] dist1;
      logic                 ok0;
      logic                 ok1;
      row = eff_row[cand_lane_q[lane].bank[BankBits-1:0]];
      valid = eff_valid[cand_lane_q[lane].bank[BankBits-1:0]] && cand_lane_q[lane].served
            && cand_ctl_i.valid;
      pos = group_pos | PosW'(lane);
      dist0 = pos - row.way0.pos;
      dist1 = pos - row.way1.pos;
      ok0   = valid && (row.way0.tag == cand_lane_q[lane].tag)
            && (dist0 != '0) && (dist0 <= PosW'(WindowSize));
      ok1   = valid && row.way1_valid && (row.way1.tag == cand_lane_q[lane].tag)
            && (dist1 != '0) && (dist1 <= PosW'(WindowSize));
      cand_d[lane].valid = ok0 || ok1;
      cand_d[lane].pos = WinAddrW'(ok0 ? row.way0.pos[AddrBits-1:0] : row.way1.pos[AddrBits-1:0]);
      cand_d[lane].distance = ok0 ? dist0[MatchDistW-1:0] : dist1[MatchDistW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q <= '0;
    end else if (adv_i) begin
      cand_q <= cand_d;
    end
  end

  assign cand_o    = cand_q;

  // Apply an armed injection to the lowest bank written next
  assign any_write = |wr_en;
  always_comb begin
    inj_bank = '0;
    for (int bank = TableBanks - 1; bank >= 0; bank--) begin
      if (wr_en[bank]) begin
        inj_bank       = '0;
        inj_bank[bank] = inj_armed_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_armed_q <= 1'b0;
      inj_kind_q  <= '0;
    end else if (inj_i.single || inj_i.dual) begin
      inj_armed_q <= 1'b1;
      inj_kind_q  <= inj_i;
    end else if (any_write) begin
      inj_armed_q <= 1'b0;
    end
  end

  // Report events once per group, only for rows that hold this job's data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o <= '0;
    end else begin
      evt_o.corrected     <= adv_i && cand_ctl_i.valid && |(ram_used & cand_sbe_q);
      evt_o.uncorrectable <= adv_i && cand_ctl_i.valid && |(ram_used & cand_dbe_q);
    end
  end

  `ABZ_ASSERT(
      CandDistance_A,
      cand_q[0].valid |-> cand_q[0].distance != '0 && cand_q[0].distance <= MatchDistW'(WindowSize))
  `ABZ_ASSERT(WriteOneJob_A, |wr_en |-> cand_ctl_i.valid)
  for (genvar bank = 0; bank < TableBanks; bank++) begin : g_hit_checks
    `ABZ_ASSERT(EarlyHit1_A,
                cand_ctl_i.valid |-> cand_hit1_q[bank] == (fwd1_q[bank].valid
                    && (fwd1_q[bank].job == cand_ctl_i.job)
                    && (fwd1_q[bank].row == cand_bank_q[bank].row)))
    `ABZ_ASSERT(EarlyHit2_A,
                cand_ctl_i.valid |-> cand_hit2_q[bank] == (fwd2_q[bank].valid
                    && (fwd2_q[bank].job == cand_ctl_i.job)
                    && (fwd2_q[bank].row == cand_bank_q[bank].row)))
  end
  `ABZ_ASSERT_KNOWN(WriteKnown_A, wr_en)

endmodule
