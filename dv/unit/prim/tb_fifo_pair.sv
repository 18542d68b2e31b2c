// Flop and RAM FIFO side by side

module tb_fifo_pair #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 4,
    parameter  int unsigned Cycles = 20000,
    parameter  bit          LateReset = 1'b0,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  typedef logic [Width-1:0] data_t;

  // Traffic phases as push and pop percentages
  localparam int unsigned Phases = 8;
  localparam int unsigned PhaseCycles = (Depth > 40) ? 3 * Depth : 150;
  localparam int unsigned PushPercent[Phases] = '{95, 5, 50, 100, 100, 60, 80, 0};
  localparam int unsigned PopPercent[Phases] = '{5, 95, 50, 100, 60, 100, 80, 100};

  logic               in_valid;
  data_t              in_data;
  logic               out_ready;
  logic               ref_in_ready;
  logic               ref_out_valid;
  data_t              ref_out_data;
  logic  [CountW-1:0] ref_count;
  logic               dut_in_ready;
  logic               dut_out_valid;
  data_t              dut_out_data;
  logic  [CountW-1:0] dut_count;

  abz_fifo #(
      .T    (data_t),
      .Depth(Depth)
  ) u_ref (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (ref_in_ready),
      .in_data_i  (in_data),
      .out_valid_o(ref_out_valid),
      .out_ready_i(out_ready),
      .out_data_o (ref_out_data),
      .count_o    (ref_count)
  );

  abz_fifo_ram #(
      .T    (data_t),
      .Depth(Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (dut_in_ready),
      .in_data_i  (in_data),
      .out_valid_o(dut_out_valid),
      .out_ready_i(out_ready),
      .out_data_o (dut_out_data),
      .count_o    (dut_count)
  );

  data_t expected_q     [$];
  int    pushes;
  int    pops;
  int    full_push_pop;
  int    empty_push_pop;
  int    both_moves;
  int    fills;
  int    drains;

  function automatic data_t random_data();
    data_t value = '0;
    for (int bit_index = 0; bit_index < Width; bit_index += 32) begin
      value = (value << 32) | data_t'($urandom());
    end
    return value;
  endfunction

  task automatic fail(string what);
    errors_o++;
    if (errors_o <= 10) begin
      $display("ERROR: fifo depth %0d width %0d: %s at %0t", Depth, Width, what, $time);
    end
  endtask

  // Compare every output, and the data only while valid
  task automatic compare();
    if (dut_in_ready !== ref_in_ready) fail("in_ready differs");
    if (dut_out_valid !== ref_out_valid) fail("out_valid differs");
    if (dut_count !== ref_count) fail($sformatf("count %0d, expected %0d", dut_count, ref_count));
    if (ref_out_valid && dut_out_data !== ref_out_data) begin
      fail($sformatf("out_data %h, expected %h", dut_out_data, ref_out_data));
    end
  endtask

  initial begin
    done_o         = 1'b0;
    errors_o       = 0;
    in_valid       = 1'b0;
    in_data        = '0;
    out_ready      = 1'b0;
    pushes         = 0;
    pops           = 0;
    full_push_pop  = 0;
    empty_push_pop = 0;
    both_moves     = 0;
    fills          = 0;
    drains         = 0;

    // Wait for a reset that starts after time zero
    if (LateReset) begin
      @(negedge rst_ni);
      $display("fifo depth %0d width %0d: first reset at %0t", Depth, Width, $time);
    end
    wait (rst_ni);
    $display("fifo depth %0d width %0d: %0d cycles side by side", Depth, Width, Cycles);

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      int phase;
      @(negedge clk_i);
      compare();

      // Draw this cycle's push and pop
      phase     = (cycle / PhaseCycles) % Phases;
      in_valid  = ($urandom_range(0, 99) < PushPercent[phase]);
      in_data   = random_data();
      out_ready = ($urandom_range(0, 99) < PopPercent[phase]);
      #1;

      // Count the corner cases reached
      if (in_valid && !ref_in_ready && out_ready) full_push_pop++;
      if (in_valid && !ref_out_valid && out_ready) empty_push_pop++;
      if (in_valid && ref_in_ready && ref_out_valid && out_ready) both_moves++;

      // Track the order of words through the reference
      if (ref_out_valid && out_ready) begin
        if (expected_q.size() == 0) begin
          fail("pop with nothing pushed");
        end else if (ref_out_data !== expected_q.pop_front()) begin
          fail("reference FIFO out of order");
        end
        pops++;
        if (ref_count == CountW'(1) && !in_valid) drains++;
      end
      if (in_valid && ref_in_ready) begin
        expected_q.push_back(in_data);
        pushes++;
        if (ref_count == CountW'(Depth - 1) && !(ref_out_valid && out_ready)) fills++;
      end
    end

    @(negedge clk_i);
    compare();
    in_valid  = 1'b0;
    out_ready = 1'b0;

    // Require every corner case
    if (full_push_pop == 0) fail("push and pop while full never reached");
    if (empty_push_pop == 0) fail("push and pop while empty never reached");
    if (both_moves == 0) fail("push and pop together never reached");
    if (fills == 0) fail("never filled");
    if (drains == 0) fail("never drained");
    $display("fifo depth %0d width %0d: %0d pushes, %0d pops, %0d fills, %0d drains, %0d errors",
             Depth, Width, pushes, pops, fills, drains, errors_o);
    done_o = 1'b1;
  end

endmodule
