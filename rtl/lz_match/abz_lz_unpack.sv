// Match finder source unpacker

module abz_lz_unpack
  import abz_pkg::*;
  import abz_lz_match_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           job_valid_i,
    output logic           job_ready_o,
    // Only the tag, the effort, the dictionary length and the save flag are taken from the job
    /* verilator lint_off UNUSEDSIGNAL */
    input  cjob_t          job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           src_valid_i,
    output logic           src_ready_o,
    input  beat_t          src_i,
    output logic           grp_valid_o,
    input  logic           grp_ready_i,
    output lz_ctl_t        grp_o,
    output logic           dict_sum_valid_o,
    output logic           dict_sum_used_o,
    output logic           dict_sum_fail_o,
    output logic    [31:0] dict_sum_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned Slots = 2;
  localparam int unsigned GroupsPerBeat = BeatBytes / Lanes;
  localparam int unsigned GrpSelW = $clog2(GroupsPerBeat);
  localparam int unsigned SumDelay = 3;

  typedef struct packed {
    beat_t                beat;
    tag_t                 tag;
    logic [JobSeqW-1:0]   job;
    logic                 dict;
    logic                 save;
    effort_t              effort;
    logic [LaneW-1:0]     pad;
    logic [GroupIdxW-1:0] lead;
  } slot_t;

  logic                  job_active_q;
  tag_t                  job_tag_q;
  logic  [  JobSeqW-1:0] job_seq_q;
  logic                  in_dict_q;
  logic                  in_drop_q;
  logic                  job_save_q;
  effort_t               job_effort_q;
  logic  [    LaneW-1:0] job_pad_q;
  logic  [GroupIdxW-1:0] job_lead_q;
  // Keep both beats in flops, because the head and the beat behind it are read every cycle
  slot_t                 slot_q       [Slots];
  slot_t                 slot_d       [Slots];
  logic  [          1:0] count_q;
  logic  [          1:0] count_mid;
  logic  [  GrpSelW-1:0] grp_sel_q;
  logic                  grp_first_q;
  logic                  grp_head_q;
  logic  [GroupIdxW-1:0] gidx_q;
  logic                  job_take;
  logic                  src_take;
  logic                  src_keep;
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
  logic                  head_dict;
  logic  [  Lanes*8-1:0] group_bytes;
  logic  [  Lanes*8-1:0] dict_prev_q;
  logic  [2*Lanes*8-1:0] dict_span;

  // Accept one job, then its dictionary beats and its source beats, each up to its last
  assign job_ready_o = !job_active_q;
  assign job_take = job_valid_i && job_ready_o;
  assign src_ready_o = job_active_q && (count_q < 2'(Slots));
  assign src_take = src_valid_i && src_ready_o;

  // Drop the source after a failed dictionary, and an empty last dictionary beat, at the input
  assign src_keep = src_take && !in_drop_q
                 && !(in_dict_q && src_i.last && (src_i.nbytes == '0) && (src_i.err == ErrNone));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_active_q <= 1'b0;
      job_tag_q    <= '0;
      job_seq_q    <= '0;
      in_dict_q    <= 1'b0;
      in_drop_q    <= 1'b0;
      job_save_q   <= 1'b0;
      job_effort_q <= '0;
      job_pad_q    <= '0;
      job_lead_q   <= '0;
    end else begin
      if (job_take) begin
        job_active_q <= 1'b1;
        job_tag_q    <= job_i.tag;
        job_seq_q    <= job_seq_q + 1'b1;
        in_dict_q    <= (job_i.dict.len != '0);
        in_drop_q    <= 1'b0;
        job_save_q   <= job_i.stream.save;
        job_effort_q <= job_i.effort;
        job_pad_q    <= LaneW'(-job_i.dict.len);
        job_lead_q   <= '0 - ((GroupIdxW'(job_i.dict.len) + GroupIdxW'(Lanes - 1)) >> LaneW);
      end else if (src_take && src_i.last) begin
        if (in_dict_q) begin
          in_dict_q <= 1'b0;
          in_drop_q <= (src_i.err != ErrNone);
        end else begin
          job_active_q <= 1'b0;
        end
      end
    end
  end

  // Cut the head beat into groups
  assign head_valid = (count_q != '0);
  assign head = slot_q[0].beat;
  assign head_dict = slot_q[0].dict;
  assign offset = BeatCntW'({grp_sel_q, {LaneW{1'b0}}});
  assign has_bytes = (head.nbytes > offset);
  assign remain = head.nbytes - offset;
  assign ends_here = (remain <= BeatCntW'(Lanes)) || !has_bytes;
  assign grp_bytes  = (head.err != ErrNone || !has_bytes) ? '0
                    : ends_here ? (LaneW + 1)'(remain) : (LaneW + 1)'(Lanes);

  // Hold the fourth group of a full source beat until the next beat shows whether it ends the job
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
        grp_last    = ends_here && !head_dict;
        head_done   = ends_here;
      end else if (head_dict || (grp_sel_q != GrpSelW'(GroupsPerBeat - 1))) begin
        grp_valid_o = 1'b1;
        head_done   = (grp_sel_q == GrpSelW'(GroupsPerBeat - 1));
      end else if (count_q == 2'd2) begin
        grp_valid_o = 1'b1;
        head_done = 1'b1;
        absorb_next = slot_q[1].beat.last && (slot_q[1].beat.nbytes == '0)
                    && (slot_q[1].beat.err == ErrNone) && !slot_q[1].dict;
        grp_last = absorb_next;
      end
    end
  end

  assign grp_take    = grp_valid_o && grp_ready_i;
  assign pop_one     = grp_take && head_done && !absorb_next;
  assign pop_two     = grp_take && head_done && absorb_next;

  // Align the dictionary to its end: each group takes the pad lanes' bytes from the one before
  assign group_bytes = head.data[grp_sel_q*Lanes*8+:Lanes*8];
  assign dict_span   = {group_bytes, grp_first_q ? '0 : dict_prev_q};

  always_comb begin
    grp_o        = '0;
    grp_o.valid  = grp_valid_o;
    grp_o.first  = grp_first_q;
    grp_o.head   = grp_head_q && !(head_dict && head.err == ErrNone);
    grp_o.dict   = head_dict && (head.err == ErrNone);
    grp_o.save   = slot_q[0].save;
    grp_o.pad    = (grp_o.dict && grp_first_q) ? slot_q[0].pad : '0;
    grp_o.last   = grp_last;
    grp_o.job    = slot_q[0].job;
    grp_o.effort = slot_q[0].effort;
    grp_o.tag    = slot_q[0].tag;
    grp_o.err    = head.err;
    grp_o.bytes  = grp_o.dict ? dict_span[(Lanes-32'(slot_q[0].pad))*8+:Lanes*8] : group_bytes;
    grp_o.nbytes = grp_o.dict ? (LaneW + 1)'(Lanes) : grp_bytes;
    grp_o.gidx   = !grp_first_q ? gidx_q : head_dict ? slot_q[0].lead : '0;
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
    if (src_keep) begin
      slot_d[count_mid[0]] = '{
          beat: src_i,
          tag: job_tag_q,
          job: job_seq_q,
          dict: in_dict_q,
          save: job_save_q,
          effort: job_effort_q,
          pad: job_pad_q,
          lead: job_lead_q
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      grp_sel_q   <= '0;
      grp_first_q <= 1'b1;
      grp_head_q  <= 1'b1;
      gidx_q      <= '0;
      dict_prev_q <= '0;
    end else begin
      count_q <= count_mid + 2'(src_keep);
      if (grp_take) begin
        grp_sel_q   <= head_done ? '0 : grp_sel_q + 1'b1;
        grp_first_q <= grp_last;
        grp_head_q  <= grp_last || (grp_head_q && grp_o.dict);
        gidx_q      <= grp_o.gidx + 1'b1;
        if (grp_o.dict) begin
          dict_prev_q <= group_bytes;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q <= slot_d;
  end

  // Sum the dictionary bytes before they are aligned, a cycle after the group leaves, to keep the
  // sum off the group path
  logic                dict_sum_take;
  logic [SumDelay-1:0] sum_dly_q;
  logic [SumDelay-1:0] sum_used_q;
  logic [SumDelay-1:0] sum_fail_q;
  logic                adler_clear_q;
  logic                adler_valid_q;
  logic [ Lanes*8-1:0] adler_bytes_q;
  logic [     LaneW:0] adler_nbytes_q;

  assign dict_sum_take = grp_take && grp_head_q && !grp_o.dict;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adler_clear_q  <= 1'b0;
      adler_valid_q  <= 1'b0;
      adler_bytes_q  <= '0;
      adler_nbytes_q <= '0;
    end else begin
      adler_clear_q <= grp_take && grp_o.dict && grp_first_q;
      adler_valid_q <= grp_take && grp_o.dict;
      if (grp_take && grp_o.dict) begin
        adler_bytes_q  <= group_bytes;
        adler_nbytes_q <= grp_bytes;
      end
    end
  end

  abz_adler32 u_dict_adler (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (adler_clear_q),
      .seed_i   (32'd1),
      .valid_i  (adler_valid_q),
      .data_i   (adler_bytes_q),
      .nbytes_i (4'(adler_nbytes_q)),
      .adler32_o(dict_sum_o)
  );

  // Report the sum of every job once its head group is in, after the Adler-32 latency and the
  // input register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_dly_q  <= '0;
      sum_used_q <= '0;
      sum_fail_q <= '0;
    end else begin
      sum_dly_q  <= {sum_dly_q[SumDelay-2:0], dict_sum_take};
      sum_used_q <= {sum_used_q[SumDelay-2:0], !grp_first_q || head_dict};
      sum_fail_q <= {sum_fail_q[SumDelay-2:0], head_dict};
    end
  end

  // A head group that still comes from the dictionary stream is its read error group
  assign dict_sum_valid_o = sum_dly_q[SumDelay-1];
  assign dict_sum_used_o  = sum_used_q[SumDelay-1];
  assign dict_sum_fail_o  = sum_fail_q[SumDelay-1];

  `ABZ_ASSERT(CountInRange_A, count_q <= 2'(Slots))
  `ABZ_ASSERT(
      FullBeats_A,
      head_valid && !head.last && head.err == ErrNone |-> head.nbytes == BeatCntW'(BeatBytes))
  `ABZ_ASSERT(NoOrphanEmptyBeat_A,
              head_valid && head.last && head.nbytes == '0 && head.err == ErrNone |-> grp_head_q)
  `ABZ_ASSERT(
      DictEndsInLane7_A,
      grp_valid_o && grp_o.head && !grp_first_q && grp_o.err == ErrNone |-> grp_o.gidx == '0)
  `ABZ_ASSERT(DictNeverLast_A, grp_valid_o && grp_o.dict |-> !grp_o.last)
  `ABZ_ASSERT_HANDSHAKE(GrpHold_A, grp_valid_o, grp_ready_i, grp_o)
  `ABZ_ASSERT_KNOWN(GrpValidKnown_A, grp_valid_o)
  `ABZ_COVER(DictPadLanes_C, grp_take && grp_o.dict && grp_first_q && grp_o.pad != '0)

endmodule
