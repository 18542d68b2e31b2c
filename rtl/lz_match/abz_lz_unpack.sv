// Match finder source unpacker

module abz_lz_unpack
  import abz_pkg::*;
  import abz_lz_match_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    job_valid_i,
    output logic    job_ready_o,
    // Only the tag is taken from the job; the source stream marks the job end
    /* verilator lint_off UNUSEDSIGNAL */
    input  cjob_t   job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    src_valid_i,
    output logic    src_ready_o,
    input  beat_t   src_i,
    output logic    grp_valid_o,
    input  logic    grp_ready_i,
    output lz_ctl_t grp_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned Slots = 2;
  localparam int unsigned GroupsPerBeat = BeatBytes / Lanes;
  localparam int unsigned GrpSelW = $clog2(GroupsPerBeat);

  typedef struct packed {
    beat_t              beat;
    tag_t               tag;
    logic [JobSeqW-1:0] job;
  } slot_t;

  logic                  job_active_q;
  tag_t                  job_tag_q;
  logic  [  JobSeqW-1:0] job_seq_q;
  // Keep both beats in flops, because the head and the beat behind it are read every cycle
  slot_t                 slot_q       [Slots];
  slot_t                 slot_d       [Slots];
  logic  [          1:0] count_q;
  logic  [          1:0] count_mid;
  logic  [  GrpSelW-1:0] grp_sel_q;
  logic                  grp_first_q;
  logic  [GroupIdxW-1:0] gidx_q;
  logic                  job_take;
  logic                  src_take;
  logic                  grp_take;
  logic                  pop_one;
  logic                  pop_two;
  logic                  head_valid;
  beat_t                 head;
  logic  [ BeatCntW-1:0] offset;
  logic                  has_bytes;
  logic  [ BeatCntW-1:0] remain;
  logic                  ends_here;
  logic  [      LaneW:0] grp_bytes;
  logic                  head_done;
  logic                  grp_last;
  logic                  absorb_next;

  // Accept one job, then its beats up to the last
  assign job_ready_o = !job_active_q;
  assign job_take    = job_valid_i && job_ready_o;
  assign src_ready_o = job_active_q && (count_q < 2'(Slots));
  assign src_take    = src_valid_i && src_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_active_q <= 1'b0;
      job_tag_q    <= '0;
      job_seq_q    <= '0;
    end else begin
      if (job_take) begin
        job_active_q <= 1'b1;
        job_tag_q    <= job_i.tag;
        job_seq_q    <= job_seq_q + 1'b1;
      end else if (src_take && src_i.last) begin
        job_active_q <= 1'b0;
      end
    end
  end

  // Cut the head beat into groups
  assign head_valid = (count_q != '0);
  assign head = slot_q[0].beat;
  assign offset = BeatCntW'({grp_sel_q, {LaneW{1'b0}}});
  assign has_bytes = (head.nbytes > offset);
  assign remain = head.nbytes - offset;
  assign ends_here = (remain <= BeatCntW'(Lanes)) || !has_bytes;
  assign grp_bytes  = (head.err != ErrNone || !has_bytes) ? '0
                    : ends_here ? (LaneW + 1)'(remain) : (LaneW + 1)'(Lanes);

  // Hold the fourth group of a full beat until the next beat shows whether it ends the job
  always_comb begin
    grp_valid_o = 1'b0;
    grp_last    = 1'b0;
    head_done   = 1'b0;
    absorb_next = 1'b0;
    if (head_valid) begin
      if (head.err != ErrNone) begin
        grp_valid_o = 1'b1;
        grp_last    = 1'b1;
        head_done   = 1'b1;
      end else if (head.last) begin
        grp_valid_o = 1'b1;
        grp_last    = ends_here;
        head_done   = grp_last;
      end else if (grp_sel_q != GrpSelW'(GroupsPerBeat - 1)) begin
        grp_valid_o = 1'b1;
      end else if (count_q == 2'd2) begin
        grp_valid_o = 1'b1;
        head_done = 1'b1;
        absorb_next = slot_q[1].beat.last && (slot_q[1].beat.nbytes == '0)
                    && (slot_q[1].beat.err == ErrNone);
        grp_last = absorb_next;
      end
    end
  end

  assign grp_take = grp_valid_o && grp_ready_i;
  assign pop_one  = grp_take && head_done && !absorb_next;
  assign pop_two  = grp_take && head_done && absorb_next;

  always_comb begin
    grp_o        = '0;
    grp_o.valid  = grp_valid_o;
    grp_o.first  = grp_first_q;
    grp_o.last   = grp_last;
    grp_o.job    = slot_q[0].job;
    grp_o.tag    = slot_q[0].tag;
    grp_o.err    = head.err;
    grp_o.bytes  = head.data[grp_sel_q*Lanes*8+:Lanes*8];
    grp_o.nbytes = grp_bytes;
    grp_o.gidx   = grp_first_q ? '0 : gidx_q;
  end

  // Shift the slots on a pop and fill behind
  always_comb begin
    slot_d    = slot_q;
    count_mid = count_q;
    if (pop_two) begin
      count_mid = count_q - 2'd2;
    end else if (pop_one) begin
      slot_d[0] = slot_q[1];
      count_mid = count_q - 2'd1;
    end
    if (src_take) begin
      slot_d[count_mid[0]] = '{beat: src_i, tag: job_tag_q, job: job_seq_q};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      grp_sel_q   <= '0;
      grp_first_q <= 1'b1;
      gidx_q      <= '0;
    end else begin
      count_q <= count_mid + 2'(src_take);
      if (grp_take) begin
        grp_sel_q   <= head_done ? '0 : grp_sel_q + 1'b1;
        grp_first_q <= grp_last;
        gidx_q      <= grp_o.gidx + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q <= slot_d;
  end

  `ABZ_ASSERT(CountInRange_A, count_q <= 2'(Slots))
  `ABZ_ASSERT(
      FullBeats_A,
      head_valid && !head.last && head.err == ErrNone |-> head.nbytes == BeatCntW'(BeatBytes))
  `ABZ_ASSERT(NoOrphanEmptyBeat_A,
              head_valid && head.last && head.nbytes == '0 && head.err == ErrNone |-> grp_first_q)
  `ABZ_ASSERT_HANDSHAKE(GrpHold_A, grp_valid_o, grp_ready_i, grp_o)
  `ABZ_ASSERT_KNOWN(GrpValidKnown_A, grp_valid_o)

endmodule
