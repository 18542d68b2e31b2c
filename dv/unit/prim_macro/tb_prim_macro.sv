// RAM wrappers on the macro models

module tb_prim_macro;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int   errors = 0;

  always #5 clk_i = ~clk_i;

  // Flop and RAM FIFOs compared cycle by cycle
  localparam int unsigned Pairs = 8;
  logic [Pairs-1:0] pair_done;
  int               pair_errors[Pairs];

  tb_fifo_pair #(
      .Width(8),
      .Depth(2)
  ) u_pair_2x8 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (pair_done[0]),
      .errors_o(pair_errors[0])
  );
  tb_fifo_pair #(
      .Width(16),
      .Depth(3)
  ) u_pair_3x16 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (pair_done[1]),
      .errors_o(pair_errors[1])
  );
  tb_fifo_pair #(
      .Width(8),
      .Depth(5)
  ) u_pair_5x8 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (pair_done[2]),
      .errors_o(pair_errors[2])
  );
  tb_fifo_pair #(
      .Width(130),
      .Depth(5)
  ) u_pair_5x130 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (pair_done[3]),
      .errors_o(pair_errors[3])
  );
  tb_fifo_pair #(
      .Width(12),
      .Depth(40)
  ) u_pair_40x12 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (pair_done[4]),
      .errors_o(pair_errors[4])
  );
  tb_fifo_pair #(
      .Width(130),
      .Depth(40)
  ) u_pair_40x130 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (pair_done[5]),
      .errors_o(pair_errors[5])
  );
  tb_fifo_pair #(
      .Width(33),
      .Depth(200)
  ) u_pair_200x33 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (pair_done[6]),
      .errors_o(pair_errors[6])
  );

  // The RAM part alone would stay in flops, but the whole FIFO holds more than 4,096 bits
  tb_fifo_pair #(
      .Width(271),
      .Depth(16)
  ) u_pair_16x271 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (pair_done[7]),
      .errors_o(pair_errors[7])
  );

  // Wrappers compared with a reference and a flop twin
  localparam int unsigned Rams = 46;
  logic [Rams-1:0] ram_done;
  int              ram_errors[Rams];

  // Two-port shapes of the engine
  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (64),
      .Depth      (128),
      .ExpectMacro(1'b1)
  ) u_1r1w_64x128 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[0]),
      .errors_o(ram_errors[0])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (19),
      .Depth      (512),
      .ExpectMacro(1'b1)
  ) u_1r1w_19x512 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[1]),
      .errors_o(ram_errors[1])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (38),
      .Depth      (143),
      .ExpectMacro(1'b1)
  ) u_1r1w_38x143 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[2]),
      .errors_o(ram_errors[2])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (48),
      .Depth      (237),
      .ExpectMacro(1'b1)
  ) u_1r1w_48x237 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[3]),
      .errors_o(ram_errors[3])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (56),
      .Depth      (1024),
      .ExpectMacro(1'b1)
  ) u_1r1w_56x1024 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[4]),
      .errors_o(ram_errors[4])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (72),
      .Depth      (512),
      .ExpectMacro(1'b1)
  ) u_1r1w_72x512 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[5]),
      .errors_o(ram_errors[5])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (14),
      .Depth      (256),
      .ExpectMacro(1'b1)
  ) u_1r1w_14x256 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[6]),
      .errors_o(ram_errors[6])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (169),
      .Depth      (8192),
      .ExpectMacro(1'b1)
  ) u_1r1w_169x8192 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[7]),
      .errors_o(ram_errors[7])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (266),
      .Depth      (4096),
      .ExpectMacro(1'b1)
  ) u_1r1w_266x4096 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[8]),
      .errors_o(ram_errors[8])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (256),
      .Depth      (8),
      .ExpectMacro(1'b0)
  ) u_1r1w_256x8 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[9]),
      .errors_o(ram_errors[9])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (256),
      .Depth      (64),
      .ExpectMacro(1'b1)
  ) u_1r1w_256x64 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[10]),
      .errors_o(ram_errors[10])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (72),
      .Depth      (2048),
      .ExpectMacro(1'b1)
  ) u_1r1w_72x2048 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[11]),
      .errors_o(ram_errors[11])
  );

  // Two-port tilings beyond the engine
  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (64),
      .Depth      (64),
      .ExpectMacro(1'b1)
  ) u_1r1w_64x64 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[12]),
      .errors_o(ram_errors[12])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (100),
      .Depth      (50),
      .ExpectMacro(1'b1)
  ) u_1r1w_100x50 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[13]),
      .errors_o(ram_errors[13])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (46),
      .Depth      (32),
      .ExpectMacro(1'b1)
  ) u_1r1w_46x32 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[14]),
      .errors_o(ram_errors[14])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (20),
      .Depth      (20),
      .ExpectMacro(1'b0)
  ) u_1r1w_20x20 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[15]),
      .errors_o(ram_errors[15])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (40),
      .Depth      (60),
      .ExpectMacro(1'b1)
  ) u_1r1w_40x60 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[16]),
      .errors_o(ram_errors[16])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (130),
      .Depth      (38),
      .ExpectMacro(1'b1)
  ) u_1r1w_130x38 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[17]),
      .errors_o(ram_errors[17])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (100),
      .Depth      (300),
      .ExpectMacro(1'b1)
  ) u_1r1w_100x300 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[18]),
      .errors_o(ram_errors[18])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (8),
      .Depth      (2),
      .ExpectMacro(1'b0)
  ) u_1r1w_8x2 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[19]),
      .errors_o(ram_errors[19])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (12),
      .Depth      (38),
      .ExpectMacro(1'b0)
  ) u_1r1w_12x38 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[20]),
      .errors_o(ram_errors[20])
  );

  // Tree-builder shapes, and the literal counters without a hold register
  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (9),
      .Depth      (72),
      .ExpectMacro(1'b0)
  ) u_1r1w_9x72 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[39]),
      .errors_o(ram_errors[39])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (10),
      .Depth      (143),
      .ExpectMacro(1'b0)
  ) u_1r1w_10x143 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[40]),
      .errors_o(ram_errors[40])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (17),
      .Depth      (36),
      .ExpectMacro(1'b0)
  ) u_1r1w_17x36 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[41]),
      .errors_o(ram_errors[41])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (56),
      .Depth      (64),
      .ExpectMacro(1'b1),
      .HoldData   (1'b0)
  ) u_1r1w_56x64_no_hold (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[42]),
      .errors_o(ram_errors[42])
  );

  // Shapes of the engine nearest the break-even point, on either side
  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (23),
      .Depth      (30),
      .ExpectMacro(1'b1)
  ) u_1r1w_23x30 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[43]),
      .errors_o(ram_errors[43])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (40),
      .Depth      (16),
      .ExpectMacro(1'b0)
  ) u_1r1w_40x16 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[44]),
      .errors_o(ram_errors[44])
  );

  tb_ram_check #(
      .Wrapper    ("1r1w"),
      .Width      (232),
      .Depth      (512),
      .ExpectMacro(1'b1)
  ) u_1r1w_232x512 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[45]),
      .errors_o(ram_errors[45])
  );

  // One-port shapes
  tb_ram_check #(
      .Wrapper    ("1rw"),
      .Width      (26),
      .Depth      (256),
      .ExpectMacro(1'b1)
  ) u_1rw_26x256 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[21]),
      .errors_o(ram_errors[21])
  );

  tb_ram_check #(
      .Wrapper    ("1rw"),
      .Width      (30),
      .Depth      (512),
      .ExpectMacro(1'b1)
  ) u_1rw_30x512 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[22]),
      .errors_o(ram_errors[22])
  );

  tb_ram_check #(
      .Wrapper    ("1rw"),
      .Width      (90),
      .Depth      (512),
      .ExpectMacro(1'b1)
  ) u_1rw_90x512 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[23]),
      .errors_o(ram_errors[23])
  );

  tb_ram_check #(
      .Wrapper    ("1rw"),
      .Width      (39),
      .Depth      (2048),
      .ExpectMacro(1'b1)
  ) u_1rw_39x2048 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[24]),
      .errors_o(ram_errors[24])
  );

  tb_ram_check #(
      .Wrapper    ("1rw"),
      .Width      (39),
      .Depth      (4096),
      .ExpectMacro(1'b1)
  ) u_1rw_39x4096 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[25]),
      .errors_o(ram_errors[25])
  );

  tb_ram_check #(
      .Wrapper    ("1rw"),
      .Width      (72),
      .Depth      (4096),
      .ExpectMacro(1'b1)
  ) u_1rw_72x4096 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[26]),
      .errors_o(ram_errors[26])
  );

  tb_ram_check #(
      .Wrapper    ("1rw"),
      .Width      (64),
      .Depth      (128),
      .ExpectMacro(1'b1)
  ) u_1rw_64x128 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[27]),
      .errors_o(ram_errors[27])
  );

  tb_ram_check #(
      .Wrapper    ("1rw"),
      .Width      (100),
      .Depth      (300),
      .ExpectMacro(1'b1)
  ) u_1rw_100x300 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[28]),
      .errors_o(ram_errors[28])
  );

  tb_ram_check #(
      .Wrapper    ("1rw"),
      .Width      (64),
      .Depth      (64),
      .ExpectMacro(1'b1)
  ) u_1rw_64x64 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[29]),
      .errors_o(ram_errors[29])
  );

  tb_ram_check #(
      .Wrapper    ("1rw"),
      .Width      (100),
      .Depth      (50),
      .ExpectMacro(1'b1)
  ) u_1rw_100x50 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[30]),
      .errors_o(ram_errors[30])
  );

  tb_ram_check #(
      .Wrapper    ("1rw"),
      .Width      (46),
      .Depth      (32),
      .ExpectMacro(1'b1)
  ) u_1rw_46x32 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[31]),
      .errors_o(ram_errors[31])
  );

  tb_ram_check #(
      .Wrapper    ("1rw"),
      .Width      (256),
      .Depth      (8),
      .ExpectMacro(1'b0)
  ) u_1rw_256x8 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[32]),
      .errors_o(ram_errors[32])
  );

  tb_ram_check #(
      .Wrapper    ("1rw"),
      .Width      (40),
      .Depth      (60),
      .ExpectMacro(1'b1)
  ) u_1rw_40x60 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[33]),
      .errors_o(ram_errors[33])
  );

  tb_ram_check #(
      .Wrapper    ("1rw"),
      .Width      (130),
      .Depth      (38),
      .ExpectMacro(1'b1)
  ) u_1rw_130x38 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[34]),
      .errors_o(ram_errors[34])
  );

  tb_ram_check #(
      .Wrapper    ("1rw"),
      .Width      (8),
      .Depth      (2),
      .ExpectMacro(1'b0)
  ) u_1rw_8x2 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[35]),
      .errors_o(ram_errors[35])
  );

  // SECDED shapes
  tb_ram_check #(
      .Wrapper    ("ecc"),
      .Width      (64),
      .Depth      (512),
      .ExpectMacro(1'b1)
  ) u_ecc_64x512 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[36]),
      .errors_o(ram_errors[36])
  );

  tb_ram_check #(
      .Wrapper    ("ecc"),
      .Width      (49),
      .Depth      (1024),
      .ExpectMacro(1'b1)
  ) u_ecc_49x1024 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[37]),
      .errors_o(ram_errors[37])
  );

  tb_ram_check #(
      .Wrapper    ("ecc"),
      .Width      (64),
      .Depth      (2048),
      .ExpectMacro(1'b1)
  ) u_ecc_64x2048 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_o  (ram_done[38]),
      .errors_o(ram_errors[38])
  );

  initial begin
    repeat (3) @(posedge clk_i);
    #2 rst_ni = 1'b1;

    wait (pair_done == '1 && ram_done == '1);
    for (int pair = 0; pair < Pairs; pair++) begin
      errors += pair_errors[pair];
    end
    for (int ram = 0; ram < Rams; ram++) begin
      errors += ram_errors[ram];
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
