// Deep walk formal harness

module abz_lz_walk_formal
  import abz_pkg::*;
  import abz_lz_match_pkg::*;
#(
    parameter  int unsigned WindowSize = WindowBytes,
    localparam int unsigned AddrBits   = $clog2(WindowSize),
    localparam int unsigned SlotBits   = AddrBits - LaneW,
    localparam int unsigned RowBits    = $clog2(WindowSize / (WinBanks * WinWordBytes))
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   adv_req_i,
    input logic                   read_valid_i,
    input logic [   AddrBits-1:0] read_addr_i,
    input logic [    RowBits-1:0] read_row_next_i,
    input logic [ MatchDistW-1:0] read_distance_i,
    input logic                   deep_i,
    input logic                   walk_i,
    input logic [ WalkDepthW-1:0] depth_i,
    input logic [      LinkW-1:0] room_i,
    input logic                   write_req_i,
    input logic [   SlotBits-1:0] write_slot_i,
    input logic [    Lanes*8-1:0] write_group_i,
    input logic [Lanes*LinkW-1:0] write_links_i,
    input ecc_inj_t               inject_i,
    input ecc_inj_t               link_inject_i,
    input logic [    Lanes*8-1:0] compare_group_i,
    input logic [Lanes*LinkW-1:0] compare_links_i,
    input logic [    CmpLenW-1:0] limit_i,
    input logic                   save_sel_i,
    input logic [    RowBits-1:0] save_row_i
);

  localparam int unsigned Lane = 3;

  logic                                adv;
  logic                                write;
  lane_len_t                           result;
  logic                                corrected;
  logic                                uncorrectable;
  logic                                walking;
  logic                                link_corrected;
  logic                                link_uncorrectable;
  logic      [WinBanks-1:0][WinWordW-1:0] save_data;
  logic      [WinBanks-1:0]            save_corrected;
  logic      [WinBanks-1:0]            save_uncorrectable;

  // Hold the advance while the lane walks, and write only on an advance, as the window and top do
  assign adv   = adv_req_i && !walking;
  assign write = write_req_i && adv;

  abz_lz_window_lane #(
      .WindowSize(WindowSize),
      .Lane      (Lane)
  ) u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .adv_i               (adv),
      .read_valid_i        (read_valid_i),
      .read_addr_i         (read_addr_i),
      .read_row_next_i     (read_row_next_i),
      .read_distance_i     (read_distance_i),
      .deep_i              (deep_i),
      .walk_i              (walk_i),
      .depth_i             (depth_i),
      .room_i              (room_i),
      .write_i             (write),
      .write_slot_i        (write_slot_i),
      .write_group_i       (write_group_i),
      .write_links_i       (write_links_i),
      .inject_i            (inject_i),
      .link_inject_i       (link_inject_i),
      .compare_group_i     (compare_group_i),
      .compare_links_i     (compare_links_i),
      .limit_i             (limit_i),
      .result_o            (result),
      .corrected_o         (corrected),
      .uncorrectable_o     (uncorrectable),
      .walking_o           (walking),
      .link_corrected_o    (link_corrected),
      .link_uncorrectable_o(link_uncorrectable),
      .save_sel_i          (save_sel_i),
      .save_row_i          (save_row_i),
      .save_data_o         (save_data),
      .save_corrected_o    (save_corrected),
      .save_uncorrectable_o(save_uncorrectable)
  );

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  // Reset once at the start, then run free
  always_comb begin
    assume (init_q ? rst_ni : !rst_ni);
  end

  // Drive the walk inputs as the window does for an effort of 1 to 4
  always_comb begin
    assume (!deep_i || depth_i == WalkDepthW'(4) || depth_i == WalkDepthW'(8)
            || depth_i == WalkDepthW'(16) || depth_i == WalkDepthW'(32));
    assume (!deep_i || room_i <= LinkW'(DeepMaxDist));
    assume (!walk_i || (deep_i && read_distance_i != '0
                        && read_distance_i <= MatchDistW'(room_i)));
    assume (!(deep_i && read_valid_i) || walk_i
            || (read_distance_i != '0 && read_distance_i <= MatchDistW'(DeepMaxDist)));
    assume (!save_sel_i || !read_valid_i);
  end

  logic                  deep;
  logic                  step;
  logic [WalkDepthW-1:0] step_num;
  logic [WalkDepthW-1:0] depth;
  logic [     LinkW-1:0] room;
  logic [MatchDistW-1:0] distance;
  logic                  compare;
  logic [WalkDepthW-1:0] walk_cycles_q;
  logic [WalkDepthW-1:0] compares_q;

  assign deep     = u_dut.deep_q;
  assign step     = u_dut.step_q;
  assign step_num = u_dut.step_num_q;
  assign depth    = u_dut.depth_q;
  assign room     = u_dut.room_q;
  assign distance = u_dut.cmp_rd_q.distance;
  assign compare  = deep && step && u_dut.cmp_rd_q.valid;

  // Count the walk cycles and compares of the group in the compare stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_cycles_q <= '0;
      compares_q    <= '0;
    end else if (adv) begin
      walk_cycles_q <= '0;
      compares_q    <= '0;
    end else begin
      walk_cycles_q <= walk_cycles_q + WalkDepthW'(walking);
      compares_q    <= compares_q + WalkDepthW'(compare);
    end
  end

  // Check the depth of every walk
  always_comb begin
    if (rst_ni) begin
      assert (!walking || deep);
      assert (!walking || (step_num >= WalkDepthW'(1) && step_num <= depth));
      assert (!deep || (walk_cycles_q + WalkDepthW'(walking) <= depth));
      assert (!deep || (compares_q + WalkDepthW'(compare) <= depth));
    end
  end

  // Check the distance of every compared step and of the result
  always_comb begin
    if (rst_ni) begin
      assert (!deep || room <= LinkW'(DeepMaxDist));
      assert (!walking || (distance != '0 && distance <= MatchDistW'(room)));
      assert (!compare || (distance != '0 && distance <= MatchDistW'(DeepMaxDist)));
      assert (!(deep && result.len != '0)
              || (result.distance != '0 && result.distance <= MatchDistW'(DeepMaxDist)));
    end
  end

  // Check that a walk holds the pipeline and its own group state
  always_comb begin
    if (rst_ni && walking) begin
      assert (!adv && !write);
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_q && rst_ni && $past(rst_ni) && $past(walking)) begin
      assert (deep == $past(deep) && depth == $past(depth) && room == $past(room));
    end
  end
`endif

endmodule
