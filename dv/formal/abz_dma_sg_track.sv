// Scatter-gather job tracker

module abz_dma_sg_track
  import abz_pkg::*;
  import abz_formal_pkg::*;
#(
    parameter int unsigned       PosW       = 14,
    parameter int unsigned       JobLenW    = 8,
    parameter int unsigned       EntLenW    = 6,
    parameter int unsigned       RegionBit  = 8,
    parameter int unsigned       ListBursts = 8,
    parameter logic [AxiIdW-1:0] DataId     = '0,
    parameter logic [AxiIdW-1:0] ListId     = '0,
    parameter bit                MarkOnly   = 1'b1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // job requests and the entries of their lists
    input  logic                req_take_i,
    input  buf_req_t            req_i,
    input  addr_t [2:0]         req_ent_addr_i,
    input  len_t  [2:0]         req_ent_len_i,
    // read channels
    input  logic                ar_valid_i,
    input  logic                ar_ready_i,
    input  logic  [ AxiIdW-1:0] ar_id_i,
    input  addr_t               ar_addr_i,
    input  logic  [AxiLenW-1:0] ar_len_i,
    input  logic                r_take_i,
    input  logic  [ AxiIdW-1:0] r_id_i,
    input  logic                r_err_i,
    input  logic                r_last_i,
    // extents of a destination walk
    input  logic                ext_take_i,
    input  extent_t             ext_i,
    // stream of a source walk
    input  logic                out_take_i,
    input  beat_t               out_i,
    // what the client owes
    output logic  [        2:0] next_job_o,
    output logic  [        1:0] open_jobs_o,
    output logic                list_ar_o,
    output logic                list_ar_ok_o,
    output logic                list_ar_current_o,
    output logic                ext_ok_o,
    output logic                lanes_ok_o,
    output logic                count_ok_o,
    // the current job takes bytes from two entries or more
    output logic                out_multi_o
);

  localparam int unsigned Entries = 3;
  localparam int unsigned BeatOffW = $clog2(BeatBytes);
  localparam int unsigned QueuePtrW = $clog2(ListBursts);

  typedef logic [PosW-1:0] pos_t;

  // Jobs, one slot per job number parity
  logic [        2:0] job_num_q  [2];
  pos_t               list_q     [2];
  logic [        1:0] count_q    [2];
  logic [JobLenW-1:0] len_q      [2];
  pos_t               ent_addr_q [2][Entries];
  logic [EntLenW-1:0] ent_len_q  [2][Entries];
  logic               failed_q   [2];
  logic               used_q     [2];
  logic [        2:0] job_wr_q;
  logic [        2:0] job_out_q;
  logic [        2:0] jobs_seen_q;
  pos_t               out_off_q;

  // Sums over the entries of each slot
  pos_t               start      [2][Entries];
  pos_t               total      [2];
  pos_t               need_end   [2];
  logic               slot_open  [2];

  assign open_jobs_o = 2'(job_wr_q - job_out_q);
  assign next_job_o  = job_wr_q;

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      logic [1:0] need;
      logic       found;
      pos_t       sum;
      sum   = '0;
      need  = count_q[s] - 2'd1;
      found = 1'b0;
      for (int unsigned i = 0; i < Entries; i++) begin
        start[s][i] = sum;
        if (2'(i) < count_q[s]) begin
          sum = sum + pos_t'(ent_len_q[s][i]);
          if (!found && (sum >= pos_t'(len_q[s]))) begin
            need  = 2'(i);
            found = 1'b1;
          end
        end
      end
      total[s] = sum;
      // A job of length 0 needs no entry
      need_end[s] = (len_q[s] == '0) ? list_q[s]
                                      : list_q[s] + pos_t'({need, 4'd0}) + pos_t'(SgEntryBytes);
      slot_open[s] = used_q[s] && (3'(job_num_q[s] - job_out_q) < 3'(open_jobs_o));
    end
  end

  // Find the memory address of stream byte k of the job in a slot, and where its entry ends
  typedef struct packed {
    logic hit;
    pos_t addr;
    pos_t room;
  } spot_t;

  function automatic spot_t locate(input logic slot, input pos_t k);
    spot_t spot;
    spot = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      if ((2'(i) < count_q[slot]) && (k >= start[slot][i])
          && (k < start[slot][i] + pos_t'(ent_len_q[slot][i]))) begin
        spot.hit  = 1'b1;
        spot.addr = ent_addr_q[slot][i] + (k - start[slot][i]);
        spot.room = start[slot][i] + pos_t'(ent_len_q[slot][i]);
      end
    end
    if (k >= pos_t'(len_q[slot])) begin
      spot.hit = 1'b0;
    end
    return spot;
  endfunction

  // Check each list burst, in the cycle it is first presented, against the list of the job
  // whose region it reads. The region gives the job number modulo 8. A walk can still present a
  // burst of a job it has ended, because its request may wait for the AR channel, so a burst of
  // an older job that has left its slot is accepted unchecked, and only a burst of a job not yet
  // requested, or of a later job while an earlier one is still open, breaks the order.
  logic       ar_stalled_q;
  logic       list_new;
  logic       list_take;
  logic [2:0] ar_job;
  logic       ar_slot;
  logic       ar_here;
  logic [2:0] ar_age;
  pos_t       ar_first;
  pos_t       ar_last;

  assign list_new  = ar_valid_i && !ar_stalled_q && (ar_id_i == ListId);
  assign list_take = ar_valid_i && ar_ready_i && (ar_id_i == ListId);
  assign list_ar_o = list_new;
  assign ar_job    = ar_addr_i[RegionBit+:3];
  assign ar_slot   = ar_job[0];
  assign ar_here   = used_q[ar_slot] && (job_num_q[ar_slot] == ar_job);
  assign ar_age    = job_wr_q - 3'd1 - ar_job;
  assign ar_first  = pos_t'(ar_addr_i);
  assign ar_last   = ar_first + pos_t'({ar_len_i, 5'd0});
  assign list_ar_ok_o = (ar_addr_i[AxiAddrW-1:PosW] == '0)
                     && (ar_here ? ((len_q[ar_slot] != '0)
                                    && (ar_first + pos_t'(BeatBytes) > list_q[ar_slot])
                                    && (ar_last < list_q[ar_slot]
                                                  + pos_t'({count_q[ar_slot], 4'd0})))
                                 : ((ar_age >= 3'd2) && (ar_age <= 3'd5) && (ar_age < jobs_seen_q)));
  assign list_ar_current_o = (ar_job == job_out_q) || (3'(ar_job - job_out_q) >= 3'(open_jobs_o));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_stalled_q <= 1'b0;
    end else begin
      ar_stalled_q <= ar_valid_i && !ar_ready_i;
    end
  end

  // Keep each list burst with the job number it was read for
  logic [         2:0] burst_job_q [ListBursts];
  pos_t                burst_addr_q[ListBursts];
  logic [QueuePtrW-1:0] burst_wr_q;
  logic [QueuePtrW-1:0] burst_rd_q;
  logic [         1:0] beat_q;
  logic                list_r;
  logic [         2:0] r_job;
  pos_t                r_addr;
  logic                r_slot;

  assign list_r = r_take_i && (r_id_i == ListId);
  assign r_job  = burst_job_q[burst_rd_q];
  assign r_slot = r_job[0];
  assign r_addr = burst_addr_q[burst_rd_q] + pos_t'({beat_q, 5'd0});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_wr_q <= '0;
      burst_rd_q <= '0;
      beat_q     <= '0;
    end else begin
      if (list_take) begin
        burst_wr_q <= burst_wr_q + 1'b1;
      end
      if (list_r) begin
        beat_q <= r_last_i ? '0 : beat_q + 2'd1;
        if (r_last_i) begin
          burst_rd_q <= burst_rd_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (list_take) begin
      burst_job_q[burst_wr_q]  <= ar_job;
      burst_addr_q[burst_wr_q] <= {ar_first[PosW-1:BeatOffW], BeatOffW'(0)};
    end
  end

  // Expected end of the job at the output
  logic       out_slot;
  pos_t       out_len;
  pos_t       out_total;
  logic       out_failed;
  pos_t       ext_end;
  pos_t       out_end;

  assign out_slot   = job_out_q[0];
  assign out_len    = pos_t'(len_q[out_slot]);
  assign out_total  = total[out_slot];
  assign out_failed = failed_q[out_slot];

  always_comb begin
    logic       found;
    pos_t       first_len;
    found     = 1'b0;
    first_len = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      if (!found && (2'(i) < count_q[out_slot]) && (ent_len_q[out_slot][i] != '0)) begin
        found     = 1'b1;
        first_len = pos_t'(ent_len_q[out_slot][i]);
      end
    end
    out_multi_o = found && (out_len > first_len) && (out_total > first_len);
  end

  function automatic logic end_ok(input pos_t end_pos, input err_e err);
    if (out_failed) begin
      return err == ErrSgRead;
    end
    if (out_total < out_len) begin
      return (err == ErrSgShort) && (end_pos == out_total);
    end
    return (err == ErrNone) && (end_pos == out_len);
  endfunction

  // Check each extent against the next piece of the list
  spot_t ext_at;

  assign ext_at  = locate(out_slot, out_off_q);
  assign ext_end = out_off_q + pos_t'(ext_i.len);

  always_comb begin
    ext_ok_o = (open_jobs_o != '0) && (ext_i.addr[AxiAddrW-1:PosW] == '0)
            && (ext_i.len[LenW-1:PosW] == '0);
    if (ext_i.len != '0) begin
      if (!ext_at.hit || (pos_t'(ext_i.addr) != ext_at.addr) || (ext_end > ext_at.room)
          || (ext_end > out_len)) begin
        ext_ok_o = 1'b0;
      end
    end else if (!ext_i.last) begin
      ext_ok_o = 1'b0;
    end
    if (ext_i.last ? !end_ok(ext_end, ext_i.err) : (ext_i.err != ErrNone)) begin
      ext_ok_o = 1'b0;
    end
  end

  // Compare every delivered byte with the memory byte it stands for
  assign out_end = out_off_q + pos_t'(out_i.nbytes);

  always_comb begin
    lanes_ok_o = 1'b1;
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      spot_t at;
      at = locate(out_slot, out_off_q + pos_t'(b));
      if ((BeatCntW'(b) < out_i.nbytes)
          && (!at.hit || (out_i.data[8*b+:8] != rd_byte(addr_t'(at.addr), DataId, MarkOnly)))) begin
        lanes_ok_o = 1'b0;
      end
    end
  end

  assign count_ok_o = (open_jobs_o != '0)
                   && (out_i.last ? end_ok(out_end, out_i.err)
                                  : ((out_i.nbytes == BeatCntW'(BeatBytes)) && (out_i.err == ErrNone)
                                     && (out_end < out_len)));

  // Step the jobs and the output cursor
  logic out_step;
  pos_t out_next;
  logic out_done;

  assign out_step = ext_take_i || out_take_i;
  assign out_next = ext_take_i ? ext_end : out_end;
  assign out_done = ext_take_i ? ext_i.last : out_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_wr_q    <= '0;
      job_out_q   <= '0;
      jobs_seen_q <= '0;
      out_off_q <= '0;
      for (int unsigned s = 0; s < 2; s++) begin
        failed_q[s]  <= 1'b0;
        used_q[s]    <= 1'b0;
        job_num_q[s] <= 3'(s);
        count_q[s]   <= '0;
        len_q[s]     <= '0;
        list_q[s]    <= '0;
      end
    end else begin
      if (req_take_i) begin
        job_wr_q <= job_wr_q + 3'd1;
        if (jobs_seen_q != '1) begin
          jobs_seen_q <= jobs_seen_q + 3'd1;
        end
      end
      if (out_step) begin
        out_off_q <= out_done ? '0 : out_next;
        if (out_done) begin
          job_out_q <= job_out_q + 3'd1;
        end
      end
      if (list_r && r_err_i && (job_num_q[r_slot] == r_job) && slot_open[r_slot]
          && (len_q[r_slot] != '0)
          && (r_addr < need_end[r_slot])
          && (r_addr + pos_t'(BeatBytes) > list_q[r_slot])) begin
        failed_q[r_slot] <= 1'b1;
      end
      if (req_take_i) begin
        failed_q[job_wr_q[0]]  <= 1'b0;
        used_q[job_wr_q[0]]    <= 1'b1;
        job_num_q[job_wr_q[0]] <= job_wr_q;
        list_q[job_wr_q[0]]    <= pos_t'(req_i.addr);
        count_q[job_wr_q[0]]   <= 2'(req_i.sg_count);
        len_q[job_wr_q[0]]     <= JobLenW'(req_i.len);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take_i) begin
      for (int unsigned i = 0; i < Entries; i++) begin
        ent_addr_q[job_wr_q[0]][i] <= pos_t'(req_ent_addr_i[i]);
        ent_len_q[job_wr_q[0]][i]  <= EntLenW'(req_ent_len_i[i]);
      end
    end
  end

endmodule
