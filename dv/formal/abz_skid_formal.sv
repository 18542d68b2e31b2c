// Skid buffer formal harness

module abz_skid_formal #(
    parameter int unsigned DataW = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic [DataW-1:0] in_data_i,
    input logic             out_ready_i,
    input logic             pick_i
);

  localparam int unsigned CountW = 2;

  logic             in_ready;
  logic             out_valid;
  logic [DataW-1:0] out_data;

  abz_skid #(
      .T(logic [DataW-1:0])
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data)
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

  // Check occupancy and that a slice with room accepts
  always_comb begin
    if (rst_ni) begin
      assert (model_count <= 2'd2);
      assert (out_valid == (model_count != '0));
      assert ((model_count == 2'd2) || in_ready);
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

  // Check that the output holds while stalled
  always_ff @(posedge clk_i) begin
    if (init_q && rst_ni && $past(rst_ni) && $past(out_valid && !out_ready_i)) begin
      assert (out_valid && (out_data == $past(out_data)));
    end
  end
`endif

endmodule
