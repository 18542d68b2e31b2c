// Two-port RAM wrapper with SECDED

module abz_ram_1r1w_ecc
  import abz_pkg::*;
#(
    parameter  int unsigned DataW     = 64,
    parameter  int unsigned Depth     = 1024,
    parameter  bit          FlopsOnly = 1'b0,
    localparam int unsigned AddrW     = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CodeW     = abz_secded_pkg::hamming_width(DataW) + DataW + 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 wr_en_i,
    input  logic     [AddrW-1:0] wr_addr_i,
    input  logic     [DataW-1:0] wr_data_i,
    input  ecc_inj_t             inj_i,
    input  logic                 rd_en_i,
    input  logic     [AddrW-1:0] rd_addr_i,
    output logic     [DataW-1:0] rd_data_o,
    output logic                 rd_corrected_o,
    output logic                 rd_uncorrectable_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  ecc_inj_t             inj_pending_q;
  ecc_inj_t             inj_active;
  logic     [CodeW-1:0] wr_code;
  logic     [CodeW-1:0] wr_code_flipped;
  logic     [CodeW-1:0] rd_code;
  logic                 rd_valid_q;
  logic                 corrected;
  logic                 uncorrectable;

  abz_secded_enc #(
      .DataW(DataW)
  ) u_enc (
      .data_i(wr_data_i),
      .code_o(wr_code)
  );

  // Hold the latest injection request until the next write, then flip one or two bits of it
  assign inj_active = (inj_i != '0) ? inj_i : inj_pending_q;
  assign wr_code_flipped = wr_code ^ {{(CodeW - 2) {1'b0}}, inj_active.dual,
                                      inj_active.single | inj_active.dual};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_pending_q <= '0;
    end else if (wr_en_i) begin
      inj_pending_q <= '0;
    end else begin
      inj_pending_q <= inj_active;
    end
  end

  abz_ram_1r1w #(
      .Width    (CodeW),
      .Depth    (Depth),
      .FlopsOnly(FlopsOnly)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_en_i),
      .wr_addr_i(wr_addr_i),
      .wr_data_i(wr_code_flipped),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_addr_i),
      .rd_data_o(rd_code)
  );

  abz_secded_dec #(
      .DataW(DataW)
  ) u_dec (
      .code_i         (rd_code),
      .data_o         (rd_data_o),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );

  // Qualify the flags with a read in the previous cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_en_i;
    end
  end

  assign rd_corrected_o     = rd_valid_q && corrected;
  assign rd_uncorrectable_o = rd_valid_q && uncorrectable;

  `ABZ_ASSERT_KNOWN(FlagsKnown_A, {rd_corrected_o, rd_uncorrectable_o})
  `ABZ_ASSERT(OneFlag_A, !(rd_corrected_o && rd_uncorrectable_o))

endmodule
