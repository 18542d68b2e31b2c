// FIFO formal harness

module abz_fifo_formal #(
    parameter  int unsigned Depth  = 4,
    parameter  int unsigned DataW  = 8,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic [DataW-1:0] in_data_i,
    input logic             out_ready_i,
    input logic             pick_i
);

  logic              in_ready;
  logic              out_valid;
  logic [ DataW-1:0] out_data;
  logic [CountW-1:0] count;

  abz_fifo #(
      .T    (logic [DataW-1:0]),
      .Depth(Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // Tracked word
  logic              push;
  logic              pop;
  logic [CountW-1:0] model_count;
  logic              armed;
  logic [CountW-1:0] ahead;
  logic              tracked_pop;
  logic [ DataW-1:0] tracked_data;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  abz_track_word #(
      .DataW (DataW),
      .CountW(CountW)
  ) u_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (push),
      .pop_i         (pop),
      .in_data_i     (in_data_i),
      .pick_i        (pick_i),
      .count_o       (model_count),
      .armed_o       (armed),
      .ahead_o       (ahead),
      .tracked_pop_o (tracked_pop),
      .tracked_data_o(tracked_data)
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

  // Check the count against an independent model
  always_comb begin
    if (rst_ni) begin
      assert (count == model_count);
      assert (count <= CountW'(Depth));
      assert (in_ready == (count != CountW'(Depth)));
      assert (out_valid == (count != '0));
    end
  end

  // Check that the tracked word leaves intact and in its turn
  always_comb begin
    if (rst_ni && tracked_pop) begin
      assert (out_data == tracked_data);
    end
    if (rst_ni && armed) begin
      assert (ahead < model_count);
    end
  end

`endif

endmodule
