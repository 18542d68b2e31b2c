// In-order reply model

module abz_formal_reply #(
    parameter  int unsigned DataW = 4,
    parameter  int unsigned Depth = 8,
    localparam int unsigned PtrW  = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // requests to answer, in order
    input  logic             push_i,
    input  logic [DataW-1:0] push_data_i,
    // answers, raised when picked and held until taken
    input  logic             pick_i,
    input  logic             ready_i,
    output logic             valid_o,
    output logic [DataW-1:0] data_o,
    output logic [   PtrW:0] count_o
);

  logic [DataW-1:0] queue_q  [Depth];
  logic [ PtrW-1:0] wr_ptr_q;
  logic [ PtrW-1:0] rd_ptr_q;
  logic [   PtrW:0] count_q;
  logic             valid_q;
  logic             pop;

  assign pop     = valid_q && ready_i;
  assign valid_o = valid_q;
  assign data_o  = queue_q[rd_ptr_q];
  assign count_o = count_q;

  // Raise the head answer when picked and hold it until taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      valid_q  <= 1'b0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + (PtrW + 1)'(push_i) - (PtrW + 1)'(pop);
      if (pop) begin
        valid_q <= 1'b0;
      end else if (!valid_q && pick_i && (count_q != '0)) begin
        valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      queue_q[wr_ptr_q] <= push_data_i;
    end
  end

endmodule
