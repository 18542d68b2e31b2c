// Integrity manager

module abz_integrity
  import abz_pkg::*;
#(
    parameter int unsigned CountW = 16
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic     [NumInjIds-1:0]             inj_arm_i,
    input  logic                                 inj_dual_i,
    output ecc_inj_t [NumInjIds-1:0]             inj_o,
    input  ecc_evt_t [NumMemIds-1:0]             evt_i,
    output logic     [NumMemIds-1:0][CountW-1:0] corr_cnt_o,
    output logic     [NumMemIds-1:0][CountW-1:0] uncorr_cnt_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  logic [NumMemIds-1:0][CountW-1:0] corr_cnt_q;
  logic [NumMemIds-1:0][CountW-1:0] uncorr_cnt_q;

  // Turn a register write into a one-cycle request; the RAM wrapper holds it to its next write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_o <= '0;
    end else begin
      for (int unsigned mem = 0; mem < NumInjIds; mem++) begin
        inj_o[mem].single <= inj_arm_i[mem] && !inj_dual_i;
        inj_o[mem].dual   <= inj_arm_i[mem] && inj_dual_i;
      end
    end
  end

  // Count events, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_cnt_q   <= '0;
      uncorr_cnt_q <= '0;
    end else begin
      for (int unsigned mem = 0; mem < NumMemIds; mem++) begin
        if (evt_i[mem].corrected && (corr_cnt_q[mem] != '1)) begin
          corr_cnt_q[mem] <= corr_cnt_q[mem] + 1'b1;
        end
        if (evt_i[mem].uncorrectable && (uncorr_cnt_q[mem] != '1)) begin
          uncorr_cnt_q[mem] <= uncorr_cnt_q[mem] + 1'b1;
        end
      end
    end
  end

  assign corr_cnt_o   = corr_cnt_q;
  assign uncorr_cnt_o = uncorr_cnt_q;

  `ABZ_ASSERT(InjectOneKind_A, !(inj_arm_i != '0 && $isunknown(inj_dual_i)))
  `ABZ_ASSERT_KNOWN(EventsKnown_A, evt_i)

endmodule
