// Two-port RAM wrapper

module abz_ram_1r1w #(
    parameter  int unsigned Width      = 32,
    parameter  int unsigned Depth      = 1024,
    parameter  bit          FlopsOnly  = 1'b0,
    parameter  bit          MacrosOnly = 1'b0,
    parameter  bit          HoldData   = 1'b1,
    localparam int unsigned AddrW      = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the macro path has control state
    input  logic             rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  // A read that meets a write to the same address in one cycle returns the old word, and
  // rd_data_o keeps the last word read until the next read. The flop and macro paths agree.
  // With HoldData clear rd_data_o is valid only in the cycle after a read, and simulation
  // drives it to X in other cycles, so the instance must take the word in that cycle.

  // Pick flops or ASAP7 register-file macros
  localparam int unsigned Kind = abz_ram_pkg::cheapest_kind(abz_ram_pkg::KindRf128x64, Width,
                                                            Depth);
`ifdef ABZ_ASAP7_MACROS
  localparam bit MacrosAllowed = 1'b1;
`else
  localparam bit MacrosAllowed = 1'b0;
`endif
  localparam bit UseMacro = MacrosAllowed && !FlopsOnly &&
      (MacrosOnly || abz_ram_pkg::in_macros(abz_ram_pkg::KindRf128x64, Width, Depth));

  if (UseMacro) begin : g_macro
    localparam int unsigned MacroDepth = abz_ram_pkg::KindDepth[Kind];
    localparam int unsigned MacroWidth = abz_ram_pkg::KindWidth[Kind];
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroWidth;

    logic [      PadW-1:0] wr_data_pad;
    logic [MacroAddrW-1:0] wr_word;
    logic [MacroAddrW-1:0] rd_word;
    logic [      RowW-1:0] wr_row;
    logic [      RowW-1:0] rd_row;
    logic [      RowW-1:0] rd_row_q;
    logic                  rd_valid_q;
    logic [      PadW-1:0] row_data    [Rows];

    // Split addresses into row and word
    assign wr_data_pad = PadW'(wr_data_i);
    assign wr_word     = MacroAddrW'(wr_addr_i);
    assign rd_word     = MacroAddrW'(rd_addr_i);
    if (Rows > 1) begin : g_rows
      assign wr_row = RowW'(wr_addr_i >> MacroAddrW);
      assign rd_row = RowW'(rd_addr_i >> MacroAddrW);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    // Tile macros over depth and width
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (Kind == abz_ram_pkg::KindRf128x64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (wr_en_i && (wr_row == RowW'(r))),
              .waddr_in (wr_word),
              .wdata_in (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (rd_en_i && (rd_row == RowW'(r))),
              .raddr_in (rd_word),
              .rdata_out(row_data[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Kind == abz_ram_pkg::KindRf64x64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (wr_en_i && (wr_row == RowW'(r))),
              .waddr_in (wr_word),
              .wdata_in (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (rd_en_i && (rd_row == RowW'(r))),
              .raddr_in (rd_word),
              .rdata_out(row_data[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (wr_en_i && (wr_row == RowW'(r))),
              .waddr_in (wr_word),
              .wdata_in (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (rd_en_i && (rd_row == RowW'(r))),
              .raddr_in (rd_word),
              .rdata_out(row_data[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Track the row of the last read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_valid_q <= 1'b0;
        rd_row_q   <= '0;
      end else begin
        rd_valid_q <= rd_en_i;
        if (rd_en_i) begin
          rd_row_q <= rd_row;
        end
      end
    end

    // Hold the last read word, because the macro output is undefined in cycles without a read
    if (HoldData) begin : g_hold
      logic [Width-1:0] hold_q;

      always_ff @(posedge clk_i) begin
        if (rd_valid_q) begin
          hold_q <= rd_data_o;
        end
      end

      assign rd_data_o = rd_valid_q ? row_data[rd_row_q][Width-1:0] : hold_q;
    end else begin : g_no_hold
      assign rd_data_o = row_data[rd_row_q][Width-1:0];
    end

`ifndef SYNTHESIS
    // Model the flop path beside the macros
    logic [Width-1:0] shadow_mem_q     [Depth];
    logic [Depth-1:0] shadow_written_q;
    logic [Width-1:0] shadow_rd_q;
    logic             shadow_known_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_written_q <= '0;
        shadow_known_q   <= 1'b0;
      end else begin
        if (wr_en_i) begin
          shadow_written_q[wr_addr_i] <= 1'b1;
        end
        if (rd_en_i) begin
          shadow_known_q <= shadow_written_q[rd_addr_i];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        shadow_mem_q[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        shadow_rd_q <= shadow_mem_q[rd_addr_i];
      end
    end

    // Check the old word on a same-address read and write, and the held word after a read
    `ABZ_ASSERT(SameAddrOldWord_A,
                rd_en_i && wr_en_i && (rd_addr_i == wr_addr_i) && shadow_written_q[rd_addr_i]
                |=> rd_data_o == shadow_rd_q)
    `ABZ_ASSERT(ReadMatchesFlops_A,
                shadow_known_q && (HoldData || rd_valid_q) |-> rd_data_o == shadow_rd_q)
`endif
  end else begin : g_flops
    logic [Width-1:0] mem_q     [Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    // Read old data on a same-address write
    if (HoldData) begin : g_hold
      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_data_q <= mem_q[rd_addr_i];
        end
      end

      assign rd_data_o = rd_data_q;
    end else begin : g_no_hold
      // Read in every cycle, because no caller looks at the word after the cycle of its read
      always_ff @(posedge clk_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end

`ifndef SYNTHESIS
      logic rd_valid_q;

      always_ff @(posedge clk_i) begin
        rd_valid_q <= rd_en_i;
      end

      assign rd_data_o = rd_valid_q ? rd_data_q : 'x;
`else
      assign rd_data_o = rd_data_q;
`endif
    end
  end

  `ABZ_ASSERT_ALWAYS(WrAddrInRange_A, wr_en_i |-> (int'(wr_addr_i) < Depth))
  `ABZ_ASSERT_ALWAYS(RdAddrInRange_A, rd_en_i |-> (int'(rd_addr_i) < Depth))

endmodule
