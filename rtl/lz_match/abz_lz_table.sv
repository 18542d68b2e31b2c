// Match finder hash banks

module abz_lz_table
  import abz_pkg::*;
  import abz_lz_match_pkg::*;
#(
    parameter int unsigned TableBanks = HashBanks,
    parameter int unsigned TableRows  = HashRows,
    parameter int unsigned WindowSize = WindowBytes
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         adv_i,
    // Each stage reads a few fields of the shared control word
    /* verilator lint_off UNUSEDSIGNAL */
    input  lz_ctl_t                      arb_ctl_i,
    input  lz_ctl_t                      ram_ctl_i,
    input  lz_ctl_t                      cand_ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lane_req_t   [     Lanes-1:0] lane_req_i,
    input  bank_req_t   [TableBanks-1:0] bank_req_i,
    input  ecc_inj_t                     inj_i,
    output lane_cand_t  [     Lanes-1:0] cand_o,
    output lane_chain_t [     Lanes-1:0] chain_o,
    output logic                         stall_o,
    output ecc_evt_t                     evt_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned BankBits = $clog2(TableBanks);
  localparam int unsigned RowBits = $clog2(TableRows);
  localparam int unsigned AddrBits = $clog2(WindowSize);
  // A group spends up to two steps past its last pass, one to read and one to take the data
  localparam int unsigned StepW = LaneW + 2;

  // Row written for one lane, kept while the next two groups look up
  typedef struct packed {
    logic               valid;
    logic [JobSeqW-1:0] job;
    logic [BankW-1:0]   bank;
    logic [RowW-1:0]    row;
    hash_row_t          data;
  } lane_ins_t;

  // Lookup of one lane, and what its insert keeps of the old row
  typedef struct packed {
    lane_cand_t  cand;
    lane_chain_t chain;
    logic        old_valid;
    hash_way_t   old_way0;
  } lane_look_t;

  // Keep the row-valid flags in flops, because a job start clears all of them in one cycle
  logic        [ TableRows-1:0]            row_valid_q       [TableBanks];
  logic        [   JobSeqW-1:0]            epoch_q;
  logic                                    clear;
  logic        [TableBanks-1:0]            flag_set;
  logic        [TableBanks-1:0]            flag_bit;
  logic        [TableBanks-1:0]            flag_read;

  lane_req_t   [     Lanes-1:0]            ram_lane_q;
  bank_req_t   [TableBanks-1:0]            ram_bank_q;
  lane_req_t   [     Lanes-1:0]            cand_lane_q;
  bank_req_t   [TableBanks-1:0]            cand_bank_q;
  logic        [TableBanks-1:0]            cand_flag_q;
  hash_row_t   [TableBanks-1:0]            cand_row_q;
  logic        [TableBanks-1:0]            cand_dbe_q;
  logic        [TableBanks-1:0]            cand_sbe_q;
  logic        [     LaneW-1:0]            last_pass;
  logic        [     LaneW-1:0]            cand_last_q;

  lane_ins_t   [     Lanes-1:0]            ins_new_q;
  lane_ins_t   [     Lanes-1:0]            ins_old_q;
  logic        [     Lanes-1:0][Lanes-1:0] new_hit_d;
  logic        [     Lanes-1:0][Lanes-1:0] old_hit_d;
  logic        [     Lanes-1:0][Lanes-1:0] new_hit_q;
  logic        [     Lanes-1:0][Lanes-1:0] old_hit_q;

  logic        [     StepW-1:0]            step_q;
  logic                                    multi;
  logic                                    issue;
  logic                                    fetch;
  logic                                    proc;
  logic        [     LaneW-1:0]            proc_pass;
  logic        [TableBanks-1:0]            issue_used;
  logic        [TableBanks-1:0][ RowW-1:0] issue_row;
  logic        [TableBanks-1:0]            fetch_used_q;
  logic        [TableBanks-1:0][ RowW-1:0] fetch_addr_q;
  logic        [TableBanks-1:0]            pass_used_q;
  logic        [TableBanks-1:0][ RowW-1:0] pass_addr_q;
  hash_row_t   [TableBanks-1:0]            pass_data_q;
  logic        [TableBanks-1:0]            pass_flag_q;
  logic        [TableBanks-1:0]            pass_dbe_q;
  logic        [TableBanks-1:0]            pass_sbe_q;

  hash_row_t   [TableBanks-1:0]            rd_data;
  logic        [TableBanks-1:0]            rd_corrected;
  logic        [TableBanks-1:0]            rd_uncorrectable;
  logic        [     Lanes-1:0]            live;
  lane_look_t  [     Lanes-1:0]            look;
  lane_look_t  [     Lanes-1:0]            look_q;
  lane_look_t  [     Lanes-1:0]            result;
  lane_cand_t  [     Lanes-1:0]            cand_q;
  lane_chain_t [     Lanes-1:0]            chain_q;

  logic                                    deep;
  logic                                    write_job;
  logic                                    write_first;
  logic                                    write_pass;
  logic        [     LaneW-1:0]            write_pass_idx;
  logic        [TableBanks-1:0]            wr_en;
  logic        [TableBanks-1:0][ RowW-1:0] wr_addr;
  hash_row_t   [TableBanks-1:0]            wr_data;
  logic        [TableBanks-1:0]            ram_used_first;
  logic        [TableBanks-1:0]            ram_used_pass;
  ecc_evt_t                                evt_first;
  ecc_evt_t                                evt_pass;
  ecc_evt_t                                evt_acc_q;
  logic                                    inj_armed_q;
  ecc_inj_t                                inj_kind_q;
  logic        [TableBanks-1:0]            inj_bank;
  logic                                    any_write;
  logic        [      PosW-1:0]            group_pos;

  assign deep      = cand_ctl_i.effort != '0;
  assign group_pos = {cand_ctl_i.gidx[PosW-LaneW-1:0], {LaneW{1'b0}}};

  // Clear every row-valid flag while the first group of a job reads its rows. That group ignores
  // the flags and nothing of its job is written yet, so the clear does not wait for adv_i. It
  // waits for the passes of a deep group ahead, which still read the flags of their own job.
  assign clear = ram_ctl_i.valid && ram_ctl_i.first && !stall_o;

  // Read the flags a stage after the arbiter, from its registered row. The inserts that this
  // read may miss are forwarded. A later pass of a deep group borrows the read while it stalls,
  // since the flags of the next group are only taken as the pipeline advances.
  for (genvar bank = 0; bank < TableBanks; bank++) begin : g_flag_read
    logic [RowBits-1:0] flag_addr;

    assign flag_addr       = fetch ? fetch_addr_q[bank][RowBits-1:0]
                                   : ram_bank_q[bank].row[RowBits-1:0];
    assign flag_bit[bank]  = row_valid_q[bank][flag_addr];
    assign flag_read[bank] = !ram_ctl_i.first && flag_bit[bank];
  end

  // Find the last pass of the group at the RAM stage
  always_comb begin
    last_pass = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (ram_lane_q[lane].served && (ram_lane_q[lane].pass > last_pass)) begin
        last_pass = ram_lane_q[lane].pass;
      end
    end
  end

  // Match each lane at the RAM stage against the rows that the two groups ahead write. The group
  // at the candidate stage has not written them all yet, so its lanes are taken as it will keep
  // them.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int other = 0; other < Lanes; other++) begin
        new_hit_d[lane][other] = ram_lane_q[lane].served && write_job
                               && cand_lane_q[other].served && cand_lane_q[other].ins
                               && (cand_ctl_i.job == ram_ctl_i.job)
                               && (cand_lane_q[other].bank == ram_lane_q[lane].bank)
                               && (cand_lane_q[other].row == ram_lane_q[lane].row);
        old_hit_d[lane][other] = ram_lane_q[lane].served && ins_new_q[other].valid
                               && (ins_new_q[other].job == ram_ctl_i.job)
                               && (ins_new_q[other].bank == ram_lane_q[lane].bank)
                               && (ins_new_q[other].row == ram_lane_q[lane].row);
      end
    end
  end

  // Stage the lookup while the rows are read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_lane_q  <= '0;
      ram_bank_q  <= '0;
      cand_lane_q <= '0;
      cand_bank_q <= '0;
      cand_flag_q <= '0;
      cand_row_q  <= '0;
      cand_dbe_q  <= '0;
      cand_sbe_q  <= '0;
      cand_last_q <= '0;
      new_hit_q   <= '0;
      old_hit_q   <= '0;
    end else if (adv_i) begin
      ram_lane_q  <= lane_req_i;
      ram_bank_q  <= bank_req_i;
      cand_lane_q <= ram_lane_q;
      cand_bank_q <= ram_bank_q;
      cand_flag_q <= flag_read;
      cand_row_q  <= rd_data;
      cand_dbe_q  <= rd_uncorrectable;
      cand_sbe_q  <= rd_corrected;
      cand_last_q <= last_pass;
      new_hit_q   <= new_hit_d;
      old_hit_q   <= old_hit_d;
    end
  end

  // Count the steps of a deep group with several passes. Pass k is read at step k - 1, taken
  // from the RAM at step k and looked up and written at step k + 1. The first pass is written
  // at step 0, so no bank is written twice in a cycle.
  assign multi     = cand_ctl_i.valid && (cand_last_q != '0);
  assign issue     = multi && (step_q < StepW'(cand_last_q));
  assign fetch     = multi && (step_q != '0) && (step_q <= StepW'(cand_last_q));
  assign proc      = multi && (step_q >= StepW'(2)) && (step_q <= StepW'(cand_last_q) + 1'b1);
  assign proc_pass = LaneW'(step_q - 1'b1);

  // Hold the pipeline until the last pass is looked up. The RAM is then free a cycle before the
  // advance, to read the rows of the next group again.
  assign stall_o   = multi && (step_q <= StepW'(cand_last_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (adv_i) begin
      step_q <= '0;
    end else if (multi && (step_q <= StepW'(cand_last_q) + 1'b1)) begin
      step_q <= step_q + 1'b1;
    end
  end

  // Gather the rows of the next pass. The lanes of a bank in one pass share their row, so the
  // rows are merged by OR.
  always_comb begin
    issue_used = '0;
    issue_row  = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (cand_lane_q[lane].served && (StepW'(cand_lane_q[lane].pass) == step_q + 1'b1)) begin
        issue_used[cand_lane_q[lane].bank[BankBits-1:0]] = 1'b1;
        issue_row[cand_lane_q[lane].bank[BankBits-1:0]]  =
            issue_row[cand_lane_q[lane].bank[BankBits-1:0]] | cand_lane_q[lane].row;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_used_q <= '0;
      fetch_addr_q <= '0;
    end else begin
      fetch_used_q <= issue ? issue_used : '0;
      fetch_addr_q <= issue_row;
    end
  end

  // Take a pass from the RAM with the flags of its rows. The first group of a job sees none.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_used_q <= '0;
      pass_addr_q <= '0;
      pass_data_q <= '0;
      pass_flag_q <= '0;
      pass_dbe_q  <= '0;
      pass_sbe_q  <= '0;
    end else if (fetch) begin
      pass_used_q <= fetch_used_q;
      pass_addr_q <= fetch_addr_q;
      pass_data_q <= rd_data;
      pass_dbe_q  <= rd_uncorrectable;
      pass_sbe_q  <= rd_corrected;
      for (int bank = 0; bank < TableBanks; bank++) begin
        pass_flag_q[bank] <= !cand_ctl_i.first && flag_bit[bank];
      end
    end
  end

  // Read the next pass while a deep group stalls, and otherwise re-read the staged row while
  // stalled, so the RAM output belongs to that stage again when the pipeline advances
  for (genvar bank = 0; bank < TableBanks; bank++) begin : g_bank
    logic [RowBits-1:0] rd_addr;

    always_comb begin
      if (adv_i) begin
        rd_addr = bank_req_i[bank].row[RowBits-1:0];
      end else if (issue && issue_used[bank]) begin
        rd_addr = issue_row[bank][RowBits-1:0];
      end else begin
        rd_addr = ram_bank_q[bank].row[RowBits-1:0];
      end
    end

    abz_ram_1r1w_ecc #(
        .DataW(HashRowW),
        .Depth(TableRows)
    ) u_ram (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .wr_en_i           (wr_en[bank]),
        .wr_addr_i         (wr_addr[bank][RowBits-1:0]),
        .wr_data_i         (wr_data[bank]),
        .inj_i             (inj_bank[bank] ? inj_kind_q : '0),
        .rd_en_i           (1'b1),
        .rd_addr_i         (rd_addr),
        .rd_data_o         (rd_data[bank]),
        .rd_corrected_o    (rd_corrected[bank]),
        .rd_uncorrectable_o(rd_uncorrectable[bank])
    );
  end

  // Look up every lane of the pass in hand, the first pass from the staged rows and the others
  // from the pass register. A row that one of the two groups ahead writes is taken from the
  // insert kept for it, which only the inserting lane of that row holds.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic      [BankBits-1:0] bank;
      hash_row_t                  ram_row;
      logic                       ram_ok;
      hash_row_t                  new_row;
      hash_row_t                  old_row;
      hash_row_t                  row;
      logic                       row_ok;
      logic                       valid;
      logic      [    PosW-1:0] pos;
      logic      [    PosW-1:0] dist0;
      logic      [    PosW-1:0] dist1;
      logic                       ok0;
      logic                       ok1;

      bank       = cand_lane_q[lane].bank[BankBits-1:0];
      live[lane] = (cand_lane_q[lane].pass == '0) || (proc && (cand_lane_q[lane].pass == proc_pass));

      if (cand_lane_q[lane].pass == '0) begin
        ram_row = cand_row_q[bank];
        ram_ok  = cand_flag_q[bank] && !cand_dbe_q[bank];
      end else begin
        ram_row = pass_data_q[bank];
        ram_ok  = pass_flag_q[bank] && !pass_dbe_q[bank];
      end

      new_row = '0;
      old_row = '0;
      for (int other = 0; other < Lanes; other++) begin
        if (new_hit_q[lane][other]) new_row = new_row | ins_new_q[other].data;
        if (old_hit_q[lane][other]) old_row = old_row | ins_old_q[other].data;
      end
      row    = (new_hit_q[lane] != '0) ? new_row : (old_hit_q[lane] != '0) ? old_row : ram_row;
      row_ok = (new_hit_q[lane] != '0) || (old_hit_q[lane] != '0) || ram_ok;

      // Pick way 0, then way 1, by tag and distance
      valid = row_ok && cand_lane_q[lane].served && cand_ctl_i.valid;
      pos   = group_pos | PosW'(lane);
      dist0 = pos - row.way0.pos;
      dist1 = pos - row.way1.pos;
      ok0   = valid && (row.way0.tag == cand_lane_q[lane].tag) && (dist0 != '0) && (dist0 <= PosW'(WindowSize));
      ok1   = valid && row.way1_valid && (row.way1.tag == cand_lane_q[lane].tag)
            && (dist1 != '0) && (dist1 <= PosW'(WindowSize));
      look[lane].cand.valid    = ok0 || ok1;
      look[lane].cand.pos      = WinAddrW'(ok0 ? row.way0.pos[AddrBits-1:0]
                                               : row.way1.pos[AddrBits-1:0]);
      look[lane].cand.distance = ok0 ? dist0[MatchDistW-1:0] : dist1[MatchDistW-1:0];

      // Start the chain at way 0, and link to the next lower lane of the row before it
      look[lane].chain = '0;
      if (deep) begin
        look[lane].chain.head_valid  = valid;
        look[lane].chain.head_tag_ok = valid && (row.way0.tag == cand_lane_q[lane].tag);
        look[lane].chain.head_dist   = valid ? dist0 : '0;
        if (cand_lane_q[lane].lower_dist != '0) begin
          look[lane].chain.link = LinkW'(cand_lane_q[lane].lower_dist);
        end else if (valid && (dist0 != '0) && (dist0 <= PosW'(DeepMaxDist))) begin
          look[lane].chain.link = dist0[LinkW-1:0];
        end
      end

      look[lane].old_valid = row_ok;
      look[lane].old_way0  = row.way0;
    end
  end

  // Keep the lookups of the passes before the last, and take the others as they are made
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_q <= '0;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (proc && (cand_lane_q[lane].pass == proc_pass)) look_q[lane] <= look[lane];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      result[lane] = live[lane] ? look[lane] : look_q[lane];
    end
  end

  // Write the first pass as the pipeline advances, as a fast group does, or at step 0 of a group
  // with more passes, and each later pass as it is looked up
  assign write_job      = cand_ctl_i.valid && (cand_ctl_i.job == epoch_q);
  assign write_first    = write_job && (multi ? (step_q == '0) : adv_i);
  assign write_pass     = write_job && proc;
  assign write_pass_idx = write_first ? '0 : proc_pass;

  always_comb begin
    for (int bank = 0; bank < TableBanks; bank++) begin
      wr_en[bank]   = (write_first && cand_bank_q[bank].used) || (write_pass && pass_used_q[bank]);
      wr_addr[bank] = write_first ? cand_bank_q[bank].row : pass_addr_q[bank];
      wr_data[bank] = '0;
    end
    // One lane at most inserts into a bank in a pass, so the lanes are merged by OR
    for (int lane = 0; lane < Lanes; lane++) begin
      hash_row_t ins_row;
      ins_row = '{
          way1_valid: look[lane].old_valid,
          way1: look[lane].old_way0,
          way0: '{pos: group_pos | PosW'(lane), tag: cand_lane_q[lane].tag}
      };
      for (int bank = 0; bank < TableBanks; bank++) begin
        if (cand_lane_q[lane].served && cand_lane_q[lane].ins
            && (cand_lane_q[lane].pass == write_pass_idx)
            && (cand_lane_q[lane].bank[BankBits-1:0] == BankBits'(bank))) begin
          wr_data[bank] = wr_data[bank] | ins_row;
        end
      end
    end
  end

  // Keep the rows written by the last two groups
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ins_new_q <= '0;
      ins_old_q <= '0;
    end else if (adv_i) begin
      ins_old_q <= ins_new_q;
      for (int lane = 0; lane < Lanes; lane++) begin
        ins_new_q[lane] <= '{
            valid: write_job && cand_lane_q[lane].served && cand_lane_q[lane].ins,
            job: cand_ctl_i.job,
            bank: cand_lane_q[lane].bank,
            row: cand_lane_q[lane].row,
            data: '{
                way1_valid: result[lane].old_valid,
                way1: result[lane].old_way0,
                way0: '{pos: group_pos | PosW'(lane), tag: cand_lane_q[lane].tag}
            }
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

  // Set the flag of every row of the first pass while the group waits, and of a later pass as
  // it is written. A flag may be set before its row is written, because the next two groups take
  // that row from the insert kept above.
  always_comb begin
    for (int bank = 0; bank < TableBanks; bank++) begin
      flag_set[bank] = write_job && cand_bank_q[bank].used;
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
        if (write_pass && pass_used_q[bank]) begin
          row_valid_q[bank][pass_addr_q[bank][RowBits-1:0]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q  <= '0;
      chain_q <= '0;
    end else if (adv_i) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        cand_q[lane]  <= result[lane].cand;
        chain_q[lane] <= result[lane].chain;
      end
    end
  end

  assign cand_o  = cand_q;
  assign chain_o = chain_q;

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

  // Check a row read from the RAM only where a lane uses it and no insert replaces it
  always_comb begin
    for (int bank = 0; bank < TableBanks; bank++) begin
      ram_used_first[bank] = cand_bank_q[bank].used && cand_flag_q[bank];
      ram_used_pass[bank]  = proc && pass_used_q[bank] && pass_flag_q[bank];
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      if (cand_lane_q[lane].served && ((new_hit_q[lane] != '0) || (old_hit_q[lane] != '0))) begin
        if (cand_lane_q[lane].pass == '0) begin
          ram_used_first[cand_lane_q[lane].bank[BankBits-1:0]] = 1'b0;
        end
        if (cand_lane_q[lane].pass == proc_pass) begin
          ram_used_pass[cand_lane_q[lane].bank[BankBits-1:0]] = 1'b0;
        end
      end
    end
  end

  assign evt_first = '{
          corrected: |(ram_used_first & cand_sbe_q),
          uncorrectable: |(ram_used_first & cand_dbe_q)
      };
  assign evt_pass = '{
          corrected: |(ram_used_pass & pass_sbe_q),
          uncorrectable: |(ram_used_pass & pass_dbe_q)
      };

  // Report events once per group, only for rows that hold this job's data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_acc_q <= '0;
      evt_o     <= '0;
    end else begin
      evt_acc_q <= adv_i ? '0 : evt_acc_q | evt_pass;
      evt_o     <= (adv_i && cand_ctl_i.valid) ? evt_first | evt_acc_q | evt_pass : '0;
    end
  end

  `ABZ_ASSERT(
      CandDistance_A,
      cand_q[0].valid |-> cand_q[0].distance != '0 && cand_q[0].distance <= MatchDistW'(WindowSize))
  `ABZ_ASSERT(WriteOneJob_A, |wr_en |-> cand_ctl_i.valid)
  `ABZ_ASSERT(OneWriteAtOnce_A, !(write_first && write_pass))
  `ABZ_ASSERT(StallHolds_A, stall_o |-> !adv_i)
  `ABZ_ASSERT(StallDeepOnly_A, stall_o |-> deep)
  `ABZ_ASSERT(ReadPassStalled_A, issue || fetch |-> stall_o)
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_checks
    `ABZ_ASSERT(FastNoChain_A, cand_ctl_i.valid && !deep |-> result[lane].chain == '0)
    `ABZ_ASSERT(LinkInReach_A, chain_q[lane].link <= LinkW'(DeepMaxDist))
    `ABZ_ASSERT(HeadOnlyServed_A, result[lane].chain.head_valid |-> cand_lane_q[lane].served)
    `ABZ_ASSERT(PassInGroup_A,
                cand_ctl_i.valid && cand_lane_q[lane].served |-> cand_lane_q[lane].pass <= cand_last_q)
    for (genvar other = 0; other < Lanes; other++) begin : g_hit_checks
      `ABZ_ASSERT(NewHit_A,
                  cand_ctl_i.valid && cand_lane_q[lane].served |-> new_hit_q[lane][other]
                      == (ins_new_q[other].valid && (ins_new_q[other].job == cand_ctl_i.job)
                      && (ins_new_q[other].bank == cand_lane_q[lane].bank)
                      && (ins_new_q[other].row == cand_lane_q[lane].row)))
      `ABZ_ASSERT(OldHit_A,
                  cand_ctl_i.valid && cand_lane_q[lane].served |-> old_hit_q[lane][other]
                      == (ins_old_q[other].valid && (ins_old_q[other].job == cand_ctl_i.job)
                      && (ins_old_q[other].bank == cand_lane_q[lane].bank)
                      && (ins_old_q[other].row == cand_lane_q[lane].row)))
    end
  end
  `ABZ_ASSERT_KNOWN(WriteKnown_A, wr_en)
  `ABZ_ASSERT_KNOWN(StallKnown_A, stall_o)

endmodule
