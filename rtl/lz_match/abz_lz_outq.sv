// Match finder output queue

module abz_lz_outq
  import abz_pkg::*;
  import abz_lz_match_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      grp_push_i,
    input  lz_group_t                 grp_i,
    output logic                      grp_space_o,
    input  logic                      len_push_i,
    input  logic      [MatchLenW-1:0] len_i,
    output logic                      grp_valid_o,
    input  logic                      grp_ready_i,
    output lz_group_t                 grp_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned OutCntW = $clog2(OutDepth + 1);
  localparam int unsigned LenCntW = $clog2(LenDepth + 1);

  logic                      head_valid;
  lz_group_t                 head;
  logic                      len_valid;
  logic      [MatchLenW-1:0] len_head;
  logic                      len_ready;
  logic                      needs_len;
  logic                      head_pop;
  logic                      len_pop;
  logic                      len_space;
  logic      [  OutCntW-1:0] grp_count;
  logic      [  LenCntW-1:0] len_count;

  // Hold each group until the open match that starts in it has its length
  abz_fifo_ram #(
      .T    (lz_group_t),
      .Depth(OutDepth)
  ) u_grp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (grp_push_i),
      .in_ready_o (grp_space_o),
      .in_data_i  (grp_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (grp_count)
  );

  // Keep the lengths in flops, because 288 bits fill less than a fifth of the smallest macro
  abz_fifo #(
      .T    (logic [MatchLenW-1:0]),
      .Depth(LenDepth)
  ) u_len_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (len_push_i),
      .in_ready_o (len_space),
      .in_data_i  (len_i),
      .out_valid_o(len_valid),
      .out_ready_i(len_ready),
      .out_data_o (len_head),
      .count_o    (len_count)
  );

  // Fill in the one open start of the head group
  always_comb begin
    needs_len = 1'b0;
    grp_o     = head;
    for (int slot = 0; slot < MaxMatchStarts; slot++) begin
      if (head.starts[slot].valid && (head.starts[slot].len == '0)) begin
        needs_len              = 1'b1;
        grp_o.starts[slot].len = len_head;
      end
    end
  end

  assign grp_valid_o = head_valid && (!needs_len || len_valid);
  assign head_pop    = grp_valid_o && grp_ready_i;
  assign len_pop     = head_pop && needs_len;
  assign len_ready   = len_pop;

  `ABZ_ASSERT(LenNoOverflow_A, len_push_i |-> len_space)
  `ABZ_ASSERT(LenHasGroup_A, len_count <= LenCntW'(grp_count))
  `ABZ_ASSERT(GrpNoOverflow_A, grp_push_i |-> grp_space_o)
  `ABZ_ASSERT_HANDSHAKE(GrpHold_A, grp_valid_o, grp_ready_i, grp_o)

endmodule
