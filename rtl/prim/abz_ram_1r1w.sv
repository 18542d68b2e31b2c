// Two-port RAM wrapper

module abz_ram_1r1w #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 1024,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o
);

  // Behavioural model; synthesis maps arrays over 4,096 bits to macros
  logic [Width-1:0] mem_q     [Depth];
  logic [Width-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  // Read old data on a same-address write
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_q <= mem_q[rd_addr_i];
    end
  end

  assign rd_data_o = rd_data_q;

`ifndef SYNTHESIS
  always_ff @(posedge clk_i) begin
    if (wr_en_i && (int'(wr_addr_i) >= Depth)) begin
      $error("%m: write address %0d beyond depth %0d", wr_addr_i, Depth);
    end
    if (rd_en_i && (int'(rd_addr_i) >= Depth)) begin
      $error("%m: read address %0d beyond depth %0d", rd_addr_i, Depth);
    end
  end
`endif

endmodule
