// Read client job tracker

module abz_dma_rd_job_track
  import abz_pkg::*;
  import abz_formal_pkg::*;
#(
    parameter int unsigned PosW = 14,
    parameter int unsigned JobLenW = 8,
    parameter logic [AxiIdW-1:0] Id = '0,
    parameter bit MarkOnly = 1'b0
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // job requests of the client
    input  logic                req_take_i,
    input  addr_t               req_addr_i,
    input  len_t                req_len_i,
    // dictionary read as a job of its own ahead of the request's buffer
    input  logic                req_dict_i,
    input  addr_t               req_dict_addr_i,
    input  len_t                req_dict_len_i,
    // read bursts of the client's ID
    input  logic                ar_take_i,
    input  addr_t               ar_addr_i,
    input  logic  [AxiLenW-1:0] ar_len_i,
    // delivered stream
    input  logic                out_take_i,
    input  beat_t               out_i,
    // what the client owes
    output logic  [        1:0] open_jobs_o,
    output logic                ar_expected_o,
    output logic                ar_addr_ok_o,
    output logic                ar_len_ok_o,
    output logic                lanes_ok_o,
    output logic                count_ok_o
);

  localparam int unsigned MaxJobs = 2;
  localparam int unsigned BeatOffW = $clog2(BeatBytes);
  localparam int unsigned BurstOffW = $clog2(BurstBytes);

  typedef logic [PosW-1:0] pos_t;

  pos_t               job_addr_q [MaxJobs];
  logic [JobLenW-1:0] job_len_q  [MaxJobs];
  logic [        1:0] job_wr_q;
  logic [        1:0] job_ar_q;
  logic [        1:0] job_out_q;
  logic               ar_busy_q;
  pos_t               ar_pos_q;
  pos_t               ar_end_q;
  pos_t               out_off_q;
  logic [        1:0] ar_pending;
  logic               skip_empty;
  pos_t               exp_pos;
  pos_t               exp_end;
  pos_t               block_end;
  pos_t               seg_end;
  logic [AxiLenW-1:0] exp_len;
  pos_t               out_addr;
  pos_t               out_len;
  pos_t               out_end;

  assign open_jobs_o = job_wr_q - job_out_q;
  assign ar_pending = job_wr_q - job_ar_q;

  // Find where the next burst must start and end
  assign exp_pos = ar_busy_q ? ar_pos_q : job_addr_q[job_ar_q[0]];
  assign exp_end = ar_busy_q ? ar_end_q : job_addr_q[job_ar_q[0]] + pos_t'(job_len_q[job_ar_q[0]]);
  assign skip_empty = !ar_busy_q && (ar_pending != '0) && (job_len_q[job_ar_q[0]] == '0);
  assign ar_expected_o = ar_busy_q || ((ar_pending != '0) && (job_len_q[job_ar_q[0]] != '0));
  assign block_end = {exp_pos[PosW-1:BurstOffW], BurstOffW'(0)} + pos_t'(BurstBytes);
  assign seg_end = (exp_end < block_end) ? exp_end : block_end;
  assign exp_len = AxiLenW'((seg_end - pos_t'(1)) >> BeatOffW) - AxiLenW'(exp_pos >> BeatOffW);

  assign ar_addr_ok_o = (ar_addr_i[AxiAddrW-1:PosW] == '0)
                     && (pos_t'(ar_addr_i) == {exp_pos[PosW-1:BeatOffW], BeatOffW'(0)});
  assign ar_len_ok_o = (ar_len_i == exp_len);

  // Compare every delivered byte with the memory byte it stands for
  assign out_addr = job_addr_q[job_out_q[0]];
  assign out_len = pos_t'(job_len_q[job_out_q[0]]);
  assign out_end = out_off_q + pos_t'(out_i.nbytes);

  always_comb begin
    lanes_ok_o = 1'b1;
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      if ((BeatCntW'(b) < out_i.nbytes) && (out_i.data[8*b+:8] != rd_byte(
              addr_t'(out_addr + out_off_q + pos_t'(b)), Id, MarkOnly
          ))) begin
        lanes_ok_o = 1'b0;
      end
    end
  end

  assign count_ok_o = out_i.last ? (out_end == out_len)
                                 : ((out_i.nbytes == BeatCntW'(BeatBytes)) && (out_end < out_len));

  // Step the AR cursor over each burst and over empty jobs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_wr_q  <= '0;
      job_ar_q  <= '0;
      job_out_q <= '0;
      ar_busy_q <= 1'b0;
      ar_pos_q  <= '0;
      ar_end_q  <= '0;
      out_off_q <= '0;
    end else begin
      if (req_take_i) begin
        job_wr_q <= job_wr_q + (req_dict_i ? 2'd2 : 2'd1);
      end
      if (skip_empty) begin
        job_ar_q <= job_ar_q + 2'd1;
      end else if (ar_take_i && ar_expected_o) begin
        ar_pos_q  <= seg_end;
        ar_end_q  <= exp_end;
        ar_busy_q <= (seg_end != exp_end);
        if (seg_end == exp_end) begin
          job_ar_q <= job_ar_q + 2'd1;
        end
      end
      if (out_take_i) begin
        out_off_q <= out_i.last ? '0 : out_end;
        if (out_i.last) begin
          job_out_q <= job_out_q + 2'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take_i && req_dict_i) begin
      job_addr_q[job_wr_q[0]]  <= pos_t'(req_dict_addr_i);
      job_len_q[job_wr_q[0]]   <= JobLenW'(req_dict_len_i);
      job_addr_q[!job_wr_q[0]] <= pos_t'(req_addr_i);
      job_len_q[!job_wr_q[0]]  <= JobLenW'(req_len_i);
    end else if (req_take_i) begin
      job_addr_q[job_wr_q[0]] <= pos_t'(req_addr_i);
      job_len_q[job_wr_q[0]]  <= JobLenW'(req_len_i);
    end
  end

endmodule
