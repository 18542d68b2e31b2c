// Register slice with skid entry

module abz_skid #(
    parameter type T = logic [7:0]
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  logic main_valid_q;
  logic skid_valid_q;
  T     main_data_q;
  T     skid_data_q;

  assign in_ready_o  = !skid_valid_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o  = main_data_q;

  // Fill the output register first, the skid entry only while the output stalls
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (!main_valid_q || out_ready_i) begin
        main_valid_q <= skid_valid_q || in_valid_i;
        skid_valid_q <= 1'b0;
      end else if (in_valid_i && in_ready_o) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!main_valid_q || out_ready_i) begin
      main_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end else if (in_valid_i && in_ready_o) begin
      skid_data_q <= in_data_i;
    end
  end

  `ABZ_ASSERT(SkidOnlyWhenFull_A, skid_valid_q |-> main_valid_q)
  `ABZ_ASSERT_HANDSHAKE(OutHold_A, out_valid_o, out_ready_i, out_data_o)

endmodule
