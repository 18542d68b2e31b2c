// Tracked word of a stream

module abz_track_word #(
    parameter int unsigned DataW  = 8,
    parameter int unsigned CountW = 3
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  logic              pop_i,
    input  logic [ DataW-1:0] in_data_i,
    input  logic              pick_i,
    output logic [CountW-1:0] count_o,
    output logic              armed_o,
    output logic [CountW-1:0] ahead_o,
    output logic              tracked_pop_o,
    output logic [ DataW-1:0] tracked_data_o
);

  logic              armed_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] ahead_q;
  logic [ DataW-1:0] tracked_q;
  logic              tracked_push;

  assign tracked_push   = push_i && pick_i && !armed_q;
  assign tracked_pop_o  = armed_q && pop_i && (ahead_q == '0);
  assign count_o        = count_q;
  assign armed_o        = armed_q;
  assign ahead_o        = ahead_q;
  assign tracked_data_o = tracked_q;

  // Count words and the words ahead of the tracked one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      armed_q   <= 1'b0;
      ahead_q   <= '0;
      tracked_q <= '0;
    end else begin
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
      if (tracked_push) begin
        armed_q   <= 1'b1;
        ahead_q   <= count_q - CountW'(pop_i);
        tracked_q <= in_data_i;
      end else if (armed_q && pop_i) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (tracked_pop_o) begin
        armed_q <= 1'b0;
      end
    end
  end

endmodule
