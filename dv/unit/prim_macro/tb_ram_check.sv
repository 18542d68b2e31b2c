// RAM wrapper against a reference and its flop twin

module tb_ram_check #(
    parameter  string       Wrapper     = "1r1w",
    parameter  int unsigned Width       = 32,
    parameter  int unsigned Depth       = 64,
    parameter  bit          ExpectMacro = 1'b1,
    parameter  bit          HoldData    = 1'b1,
    parameter  int unsigned Cycles      = 6000,
    localparam int unsigned AddrW       = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  import abz_pkg::*;

  typedef logic [Width-1:0] data_t;
  typedef logic [AddrW-1:0] addr_t;

  // Traffic phases
  typedef enum int {
    PhaseMixed,
    PhaseCollide,
    PhaseReadBurst,
    PhaseWriteOnly,
    PhaseIdle,
    PhaseAlternate
  } phase_e;
  localparam int unsigned Phases = 6;
  localparam int unsigned PhaseCycles = 97;
  localparam int unsigned HotWords = 24;

  logic  wr_en;
  addr_t wr_addr;
  data_t wr_data;
  logic  rd_en;
  addr_t rd_addr;
  data_t dut_rd_data;
  data_t twin_rd_data;
  logic  dut_flags;
  logic  twin_flags;
  logic  dut_macro;
  int    dut_kind;

  // Connect the same ports for every wrapper kind, where a one-port RAM reads when it does not
  // write
  if (Wrapper == "1r1w") begin : g_1r1w
    abz_ram_1r1w #(
        .Width   (Width),
        .Depth   (Depth),
        .HoldData(HoldData)
    ) u_dut (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(dut_rd_data)
    );

    abz_ram_1r1w #(
        .Width    (Width),
        .Depth    (Depth),
        .FlopsOnly(1'b1),
        .HoldData (HoldData)
    ) u_twin (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(twin_rd_data)
    );

    assign dut_flags  = 1'b0;
    assign twin_flags = 1'b0;
    assign dut_macro  = u_dut.UseMacro;
    assign dut_kind   = int'(u_dut.Kind);
  end else if (Wrapper == "1rw") begin : g_1rw
    logic  en;
    addr_t addr;

    assign en   = wr_en || rd_en;
    assign addr = wr_en ? wr_addr : rd_addr;

    abz_ram_1rw #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (en),
        .we_i   (wr_en),
        .addr_i (addr),
        .wdata_i(wr_data),
        .rdata_o(dut_rd_data)
    );

    abz_ram_1rw #(
        .Width    (Width),
        .Depth    (Depth),
        .FlopsOnly(1'b1)
    ) u_twin (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (en),
        .we_i   (wr_en),
        .addr_i (addr),
        .wdata_i(wr_data),
        .rdata_o(twin_rd_data)
    );

    assign dut_flags  = 1'b0;
    assign twin_flags = 1'b0;
    assign dut_macro  = u_dut.UseMacro;
    assign dut_kind   = int'(u_dut.Kind);
  end else begin : g_ecc
    logic dut_corrected;
    logic dut_uncorrectable;
    logic twin_corrected;
    logic twin_uncorrectable;

    abz_ram_1r1w_ecc #(
        .DataW(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .wr_en_i           (wr_en),
        .wr_addr_i         (wr_addr),
        .wr_data_i         (wr_data),
        .inj_i             ('0),
        .rd_en_i           (rd_en),
        .rd_addr_i         (rd_addr),
        .rd_data_o         (dut_rd_data),
        .rd_corrected_o    (dut_corrected),
        .rd_uncorrectable_o(dut_uncorrectable)
    );

    abz_ram_1r1w_ecc #(
        .DataW    (Width),
        .Depth    (Depth),
        .FlopsOnly(1'b1)
    ) u_twin (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .wr_en_i           (wr_en),
        .wr_addr_i         (wr_addr),
        .wr_data_i         (wr_data),
        .inj_i             ('0),
        .rd_en_i           (rd_en),
        .rd_addr_i         (rd_addr),
        .rd_data_o         (twin_rd_data),
        .rd_corrected_o    (twin_corrected),
        .rd_uncorrectable_o(twin_uncorrectable)
    );

    assign dut_macro  = u_dut.u_ram.UseMacro;
    assign dut_kind   = int'(u_dut.u_ram.Kind);
    assign dut_flags  = dut_corrected || dut_uncorrectable;
    assign twin_flags = twin_corrected || twin_uncorrectable;
  end

  // Reference: old word on a same-address write, last word held between reads
  data_t ref_mem      [Depth];
  bit    ref_written  [Depth];
  data_t ref_rd_data;
  bit    ref_known;
  int    checks;
  int    collisions;
  int    idle_checks;
  int    write_checks;
  int    burst_reads;
  addr_t hot_base;
  logic  prev_rd_en;
  logic  prev_wr_en;

  function automatic data_t random_data();
    data_t value = '0;
    for (int bit_index = 0; bit_index < Width; bit_index += 32) begin
      value = (value << 32) | data_t'($urandom());
    end
    return value;
  endfunction

  // Draw an address from a small hot window or the whole array
  function automatic addr_t random_addr();
    int unsigned offset;
    if ($urandom_range(0, 3) == 0) begin
      return addr_t'($urandom_range(0, Depth - 1));
    end
    offset = $urandom_range(0, HotWords - 1);
    return addr_t'((int'(hot_base) + offset) % Depth);
  endfunction

  task automatic fail(string what);
    errors_o++;
    if (errors_o <= 10) begin
      $display("ERROR: %s %0dx%0d: %s at %0t", Wrapper, Width, Depth, what, $time);
    end
  endtask

  // Compare the output after the last edge with the reference and the twin, and without the
  // hold register only after a read
  task automatic compare(phase_e phase);
    if (!ref_known) return;
    if (!HoldData && !prev_rd_en) return;
    checks++;
    if (!prev_rd_en && prev_wr_en) write_checks++;
    if (!prev_rd_en && !prev_wr_en) idle_checks++;
    if (dut_rd_data !== ref_rd_data) begin
      fail($sformatf("read %h, expected %h (phase %s)", dut_rd_data, ref_rd_data, phase.name()));
    end
    if (twin_rd_data !== ref_rd_data) begin
      fail($sformatf("flop twin read %h, expected %h", twin_rd_data, ref_rd_data));
    end
    if (dut_flags !== 1'b0 || twin_flags !== 1'b0) fail("error flag on a clean word");
  endtask

  initial begin
    done_o       = 1'b0;
    errors_o     = 0;
    wr_en        = 1'b0;
    wr_addr      = '0;
    wr_data      = '0;
    rd_en        = 1'b0;
    rd_addr      = '0;
    ref_known    = 1'b0;
    checks       = 0;
    collisions   = 0;
    idle_checks  = 0;
    write_checks = 0;
    burst_reads  = 0;
    hot_base     = '0;
    prev_rd_en   = 1'b0;
    prev_wr_en   = 1'b0;
    for (int word = 0; word < Depth; word++) begin
      ref_written[word] = 1'b0;
    end

    wait (rst_ni);
    @(negedge clk_i);
    $display("%s %0dx%0d: %s kind %0d, %0d cycles, hold %0d", Wrapper, Width, Depth,
             dut_macro ? "macros" : "flops", dut_kind, Cycles, HoldData);
    if (dut_macro != ExpectMacro) begin
      fail($sformatf("maps to %s", dut_macro ? "macros" : "flops"));
    end

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      phase_e phase;
      phase = phase_e'((cycle / PhaseCycles) % Phases);
      if (cycle % PhaseCycles == 0) begin
        hot_base = addr_t'($urandom_range(0, Depth - 1));
      end

      @(negedge clk_i);
      compare(phase);

      // Draw this cycle's accesses
      wr_data = random_data();
      wr_addr = random_addr();
      rd_addr = random_addr();
      case (phase)
        PhaseMixed: begin
          wr_en = ($urandom_range(0, 1) == 0);
          rd_en = ($urandom_range(0, 1) == 0);
        end
        PhaseCollide: begin
          wr_en   = ($urandom_range(0, 3) != 0);
          rd_en   = 1'b1;
          rd_addr = wr_addr;
        end
        PhaseReadBurst: begin
          wr_en = ($urandom_range(0, 7) == 0);
          rd_en = 1'b1;
        end
        PhaseWriteOnly: begin
          wr_en = 1'b1;
          rd_en = ($urandom_range(0, 15) == 0);
        end
        PhaseIdle: begin
          wr_en = ($urandom_range(0, 7) == 0);
          rd_en = ($urandom_range(0, 7) == 0);
        end
        default: begin
          wr_en = cycle[0];
          rd_en = !cycle[0];
        end
      endcase

      // Keep a one-port RAM to one access a cycle
      if (Wrapper == "1rw" && wr_en && rd_en) begin
        if ($urandom_range(0, 1) == 0) begin
          wr_en = 1'b0;
        end else begin
          rd_en = 1'b0;
        end
      end

      // Update the reference at the coming edge
      if (rd_en) begin
        if (wr_en && wr_addr == rd_addr && ref_written[rd_addr]) collisions++;
        if (prev_rd_en) burst_reads++;
        ref_known   = ref_written[rd_addr];
        ref_rd_data = ref_mem[rd_addr];
      end
      if (wr_en) begin
        ref_mem[wr_addr]     = wr_data;
        ref_written[wr_addr] = 1'b1;
      end
      prev_rd_en = rd_en;
      prev_wr_en = wr_en;
    end

    @(negedge clk_i);
    compare(PhaseMixed);
    wr_en = 1'b0;
    rd_en = 1'b0;

    // Require every access pattern
    if (checks < int'(Cycles) / 4) fail($sformatf("only %0d checked cycles", checks));
    if (Wrapper != "1rw" && collisions == 0) fail("no same-address read and write");
    if (HoldData && idle_checks == 0) fail("no checked idle cycle");
    if (HoldData && write_checks == 0) fail("no checked write-only cycle");
    if (burst_reads == 0) fail("no back-to-back reads");
    $display("%s %0dx%0d: %0d checks, %0d same-address, %0d idle, %0d write-only, %0d errors",
             Wrapper, Width, Depth, checks, collisions, idle_checks, write_checks, errors_o);
    done_o = 1'b1;
  end

endmodule
