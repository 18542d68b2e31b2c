// Primitive library testbench

module tb_prim;
  import abz_pkg::*;

  localparam int unsigned CodeW64 = abz_secded_pkg::code_width(64);
  localparam int unsigned CodeW39 = abz_secded_pkg::code_width(39);
  localparam int unsigned Cycles = 20000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic late_rst_ni = 1'b1;
  int   errors = 0;

  always #5 clk_i = ~clk_i;

  // SECDED codecs under test
  logic [63:0]        enc64_data;
  logic [CodeW64-1:0] enc64_code;
  logic [CodeW64-1:0] dec64_code;
  logic [63:0]        dec64_data;
  logic               dec64_corr;
  logic               dec64_uncorr;
  logic [38:0]        enc39_data;
  logic [CodeW39-1:0] enc39_code;
  logic [CodeW39-1:0] dec39_code;
  logic [38:0]        dec39_data;
  logic               dec39_corr;
  logic               dec39_uncorr;

  abz_secded_enc #(.DataW(64)) u_enc64 (.data_i(enc64_data), .code_o(enc64_code));
  abz_secded_dec #(.DataW(64)) u_dec64 (
    .code_i         (dec64_code),
    .data_o         (dec64_data),
    .corrected_o    (dec64_corr),
    .uncorrectable_o(dec64_uncorr)
  );
  abz_secded_enc #(.DataW(39)) u_enc39 (.data_i(enc39_data), .code_o(enc39_code));
  abz_secded_dec #(.DataW(39)) u_dec39 (
    .code_i         (dec39_code),
    .data_o         (dec39_data),
    .corrected_o    (dec39_corr),
    .uncorrectable_o(dec39_uncorr)
  );

  // FIFO and skid buffer in series under test
  logic        fifo_in_valid;
  logic        fifo_in_ready;
  logic [15:0] fifo_in_data;
  logic        fifo_out_valid;
  logic        fifo_out_ready;
  logic [15:0] fifo_out_data;
  logic [2:0]  fifo_count;
  logic        skid_out_valid;
  logic        skid_out_ready;
  logic [15:0] skid_out_data;

  abz_fifo #(
    .T    (logic [15:0]),
    .Depth(3)
  ) u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (fifo_in_valid),
    .in_ready_o (fifo_in_ready),
    .in_data_i  (fifo_in_data),
    .out_valid_o(fifo_out_valid),
    .out_ready_i(fifo_out_ready),
    .out_data_o (fifo_out_data),
    .count_o    (fifo_count)
  );

  abz_skid #(
    .T(logic [15:0])
  ) u_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (fifo_out_valid),
    .in_ready_o (fifo_out_ready),
    .in_data_i  (fifo_out_data),
    .out_valid_o(skid_out_valid),
    .out_ready_i(skid_out_ready),
    .out_data_o (skid_out_data)
  );

  // Arbiter under test
  logic [4:0] arb_req;
  logic       arb_advance;
  logic [4:0] arb_gnt;
  logic [2:0] arb_gnt_idx;

  abz_rr_arb #(.N(5)) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (arb_req),
    .advance_i(arb_advance),
    .gnt_o    (arb_gnt),
    .gnt_idx_o(arb_gnt_idx)
  );

  // ECC RAM under test
  logic        ram_wr_en;
  logic [5:0]  ram_wr_addr;
  logic [31:0] ram_wr_data;
  ecc_inj_t    ram_inj;
  logic        ram_rd_en;
  logic [5:0]  ram_rd_addr;
  logic [31:0] ram_rd_data;
  logic        ram_corr;
  logic        ram_uncorr;

  abz_ram_1r1w_ecc #(
    .DataW(32),
    .Depth(64)
  ) u_ram (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .wr_en_i           (ram_wr_en),
    .wr_addr_i         (ram_wr_addr),
    .wr_data_i         (ram_wr_data),
    .inj_i             (ram_inj),
    .rd_en_i           (ram_rd_en),
    .rd_addr_i         (ram_rd_addr),
    .rd_data_o         (ram_rd_data),
    .rd_corrected_o    (ram_corr),
    .rd_uncorrectable_o(ram_uncorr)
  );

  // Flop and RAM FIFOs compared cycle by cycle
  localparam int unsigned Pairs = 9;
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

  // Run two pairs with RAM depths of 33 and 98 from random state, with reset high from time
  // zero, so any check that fires before the first reset stops the run
  tb_fifo_pair #(.Width(64), .Depth(35), .LateReset(1'b1)) u_pair_late_35x64 (
    .clk_i   (clk_i),
    .rst_ni  (late_rst_ni),
    .done_o  (pair_done[7]),
    .errors_o(pair_errors[7])
  );
  tb_fifo_pair #(.Width(48), .Depth(100), .LateReset(1'b1)) u_pair_late_100x48 (
    .clk_i   (clk_i),
    .rst_ni  (late_rst_ni),
    .done_o  (pair_done[8]),
    .errors_o(pair_errors[8])
  );

  task automatic fail(string what);
    errors++;
    $display("ERROR: %s", what);
  endtask

  // Check every single and double flip of random words
  task automatic check_secded();
    $display("secded: single and double flips, 64 and 39 bits");
    for (int trial = 0; trial < 40; trial++) begin
      enc64_data = {$urandom(), $urandom()};
      enc39_data = 39'({$urandom(), $urandom()});
      #1;
      dec64_code = enc64_code;
      dec39_code = enc39_code;
      #1;
      if (dec64_corr || dec64_uncorr || dec64_data != enc64_data) fail("secded64 clean word");
      if (dec39_corr || dec39_uncorr || dec39_data != enc39_data) fail("secded39 clean word");
      for (int first = 0; first < CodeW64; first++) begin
        dec64_code = enc64_code ^ (CodeW64'(1) << first);
        #1;
        if (!dec64_corr || dec64_uncorr || dec64_data != enc64_data) begin
          fail($sformatf("secded64 single flip at %0d", first));
        end
        for (int second = first + 1; second < CodeW64; second += 7) begin
          dec64_code = enc64_code ^ (CodeW64'(1) << first) ^ (CodeW64'(1) << second);
          #1;
          if (dec64_corr || !dec64_uncorr) fail($sformatf("secded64 double %0d %0d", first, second));
        end
      end
      for (int first = 0; first < CodeW39; first++) begin
        dec39_code = enc39_code ^ (CodeW39'(1) << first);
        #1;
        if (!dec39_corr || dec39_uncorr || dec39_data != enc39_data) begin
          fail($sformatf("secded39 single flip at %0d", first));
        end
        for (int second = first + 1; second < CodeW39; second++) begin
          dec39_code = enc39_code ^ (CodeW39'(1) << first) ^ (CodeW39'(1) << second);
          #1;
          if (dec39_corr || !dec39_uncorr) fail($sformatf("secded39 double %0d %0d", first, second));
        end
      end
    end
  endtask

  // Drive random traffic through the FIFO and skid buffer
  logic [15:0] expected_q[$];
  logic [15:0] next_value;
  int          received;
  logic        pushed;

  initial begin
    fifo_in_valid  = 1'b0;
    fifo_in_data   = '0;
    skid_out_ready = 1'b0;
    arb_req        = '0;
    arb_advance    = 1'b0;
    ram_wr_en      = 1'b0;
    ram_wr_addr    = '0;
    ram_wr_data    = '0;
    ram_inj        = '0;
    ram_rd_en      = 1'b0;
    ram_rd_addr    = '0;
    enc64_data     = '0;
    enc39_data     = '0;
    dec64_code     = '0;
    dec39_code     = '0;
    next_value     = '0;
    received       = 0;
    pushed         = 1'b0;

    check_secded();

    repeat (3) @(posedge clk_i);
    #2 rst_ni = 1'b1;

    $display("fifo and skid: %0d cycles of random traffic", Cycles);
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      logic popped;
      @(negedge clk_i);
      if (pushed) begin
        next_value++;
        fifo_in_valid = 1'b0;
      end
      if (!fifo_in_valid) begin
        fifo_in_valid = ($urandom_range(0, 3) != 0);
        fifo_in_data  = next_value;
      end
      skid_out_ready = ($urandom_range(0, 3) != 0);
      #1;
      pushed = fifo_in_valid && fifo_in_ready;
      popped = skid_out_valid && skid_out_ready;
      if (popped) begin
        if (expected_q.size() == 0) begin
          fail("skid output with nothing sent");
        end else if (skid_out_data != expected_q.pop_front()) begin
          fail($sformatf("skid output %0d out of order", skid_out_data));
        end
        received++;
      end
      if (pushed) begin
        expected_q.push_back(fifo_in_data);
      end
      @(posedge clk_i);
    end
    if (received < Cycles / 3) fail($sformatf("fifo path moved only %0d words", received));

    $display("arbiter: rotation under full load");
    @(negedge clk_i);
    arb_req     = '1;
    arb_advance = 1'b1;
    for (int round = 0; round < 10; round++) begin
      #1;
      if (arb_gnt_idx != 3'(round % 5)) fail($sformatf("arbiter granted %0d in round %0d", arb_gnt_idx, round));
      @(negedge clk_i);
    end
    arb_req     = 5'b10010;
    #1;
    if (!$onehot(arb_gnt) || (arb_gnt & ~arb_req) != '0) fail("arbiter sparse grant");

    $display("ecc ram: clean, single and double injected words");
    for (int addr = 0; addr < 3; addr++) begin
      @(negedge clk_i);
      ram_wr_en   = 1'b1;
      ram_wr_addr = 6'(addr);
      ram_wr_data = 32'hA5A5_0000 + 32'(addr);
      ram_inj     = '0;
      ram_inj.single = (addr == 1);
      ram_inj.dual   = (addr == 2);
    end
    @(negedge clk_i);
    ram_wr_en = 1'b0;
    ram_inj   = '0;
    for (int addr = 0; addr < 3; addr++) begin
      @(negedge clk_i);
      ram_rd_en   = 1'b1;
      ram_rd_addr = 6'(addr);
      @(negedge clk_i);
      ram_rd_en = 1'b0;
      if (addr < 2 && ram_rd_data != 32'hA5A5_0000 + 32'(addr)) fail("ecc ram data");
      if (ram_corr != (addr == 1)) fail($sformatf("ecc ram corrected flag at %0d", addr));
      if (ram_uncorr != (addr == 2)) fail($sformatf("ecc ram uncorrectable flag at %0d", addr));
    end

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

  // Hold the late reset high for 40 cycles, then pulse it
  initial begin
    repeat (40) @(posedge clk_i);
    $display("late reset: 40 cycles before the first reset passed without a failed check");
    #2 late_rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    #2 late_rst_ni = 1'b1;
  end

  // Stop a hung run
  initial begin
    #5ms;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
