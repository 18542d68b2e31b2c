// Single-port RAM wrapper

module abz_ram_1rw #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 1024,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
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

  // Pick flops or ASAP7 SRAM macros
`ifdef ABZ_ASAP7_MACROS
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacro = (Width * Depth) > MaxFlopBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    // Macro footprints in units of 0.01 um2, from the LEF sizes
    localparam int unsigned Cost256x32 = ((Depth + 255) / 256) * ((Width + 31) / 32) * 35112;
    localparam int unsigned Cost256x64 = ((Depth + 255) / 256) * ((Width + 63) / 64) * 70224;
    localparam int unsigned Cost2048x39 = ((Depth + 2047) / 2048) * ((Width + 38) / 39) * 338698;
    localparam int unsigned Kind =
        ((Cost2048x39 < Cost256x32) && (Cost2048x39 < Cost256x64)) ? 2 :
        (Cost256x64 < Cost256x32) ? 1 : 0;
    localparam int unsigned MacroDepth = (Kind == 2) ? 2048 : 256;
    localparam int unsigned MacroWidth = (Kind == 0) ? 32 : ((Kind == 1) ? 64 : 39);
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
        if (Kind == 0) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (en_i && (row == RowW'(r))),
              .we_in  (we_i),
              .addr_in(word),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (row_data[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Kind == 1) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (en_i && (row == RowW'(r))),
              .we_in  (we_i),
              .addr_in(word),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (row_data[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (en_i && (row == RowW'(r))),
              .we_in  (we_i),
              .addr_in(word),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (row_data[r][c*MacroWidth+:MacroWidth])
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

  `ABZ_ASSERT_ALWAYS(AddrInRange_A, en_i |-> (int'(addr_i) < Depth))

endmodule
