// Checksum unit testbench

module tb_cksum;
  import abz_pkg::*;

  import "DPI-C" function void tb_cksum_clear();
  import "DPI-C" function int tb_cksum_put(input int value);
  import "DPI-C" function int tb_cksum_crc32(input int seed);
  import "DPI-C" function int tb_cksum_adler32(input int seed);

  localparam int unsigned AdlerMod = 65521;
  localparam int unsigned RandomJobs = 400;

  logic        clk_i = 1'b0;
  logic        rst_ni = 1'b0;
  int          errors = 0;

  logic        clear = 1'b0;
  logic [31:0] crc32_seed = '0;
  logic [31:0] adler32_seed = '0;
  logic        valid = 1'b0;
  logic [63:0] data = '0;
  logic [ 3:0] nbytes = '0;
  logic [31:0] crc32;
  logic [31:0] adler32;

  always #5 clk_i = ~clk_i;

  abz_cksum u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .crc32_seed_i  (crc32_seed),
      .adler32_seed_i(adler32_seed),
      .valid_i       (valid),
      .data_i        (data),
      .nbytes_i      (nbytes),
      .crc32_o       (crc32),
      .adler32_o     (adler32)
  );

  function automatic void fail(string what);
    errors++;
    $display("ERROR: %s", what);
  endfunction

  // Pick a valid Adler-32 start value, halves below the modulus
  function automatic logic [31:0] adler_seed();
    logic [15:0] a;
    logic [15:0] b;
    unique case ($urandom_range(3))
      0: begin a = 16'(AdlerMod - 1); b = 16'(AdlerMod - 1); end
      1: begin a = 16'd0; b = 16'd0; end
      default: begin a = 16'($urandom_range(AdlerMod - 1)); b = 16'($urandom_range(AdlerMod - 1)); end
    endcase
    return {b, a};
  endfunction

  // Run one job through the unit and return its sums once they have left the pipeline.
  // Bytes above nbytes carry noise, and words of no bytes and idle cycles are mixed in.
  task automatic run_job(input logic [31:0] crc_seed_in, input logic [31:0] adler_seed_in,
                         input byte unsigned bytes[$], input bit clear_alone,
                         output logic [31:0] crc_out, output logic [31:0] adler_out);
    int unsigned pos;
    bit          first;
    pos   = 0;
    first = 1'b1;

    @(negedge clk_i);
    clear        = 1'b1;
    crc32_seed   = crc_seed_in;
    adler32_seed = adler_seed_in;
    if (clear_alone) begin
      @(negedge clk_i);
      clear        = 1'b0;
      crc32_seed   = $urandom;
      adler32_seed = $urandom;
      first        = 1'b0;
    end

    while (first || pos < bytes.size()) begin
      int unsigned take;
      if (!first && $urandom_range(7) == 0) begin
        valid = 1'b0;
        data  = {$urandom, $urandom};
        @(negedge clk_i);
        continue;
      end
      take = (bytes.size() - pos < 8) ? bytes.size() - pos : 8;
      if ($urandom_range(3) == 0) take = $urandom_range(take);
      data = {$urandom, $urandom};
      for (int unsigned k = 0; k < take; k++) data[8*k+:8] = bytes[pos+k];
      valid  = 1'b1;
      nbytes = 4'(take);
      pos += take;
      @(negedge clk_i);
      clear        = 1'b0;
      crc32_seed   = $urandom;
      adler32_seed = $urandom;
      first        = 1'b0;
    end

    valid  = 1'b0;
    nbytes = '0;
    repeat (3) @(negedge clk_i);
    crc_out   = crc32;
    adler_out = adler32;
    repeat (2) @(negedge clk_i);
    if (crc32 != crc_out || adler32 != adler_out) fail("sums move while the unit is idle");
  endtask

  // Check one job against zlib continued from the same start values
  task automatic check_job(string label, input logic [31:0] crc_seed_in,
                           input logic [31:0] adler_seed_in, input byte unsigned bytes[$],
                           input bit clear_alone);
    logic [31:0] crc_got;
    logic [31:0] adler_got;
    logic [31:0] crc_exp;
    logic [31:0] adler_exp;

    tb_cksum_clear();
    foreach (bytes[k]) void'(tb_cksum_put(int'(bytes[k])));
    crc_exp   = tb_cksum_crc32(crc_seed_in);
    adler_exp = tb_cksum_adler32(adler_seed_in);

    run_job(crc_seed_in, adler_seed_in, bytes, clear_alone, crc_got, adler_got);
    if (crc_got != crc_exp || adler_got != adler_exp) begin
      fail($sformatf("%s: %0d bytes from %08h/%08h gave %08h/%08h, zlib %08h/%08h", label,
                     bytes.size(), crc_seed_in, adler_seed_in, crc_got, adler_got, crc_exp,
                     adler_exp));
    end
  endtask

  function automatic void random_bytes(ref byte unsigned bytes[$], input int unsigned len);
    bytes.delete();
    for (int unsigned k = 0; k < len; k++) bytes.push_back(8'($urandom));
  endfunction

  initial begin
    byte unsigned bytes[$];
    byte unsigned whole[$];

    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk_i);

    // Start values of a job without a stream
    $display("== cksum: plain jobs from 00000000/00000001");
    bytes.delete();
    check_job("empty", 32'd0, 32'd1, bytes, 1'b0);
    check_job("empty, clear alone", 32'd0, 32'd1, bytes, 1'b1);
    random_bytes(bytes, 1000);
    check_job("plain", 32'd0, 32'd1, bytes, 1'b0);

    // Random start values and lengths
    $display("== cksum: %0d jobs with random start values", RandomJobs);
    for (int unsigned j = 0; j < RandomJobs; j++) begin
      random_bytes(bytes, $urandom_range(300));
      check_job($sformatf("random job %0d", j), $urandom, adler_seed(), bytes, $urandom_range(1));
    end

    // Sums held at the modulus for a long run of 0xff
    $display("== cksum: 5,000 bytes of 0xff from the largest start values");
    bytes.delete();
    repeat (5000) bytes.push_back(8'hff);
    check_job("0xff run", 32'hffff_ffff, {16'(AdlerMod - 1), 16'(AdlerMod - 1)}, bytes, 1'b0);

    // A stream cut into jobs, each seeded with the result of the one before
    $display("== cksum: 20 streams of 8,000 bytes cut into 1 to 6 jobs");
    for (int unsigned s = 0; s < 20; s++) begin
      logic [31:0] crc_run;
      logic [31:0] adler_run;
      int unsigned cuts[$];
      int unsigned from;

      random_bytes(whole, 8000);
      cuts.delete();
      repeat ($urandom_range(5)) cuts.push_back($urandom_range(8000));
      cuts.push_back(8000);
      cuts.sort();
      crc_run   = 32'd0;
      adler_run = 32'd1;
      from      = 0;
      foreach (cuts[c]) begin
        bytes.delete();
        for (int unsigned k = from; k < cuts[c]; k++) bytes.push_back(whole[k]);
        run_job(crc_run, adler_run, bytes, 1'b0, crc_run, adler_run);
        from = cuts[c];
      end

      tb_cksum_clear();
      foreach (whole[k]) void'(tb_cksum_put(int'(whole[k])));
      if (crc_run != tb_cksum_crc32(0) || adler_run != tb_cksum_adler32(1)) begin
        fail($sformatf("stream %0d in %0d jobs: %08h/%08h, zlib over the whole %08h/%08h", s,
                       cuts.size(), crc_run, adler_run, tb_cksum_crc32(0), tb_cksum_adler32(1)));
      end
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
    #50ms;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
