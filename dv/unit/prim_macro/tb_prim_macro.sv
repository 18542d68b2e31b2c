// RAM wrappers on the macro models

module tb_prim_macro;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int   errors = 0;

  always #5 clk_i = ~clk_i;

  // Flop and RAM FIFOs compared cycle by cycle
  localparam int unsigned Pairs = 7;
  logic [Pairs-1:0] pair_done;
  int               pair_errors[Pairs];

  tb_fifo_pair #(.Width(8), .Depth(2)) u_pair_2x8 (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .done_o  (pair_done[0]),
    .errors_o(pair_errors[0])
  );
  tb_fifo_pair #(.Width(16), .Depth(3)) u_pair_3x16 (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .done_o  (pair_done[1]),
    .errors_o(pair_errors[1])
  );
  tb_fifo_pair #(.Width(8), .Depth(5)) u_pair_5x8 (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .done_o  (pair_done[2]),
    .errors_o(pair_errors[2])
  );
  tb_fifo_pair #(.Width(130), .Depth(5)) u_pair_5x130 (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .done_o  (pair_done[3]),
    .errors_o(pair_errors[3])
  );
  tb_fifo_pair #(.Width(12), .Depth(40)) u_pair_40x12 (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .done_o  (pair_done[4]),
    .errors_o(pair_errors[4])
  );
  tb_fifo_pair #(.Width(130), .Depth(40)) u_pair_40x130 (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .done_o  (pair_done[5]),
    .errors_o(pair_errors[5])
  );
  tb_fifo_pair #(.Width(33), .Depth(200)) u_pair_200x33 (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .done_o  (pair_done[6]),
    .errors_o(pair_errors[6])
  );

  initial begin
    repeat (3) @(posedge clk_i);
    #2 rst_ni = 1'b1;

    wait (pair_done == '1);
    for (int pair = 0; pair < Pairs; pair++) begin
      errors += pair_errors[pair];
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #5ms;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
