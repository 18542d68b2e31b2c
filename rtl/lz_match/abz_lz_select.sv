// Match finder token selection

module abz_lz_select
  import abz_pkg::*;
  import abz_lz_match_pkg::*;
#(
    parameter int unsigned CutMatches = BlockCutMatches
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      adv_i,
    // Each stage reads a few fields of the shared control word
    /* verilator lint_off UNUSEDSIGNAL */
    input  lz_ctl_t                   cmp_ctl_i,
    input  lz_ctl_t                   sel_ctl_i,
    input  lz_ctl_t                   out_ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lane_len_t [    Lanes-1:0] len_i,
    input  logic                      cont_i,
    input  logic                      ecc_err_i,
    output logic                      cmp_cut_o,
    output cont_req_t                 cont_o,
    output logic                      grp_push_o,
    output lz_group_t                 grp_o,
    output logic                      len_push_o,
    output logic      [MatchLenW-1:0] len_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned CurW = CmpLenW;

  typedef struct packed {
    logic                  valid;
    logic                  cont_now;
    logic [MatchDistW-1:0] distance;
    logic [MatchLenW-1:0]  len;
  } open_t;

  typedef struct packed {
    logic                  valid;
    logic                  full;
    logic [CmpLenW-1:0]    len;
    logic [MatchDistW-1:0] distance;
  } defer_t;

  typedef struct packed {
    logic [Lanes-1:0]                 lit;
    logic [Lanes-1:0]                 start;
    logic [Lanes-1:0][MatchLenW-1:0]  len;
    logic [Lanes-1:0][MatchDistW-1:0] distance;
    defer_t                           defer;
    logic                             cut;
    logic                             fail;
    err_e                             err;
    logic                             dead;
  } out_t;

  logic      [  BlkGrpW-1:0] blk_grp_q;
  logic      [  BlkGrpW-1:0] blk_grp;
  logic      [MatchCntW-1:0] match_cnt_q;
  logic                      sel_cut_q;
  logic                      dead_q;
  logic      [  JobSeqW-1:0] dead_job_q;
  logic      [     CurW-1:0] cur_q;
  open_t                     open_q;
  open_t                     open_d;
  logic      [     CurW-1:0] cur_d;
  out_t                      out_q;
  out_t                      out_d;
  cont_req_t                 cont_d;

  logic                      sel_live;
  logic                      sel_dead;
  logic                      sel_fail;
  logic                      next_cut;
  logic                      defer_here;
  logic                      defer_take;
  logic                      defer_drop;
  logic      [  CmpLenW-1:0] own_len     [Lanes];
  logic      [    Lanes-1:0] hit;
  logic      [    Lanes-1:0] lazy;
  logic      [    LaneW-1:0] take        [Lanes];
  logic      [  CmpLenW-1:0] next_pos    [Lanes];
  logic      [     CurW-1:0] walk_from;
  logic                      walk_en;

  // Cut a block at the job end, at 64 KiB, or when the matches three groups back near the limit
  assign blk_grp = cmp_ctl_i.head ? '0 : blk_grp_q;
  assign cmp_cut_o = cmp_ctl_i.last || (blk_grp == BlkGrpW'(BlockGroups - 1))
                   || ((blk_grp >= BlkGrpW'(3)) && (match_cnt_q >= MatchCntW'(CutMatches)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_grp_q <= '0;
      sel_cut_q <= 1'b0;
    end else if (adv_i) begin
      if (cmp_ctl_i.valid && !cmp_ctl_i.dict) begin
        blk_grp_q <= cmp_cut_o ? '0 : blk_grp + 1'b1;
      end
      sel_cut_q <= cmp_ctl_i.valid && cmp_cut_o;
    end
  end

  assign sel_dead = sel_ctl_i.valid && (sel_ctl_i.dict || dead_q && (sel_ctl_i.job == dead_job_q));
  assign sel_fail = sel_ctl_i.valid && !sel_dead && ((sel_ctl_i.err != ErrNone) || ecc_err_i);
  assign sel_live = sel_ctl_i.valid && !sel_dead && !sel_fail;
  assign next_cut = sel_cut_q || cmp_cut_o;

  // Precompute each lane's step: literal, match here, or lazy match one lane on
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      own_len[lane] = (lane == 0 && cont_i) ? '0 : len_i[lane].len;
      hit[lane] = (own_len[lane] >= CmpLenW'(MinMatch)) && ((LaneW + 1)'(lane) < sel_ctl_i.nbytes);
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane < Lanes - 1) begin
        lazy[lane] = hit[lane] && (own_len[lane+1] > own_len[lane]);
      end else begin
        lazy[lane] = 1'b0;
      end
      take[lane]     = lazy[lane] ? LaneW'(lane + 1) : LaneW'(lane);
      next_pos[lane] = hit[lane] ? CmpLenW'(take[lane]) + own_len[take[lane]] : CmpLenW'(lane + 1);
    end
  end

  // Resolve the open match and the deferred match, then walk the group
  always_comb begin
    logic [  CmpLenW-1:0] cont_len;
    logic [MatchLenW-1:0] grown;
    logic [    Lanes-1:0] visited;
    logic [    LaneW-1:0] at;
    logic                 full;
    visited    = '0;
    at         = '0;
    full       = 1'b0;
    open_d     = open_q;
    cur_d      = cur_q;
    out_d      = '0;
    cont_d     = '0;
    len_push_o = 1'b0;
    len_o      = '0;
    defer_here = out_q.defer.valid && out_ctl_i.valid && sel_ctl_i.valid;
    defer_take = 1'b0;
    defer_drop = 1'b0;
    walk_en    = 1'b0;
    walk_from  = cur_q;
    cont_len   = len_i[0].len;
    grown      = open_q.len + MatchLenW'(cont_len);

    out_d.cut  = sel_cut_q;
    out_d.dead = sel_dead || !sel_ctl_i.valid;

    if (sel_ctl_i.head) begin
      open_d.valid = 1'b0;
      walk_from    = '0;
    end

    if (sel_fail) begin
      out_d.fail = 1'b1;
      out_d.err  = (sel_ctl_i.err != ErrNone) ? sel_ctl_i.err : ErrEccUncorr;
      if (open_q.valid && !sel_ctl_i.head) begin
        len_push_o   = 1'b1;
        len_o        = open_q.len;
        open_d.valid = 1'b0;
      end
      defer_take = defer_here;
    end else if (sel_live) begin
      if (open_q.valid && !sel_ctl_i.head) begin
        if (open_q.cont_now) begin
          if ((cont_len == CmpLenW'(CmpBytes)) && (grown < MatchLenW'(MaxMatch)) && !next_cut) begin
            open_d.len      = grown;
            open_d.cont_now = 1'b0;
            cont_d.valid    = 1'b1;
            cont_d.addr     = len_i[0].next_addr;
            cont_d.row_inc  = len_i[0].next_row_inc;
            cont_d.rem      = MatchLenW'(MaxMatch) - grown;
            cont_d.distance = open_q.distance;
          end else begin
            len_push_o   = 1'b1;
            len_o        = grown;
            open_d.valid = 1'b0;
            walk_en      = 1'b1;
            walk_from    = cont_len;
          end
        end else begin
          open_d.cont_now = 1'b1;
        end
      end else if (defer_here) begin
        if (own_len[0] > out_q.defer.len) begin
          defer_drop = 1'b1;
          if ((own_len[0] == CmpLenW'(CmpBytes)) && !next_cut) begin
            out_d.start[0] = 1'b1;
            out_d.len[0] = '0;
            out_d.distance[0] = len_i[0].distance;
            open_d = '{
                valid: 1'b1,
                cont_now: 1'b0,
                distance: len_i[0].distance,
                len: MatchLenW'(CmpBytes)
            };
            cont_d.valid = 1'b1;
            cont_d.addr = len_i[0].next_addr;
            cont_d.row_inc = len_i[0].next_row_inc;
            cont_d.rem = MatchLenW'(MaxMatch - CmpBytes);
            cont_d.distance = len_i[0].distance;
          end else begin
            out_d.start[0]    = 1'b1;
            out_d.len[0]      = MatchLenW'(own_len[0]);
            out_d.distance[0] = len_i[0].distance;
            walk_en           = 1'b1;
            walk_from         = own_len[0];
          end
        end else begin
          defer_take = 1'b1;
          if (out_q.defer.full) begin
            open_d = '{
                valid: 1'b1,
                cont_now: 1'b1,
                distance: out_q.defer.distance,
                len: MatchLenW'(out_q.defer.len)
            };
          end else begin
            walk_en   = 1'b1;
            walk_from = out_q.defer.len - 1'b1;
          end
        end
      end else begin
        walk_en = 1'b1;
      end
    end

    // Walk the lanes from the cursor; a full match opens and ends the walk
    for (int lane = 0; lane < Lanes; lane++) begin
      logic reached;
      reached = walk_en && (walk_from == CurW'(lane));
      for (int lower = 0; lower < lane; lower++) begin
        if (visited[lower] && hit[lower] && (lower != Lanes - 1)
            && (next_pos[lower] == CmpLenW'(lane))) begin
          reached = 1'b1;
        end
        if (visited[lower] && !hit[lower] && (next_pos[lower] == CmpLenW'(lane))) begin
          reached = 1'b1;
        end
      end
      visited[lane] = reached && ((LaneW + 1)'(lane) < sel_ctl_i.nbytes);
    end

    if (walk_en) begin
      cur_d = (walk_from >= CurW'(Lanes)) ? walk_from - CurW'(Lanes) : '0;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      if (visited[lane]) begin
        if (!hit[lane]) begin
          out_d.lit[lane] = 1'b1;
          if (next_pos[lane] >= CmpLenW'(Lanes)) begin
            cur_d = next_pos[lane] - CmpLenW'(Lanes);
          end
        end else if (lane == Lanes - 1) begin
          out_d.defer = '{
              valid: 1'b1,
              full: (own_len[lane] == CmpLenW'(CmpBytes - lane)) && !next_cut,
              len: own_len[lane],
              distance: len_i[lane].distance
          };
          if (out_d.defer.full) begin
            cont_d.valid    = 1'b1;
            cont_d.addr     = len_i[lane].next_addr;
            cont_d.row_inc  = len_i[lane].next_row_inc;
            cont_d.rem      = MatchLenW'(MaxMatch - CmpBytes + lane);
            cont_d.distance = len_i[lane].distance;
          end
        end else begin
          at   = take[lane];
          full = (own_len[at] == CmpLenW'(CmpBytes) - CmpLenW'(at)) && !next_cut;
          if (lazy[lane]) begin
            out_d.lit[lane] = 1'b1;
          end
          out_d.start[at]    = 1'b1;
          out_d.distance[at] = len_i[at].distance;
          if (full) begin
            out_d.len[at] = '0;
            open_d = '{
                valid: 1'b1,
                cont_now: 1'b0,
                distance: len_i[at].distance,
                len: MatchLenW'(CmpBytes) - MatchLenW'(at)
            };
            cont_d.valid = 1'b1;
            cont_d.addr = len_i[at].next_addr;
            cont_d.row_inc = len_i[at].next_row_inc;
            cont_d.rem = MatchLenW'(MaxMatch - CmpBytes) + MatchLenW'(at);
            cont_d.distance = len_i[at].distance;
          end else begin
            out_d.len[at] = MatchLenW'(own_len[at]);
            if (next_pos[lane] >= CmpLenW'(Lanes)) begin
              cur_d = next_pos[lane] - CmpLenW'(Lanes);
            end
          end
        end
      end
    end
  end

  assign cont_o = cont_d;

  // Patch the deferred lane of the older group and pack its starts in lane order
  always_comb begin
    logic        [Lanes-1:0]                lit;
    logic        [Lanes-1:0]                start;
    logic        [Lanes-1:0][MatchLenW-1:0] len;
    int unsigned                            slot;
    lit   = out_q.lit;
    start = out_q.start;
    len   = out_q.len;
    if (defer_drop) begin
      lit[Lanes-1] = 1'b1;
    end
    if (defer_take) begin
      start[Lanes-1] = 1'b1;
      len[Lanes-1]   = (out_q.defer.full && !sel_fail) ? '0 : MatchLenW'(out_q.defer.len);
    end

    grp_o            = '0;
    grp_o.tag        = out_ctl_i.tag;
    grp_o.bytes      = out_q.fail ? '0 : out_ctl_i.bytes;
    grp_o.nbytes     = out_q.fail ? '0 : out_ctl_i.nbytes;
    grp_o.lit_mask   = out_q.fail ? '0 : lit;
    grp_o.block_last = out_q.cut || out_q.fail;
    grp_o.job_last   = out_ctl_i.last || out_q.fail;
    grp_o.err        = out_q.fail ? out_q.err : ErrNone;
    slot             = 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (start[lane] && !out_q.fail && slot < MaxMatchStarts) begin
        grp_o.starts[slot].valid = 1'b1;
        grp_o.starts[slot].lane = LaneW'(lane);
        grp_o.starts[slot].len = len[lane];
        grp_o.starts[slot].distance = (lane == Lanes - 1 && defer_take) ? out_q.defer.distance
                                                                        : out_q.distance[lane];
        slot++;
      end
    end
  end

  assign grp_push_o = adv_i && out_ctl_i.valid && !out_q.dead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q       <= '0;
      open_q      <= '0;
      cur_q       <= '0;
      match_cnt_q <= '0;
      dead_q      <= 1'b0;
      dead_job_q  <= '0;
    end else if (adv_i) begin
      out_q <= out_d;
      if (sel_ctl_i.valid) begin
        open_q <= sel_live ? open_d : '0;
        cur_q  <= cur_d;
      end
      if (out_ctl_i.valid && !out_q.dead) begin
        match_cnt_q <= grp_o.block_last ? '0
                     : match_cnt_q + MatchCntW'(grp_o.starts[0].valid)
                                   + MatchCntW'(grp_o.starts[1].valid)
                                   + MatchCntW'(grp_o.starts[2].valid);
      end
      if (sel_fail && !sel_ctl_i.last) begin
        dead_q     <= 1'b1;
        dead_job_q <= sel_ctl_i.job;
      end else if (sel_dead && sel_ctl_i.last) begin
        dead_q <= 1'b0;
      end
    end
  end

  `ABZ_ASSERT(DeferMidBlock_A,
              out_q.defer.valid && out_ctl_i.valid |-> sel_ctl_i.valid && !sel_ctl_i.head)
  `ABZ_ASSERT(ContOnlyWhenOpen_A,
              sel_live && open_q.valid && open_q.cont_now && !sel_ctl_i.head |-> cont_i)
  `ABZ_ASSERT(StartsFit_A, grp_push_o |-> $countones(out_q.start)
                           + 32'(defer_take) <= MaxMatchStarts)
  `ABZ_ASSERT(BlockMatches_A, match_cnt_q <= MatchCntW'(BlockMaxTokens))
  `ABZ_ASSERT(NothingOpenAtCut_A, sel_live && sel_cut_q |-> !open_d.valid && !out_d.defer.valid)
  `ABZ_ASSERT(NoContinuationAtCut_A, cont_d.valid |-> !next_cut)
  `ABZ_ASSERT(DictNotPushed_A, sel_ctl_i.valid && sel_ctl_i.dict |-> out_d.dead && !len_push_o)
  `ABZ_ASSERT(
      PushedLength_A,
      len_push_o && adv_i |-> len_o >= MatchLenW'(MinMatch) && len_o <= MatchLenW'(MaxMatch))

`ifndef SYNTHESIS
  // Flag a pushed match whose candidate lies in the job's dictionary
  logic into_dict;

  always_comb begin
    into_dict = 1'b0;
    for (int slot = 0; slot < MaxMatchStarts; slot++) begin
      if (grp_o.starts[slot].valid
          && (LenW'(grp_o.starts[slot].distance) > LenW'({out_ctl_i.gidx, grp_o.starts[slot].lane})))
      begin
        into_dict = 1'b1;
      end
    end
  end

  `ABZ_COVER(MatchIntoDict_C, grp_push_o && into_dict)
`endif

endmodule
