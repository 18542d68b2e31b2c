// Flop FIFO, first word fall-through

module abz_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 4,
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  T                  in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output T                  out_data_o,
    output logic [CountW-1:0] count_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  T                  mem_q    [Depth];
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic              push;
  logic              pop;

  assign in_ready_o  = (count_q != CountW'(Depth));
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = mem_q[rd_ptr_q];
  assign count_o     = count_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // Advance a pointer with wrap at the depth
  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // Store data without reset
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // Check the count only where its width can exceed the depth
  if ((2 ** CountW) - 1 > Depth) begin : g_count_check
    `ABZ_ASSERT(CountInRange_A, count_q <= CountW'(Depth))
  end
  `ABZ_ASSERT(PointersAgree_A,
              (count_q == '0 || count_q == CountW'(Depth)) |-> wr_ptr_q == rd_ptr_q)
  `ABZ_ASSERT_HANDSHAKE(OutHold_A, out_valid_o, out_ready_i, out_data_o)

endmodule
