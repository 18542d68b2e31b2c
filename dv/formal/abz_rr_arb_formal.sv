// Round-robin arbiter formal harness

module abz_rr_arb_formal #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned WaitW = $clog2(N + 1)
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         advance_i
);

  logic [   N-1:0] gnt;
  logic [IdxW-1:0] gnt_idx;

  abz_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .advance_i(advance_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  // Count grants taken by others while a request waits
  logic [N-1:0][WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!req_i[i] || (gnt[i] && advance_i)) begin
          wait_q[i] <= '0;
        end else if (advance_i) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  // Reset once at the start, then run free
  always_comb begin
    assume (init_q ? rst_ni : !rst_ni);
  end

  // Check the grant vector and the bound on waiting
  always_comb begin
    if (rst_ni) begin
      assert ((gnt & (gnt - 1'b1)) == '0);
      assert ((gnt & ~req_i) == '0);
      assert ((req_i == '0) || (gnt != '0));
      assert ((gnt == '0) || (gnt[gnt_idx]));
      for (int unsigned i = 0; i < N; i++) begin
        assert (wait_q[i] < WaitW'(N));
      end
    end
  end
`endif

endmodule
