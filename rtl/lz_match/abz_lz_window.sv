// Match finder window and compare

module abz_lz_window
  import abz_pkg::*;
  import abz_lz_match_pkg::*;
#(
    parameter int unsigned WindowSize = WindowBytes
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        adv_i,
    // Each stage reads a few fields of the shared control word
    /* verilator lint_off UNUSEDSIGNAL */
    input  lz_ctl_t                                     wrd_ctl_i,
    input  lz_ctl_t                                     cmp_ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lane_cand_t [       Lanes-1:0]               cand_i,
    input  cont_req_t                                   cont_i,
    input  logic                                        cmp_cut_i,
    input  ecc_inj_t                                    inj_i,
    output lane_len_t  [       Lanes-1:0]               len_o,
    output logic                                        cont_o,
    output logic                                        ecc_err_o,
    output ecc_evt_t                                    evt_o,
    input  logic                                        save_sel_i,
    input  logic       [WinBankAddrW-1:0]               save_row_i,
    output logic       [    WinBanks-1:0][WinWordW-1:0] save_data_o,
    output logic       [    WinBanks-1:0]               save_corrected_o,
    output logic       [    WinBanks-1:0]               save_uncorrectable_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned AddrBits = $clog2(WindowSize);
  localparam int unsigned SlotBits = AddrBits - LaneW;
  localparam int unsigned BankAddrBits = $clog2(WindowSize / (WinBanks * WinWordBytes));

  typedef struct packed {
    logic                    valid;
    logic [AddrBits-1:0]     addr;
    logic [BankAddrBits-1:0] row_inc;
    logic [MatchDistW-1:0]   distance;
  } lane_rd_t;

  typedef struct packed {
    lane_len_t [Lanes-1:0] lens;
    logic                  cont;
    logic                  ecc_err;
  } cmp_res_t;

  lane_rd_t  [    Lanes-1:0]                             rd_d;
  logic                                                  cmp_cont_q;
  logic      [MatchLenW-1:0]                             cmp_rem_q;
  logic      [    LaneW+1:0]                             span;
  logic      [    Lanes-1:0][ CmpLenW-1:0]               limit;
  lane_len_t [    Lanes-1:0]                             lens;
  logic      [    Lanes-1:0]                             corrected;
  logic      [    Lanes-1:0]                             uncorrectable;
  logic                                                  fresh_q;
  cmp_res_t                                              res_d;
  cmp_res_t                                              res_hold_q;
  cmp_res_t                                              res_now;
  cmp_res_t                                              sel_res_q;
  logic                                                  res_sbe;
  logic                                                  res_dbe;
  logic                                                  wr_en;
  logic                                                  inj_armed_q;
  ecc_inj_t                                              inj_kind_q;
  // Only the copy of lane 0 is read for a history save
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [    Lanes-1:0][WinBanks-1:0][WinWordW-1:0] save_data;
  logic      [    Lanes-1:0][WinBanks-1:0]               save_corrected;
  logic      [    Lanes-1:0][WinBanks-1:0]               save_uncorrectable;
  /* verilator lint_on UNUSEDSIGNAL */

  // Form each lane's read address, lane 0 taking the continuation when scheduled
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_rd_addr
    logic [BankAddrBits-1:0] row;

    assign row = rd_d[lane].addr[AddrBits-1:LaneW+WinBankSelW];
    if (lane == 0) begin : g_cont
      assign rd_d[lane].valid = wrd_ctl_i.valid && (cont_i.valid || cand_i[lane].valid);
      assign rd_d[lane].addr = cont_i.valid ? cont_i.addr[AddrBits-1:0]
          : {wrd_ctl_i.base[SlotBits-1:0], {LaneW{1'b0}}} + cand_i[lane].pos[AddrBits-1:0];
      assign rd_d[lane].distance = cont_i.valid ? cont_i.distance : cand_i[lane].distance;

      // Take the continuation's next row precomputed, to keep the increment off the selection path
      assign rd_d[lane].row_inc = cont_i.valid ? cont_i.row_inc[BankAddrBits-1:0] : row + 1'b1;
    end else begin : g_own
      assign rd_d[lane].valid = wrd_ctl_i.valid && cand_i[lane].valid;
      assign rd_d[lane].addr = {wrd_ctl_i.base[SlotBits-1:0], {LaneW{1'b0}}}
                             + cand_i[lane].pos[AddrBits-1:0];
      assign rd_d[lane].distance = cand_i[lane].distance;
      assign rd_d[lane].row_inc = row + 1'b1;
    end
  end

  // Write each group in the cycle of its own reads. A read of the slot being written returns the
  // old word, which is the oldest group of the window.
  assign wr_en = adv_i && wrd_ctl_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_cont_q <= 1'b0;
      cmp_rem_q  <= '0;
      fresh_q    <= 1'b0;
    end else begin
      fresh_q <= adv_i;
      if (adv_i) begin
        cmp_cont_q <= wrd_ctl_i.valid && cont_i.valid;
        cmp_rem_q  <= cont_i.rem;
      end
    end
  end

  // Bound each compare by the block or job end and, for a continuation, by 258 bytes. A
  // dictionary group compares nothing, so none of its window words is used.
  assign span = cmp_cut_i ? (LaneW + 2)'(cmp_ctl_i.nbytes)
              : (LaneW + 2)'(Lanes) + (LaneW + 2)'(wrd_ctl_i.nbytes);

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      limit[lane] = (span > (LaneW + 2)'(lane)) ? CmpLenW'(span - (LaneW + 2)'(lane)) : '0;
      if (lane == 0 && cmp_cont_q && (MatchLenW'(limit[lane]) > cmp_rem_q)) begin
        limit[lane] = CmpLenW'(cmp_rem_q);
      end
      if (!cmp_ctl_i.valid || (cmp_ctl_i.err != ErrNone) || cmp_ctl_i.dict) begin
        limit[lane] = '0;
      end
    end
  end

  // One window copy per lane, each compared with the group and its successor
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    abz_lz_window_lane #(
        .WindowSize(WindowSize),
        .Lane      (lane)
    ) u_lane (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .adv_i               (adv_i),
        .read_valid_i        (rd_d[lane].valid),
        .read_addr_i         (rd_d[lane].addr),
        .read_row_next_i     (rd_d[lane].row_inc),
        .read_distance_i     (rd_d[lane].distance),
        .write_i             (wr_en),
        .write_slot_i        (wrd_ctl_i.slot[SlotBits-1:0]),
        .write_group_i       (wrd_ctl_i.bytes),
        .inject_i            (inj_armed_q ? inj_kind_q : '0),
        .compare_group_i     (cmp_ctl_i.bytes),
        .limit_i             (limit[lane]),
        .result_o            (lens[lane]),
        .corrected_o         (corrected[lane]),
        .uncorrectable_o     (uncorrectable[lane]),
        .save_sel_i         ((lane == 0) && save_sel_i),
        .save_row_i          (save_row_i[BankAddrBits-1:0]),
        .save_data_o         (save_data[lane]),
        .save_corrected_o    (save_corrected[lane]),
        .save_uncorrectable_o(save_uncorrectable[lane])
    );
  end

  assign save_data_o          = save_data[0];
  assign save_corrected_o     = save_corrected[0];
  assign save_uncorrectable_o = save_uncorrectable[0];

  assign res_sbe              = |corrected;
  assign res_dbe              = |uncorrectable;
  assign res_d.lens           = lens;
  assign res_d.cont           = cmp_cont_q;
  assign res_d.ecc_err        = res_dbe;

  // Keep the result of the fresh read while the pipeline is stalled
  assign res_now              = fresh_q ? res_d : res_hold_q;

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

  `ABZ_ASSERT(ContOnValid_A, cont_i.valid |-> wrd_ctl_i.valid)
  `ABZ_ASSERT(SaveWithoutGroup_A, save_sel_i |-> !wrd_ctl_i.valid && !cmp_ctl_i.valid)

endmodule
