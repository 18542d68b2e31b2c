// Single-port RAM wrapper

module abz_ram_1rw #(
    parameter  int unsigned Width     = 32,
    parameter  int unsigned Depth     = 1024,
    parameter  bit          FlopsOnly = 1'b0,
    localparam int unsigned AddrW     = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the macro path has control state
    input  logic             rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  // A write cycle returns no data, and rdata_o keeps the last word read until the next read.
  // The flop and macro paths agree.

  // Pick flops or ASAP7 macros. The two-port register files serve as one-port RAMs too,
  // because they tile small arrays more densely.
  import abz_ram_pkg::Kind256x32, abz_ram_pkg::Kind256x64, abz_ram_pkg::Kind2048x39;
  import abz_ram_pkg::KindRf128x64, abz_ram_pkg::KindRf64x64, abz_ram_pkg::KindRf32x46;

  localparam int unsigned Kind = abz_ram_pkg::cheapest_kind(Kind256x32, Width, Depth);
`ifdef ABZ_ASAP7_MACROS
  localparam bit MacrosAllowed = 1'b1;
`else
  localparam bit MacrosAllowed = 1'b0;
`endif
  localparam bit UseMacro = MacrosAllowed && !FlopsOnly &&
      abz_ram_pkg::in_macros(Kind256x32, Width, Depth);

  if (UseMacro) begin : g_macro
    localparam int unsigned MacroDepth = abz_ram_pkg::KindDepth[Kind];
    localparam int unsigned MacroWidth = abz_ram_pkg::KindWidth[Kind];
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroWidth;

    logic [      PadW-1:0] wdata_pad;
    logic [MacroAddrW-1:0] word;
    logic [      RowW-1:0] row;
    logic [      RowW-1:0] rd_row_q;
    logic                  rd_valid_q;
    logic [     Width-1:0] hold_q;
    logic [      PadW-1:0] row_data   [Rows];

    // Split the address into row and word
    assign wdata_pad = PadW'(wdata_i);
    assign word      = MacroAddrW'(addr_i);
    if (Rows > 1) begin : g_rows
      assign row = RowW'(addr_i >> MacroAddrW);
    end else begin : g_one_row
      assign row = '0;
    end

    // Tile macros over depth and width
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic                  row_en;
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign row_en     = en_i && (row == RowW'(r));
        assign tile_wdata = wdata_pad[c*MacroWidth+:MacroWidth];

        if (Kind == Kind256x32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(word),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == Kind256x64) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(word),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == Kind2048x39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(word),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == KindRf128x64) begin : g_rf128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_en && we_i),
              .waddr_in (word),
              .wdata_in (tile_wdata),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (row_en && !we_i),
              .raddr_in (word),
              .rdata_out(tile_rdata)
          );
        end else if (Kind == KindRf64x64) begin : g_rf64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_en && we_i),
              .waddr_in (word),
              .wdata_in (tile_wdata),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (row_en && !we_i),
              .raddr_in (word),
              .rdata_out(tile_rdata)
          );
        end else begin : g_rf32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_en && we_i),
              .waddr_in (word),
              .wdata_in (tile_wdata),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (row_en && !we_i),
              .raddr_in (word),
              .rdata_out(tile_rdata)
          );
        end

        assign row_data[r][c*MacroWidth+:MacroWidth] = tile_rdata;
      end
    end

    // Track the row of the last read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_valid_q <= 1'b0;
        rd_row_q   <= '0;
      end else begin
        rd_valid_q <= en_i && !we_i;
        if (en_i && !we_i) begin
          rd_row_q <= row;
        end
      end
    end

    // Hold the last read word, because the macro output changes on writes and idle cycles
    always_ff @(posedge clk_i) begin
      if (rd_valid_q) begin
        hold_q <= rdata_o;
      end
    end

    assign rdata_o = rd_valid_q ? row_data[rd_row_q][Width-1:0] : hold_q;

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
      end else if (en_i && we_i) begin
        shadow_written_q[addr_i] <= 1'b1;
      end else if (en_i) begin
        shadow_known_q <= shadow_written_q[addr_i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        shadow_mem_q[addr_i] <= wdata_i;
      end else if (en_i) begin
        shadow_rd_q <= shadow_mem_q[addr_i];
      end
    end

    // Check the word read and its hold through write and idle cycles
    `ABZ_ASSERT(ReadMatchesFlops_A, shadow_known_q |-> rdata_o == shadow_rd_q)
`endif
  end else begin : g_flops
    logic [Width-1:0] mem_q   [Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `ABZ_STATIC_ASSERT(KindKnown_A, Kind <= KindRf32x46)
  `ABZ_ASSERT_ALWAYS(AddrInRange_A, en_i |-> (int'(addr_i) < Depth))

endmodule
