// Dynamic block header parser

`include "abz_assert.svh"

module abz_inf_hdr
  import abz_pkg::*;
  import abz_inflate_pkg::*;
#(
    parameter  int unsigned ClLanes = ClPerCycle,
    localparam int unsigned ClWinW  = ClLanes * ClBitsW
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    start_i,
    input  logic                                    abort_i,
    input  logic                                    fixed_i,
    input  logic [       WinBits-1:0]               bits_i,
    input  logic [       WinCntW-1:0]               nbits_i,
    input  logic                                    exhausted_i,
    output logic [      ConsumeW-1:0]               consume_o,
    output logic                                    clear_o,
    output logic                                    ll_known_o,
    output logic                                    done_o,
    output logic                                    stall_o,
    output err_e                                    err_o,
    output logic [               8:0]               nlen_o,
    output logic [NumLitLenFixed-1:0][         3:0] ll_len_o,
    output logic [  NumDistFixed-1:0][         3:0] d_len_o,
    output logic [     MaxCodeBits:1][  LlCntW-1:0] ll_cnt_o,
    output logic [     MaxCodeBits:1][DistCntW-1:0] d_cnt_o
);

  `ABZ_ASSERT_RESET_SEEN
  typedef enum logic [2:0] {
    HdrIdle,
    HdrCounts,
    HdrCl,
    HdrClBuild,
    HdrLens
  } hdr_state_e;

  hdr_state_e                       state_q;
  hdr_state_e                       state_d;
  logic       [           8:0]      nlen_q;
  logic       [           5:0]      ndist_q;
  logic       [           4:0]      ncl_q;
  logic       [           9:0]      have_q;
  logic       [           9:0]      have_d;
  logic       [           3:0]      prev_len_q;
  logic       [           3:0]      prev_len_d;
  logic       [NumCodeLen-1:0][2:0] cl_len_q;
  logic       [           9:0]      lens_total;
  logic       [  ConsumeW-1:0]      consume;
  err_e                             err;
  logic                             lens_clear;

  // Code-length decoder
  logic                             cl_build;
  err_e                             cl_err;
  logic       [    ClWinW-1:0]      cl_bits;
  logic       [           5:0]      cl_skip;
  logic       [   ClLanes-1:0][4:0] cl_sym;
  logic       [   ClLanes-1:0][7:0] cl_count;
  logic       [   ClLanes-1:0][5:0] cl_end;
  logic                             unused_bits;
  logic       [   ClLanes-1:0][9:0] have_before;
  logic       [   ClLanes-1:0][9:0] have_after;
  logic       [   ClLanes-1:0][3:0] cl_value;
  logic                             cl_go;
  logic       [  ConsumeW-1:0]      cl_used;

  // Decoded symbols waiting to be taken
  logic                             pend_valid_q;
  logic                             pend_valid_d;
  logic       [   WinCntW-1:0]      pend_avail_q;
  logic       [   ClLanes-1:0][4:0] pend_sym_q;
  logic       [   ClLanes-1:0][7:0] pend_count_q;
  logic       [   ClLanes-1:0][5:0] pend_end_q;
  logic                             pend_stuck;

  // Length writes
  logic       [   ClLanes-1:0]      lw_valid;
  logic       [   ClLanes-1:0][9:0] lw_start;
  logic       [   ClLanes-1:0][7:0] lw_count;
  logic       [   ClLanes-1:0][3:0] lw_value;
  logic       [   ClLanes-1:0]      lw_valid_q;
  logic       [   ClLanes-1:0][9:0] lw_start_q;
  logic       [   ClLanes-1:0][7:0] lw_count_q;
  logic       [   ClLanes-1:0][3:0] lw_value_q;
  logic                             finish;
  logic                             done_q;
  logic                             ll_known_q;
  logic                             ll_pending;

  abz_inf_cl #(
      .ClLanes(ClLanes)
  ) u_cl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .build_i(cl_build),
      .lens_i (cl_len_q),
      .err_o  (cl_err),
      .bits_i (cl_bits),
      .sym_o  (cl_sym),
      .count_o(cl_count),
      .end_o  (cl_end)
  );

  // Flops, as one write covers a run of up to 138 lengths and the sort reads SortLanes a cycle
  abz_inf_lens #(
      .ClLanes(ClLanes)
  ) u_lens (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (lens_clear),
      .fixed_i   (fixed_i),
      .nlen_i    (nlen_q),
      .wr_valid_i(lw_valid_q),
      .wr_start_i(lw_start_q),
      .wr_count_i(lw_count_q),
      .wr_value_i(lw_value_q),
      .ll_len_o  (ll_len_o),
      .d_len_o   (d_len_o),
      .ll_cnt_o  (ll_cnt_o),
      .d_cnt_o   (d_cnt_o)
  );

  // Decode the symbols that follow the waiting ones. The decoded symbols are registered and taken
  // in the next cycle, so that the decode chain never drives the consume or the header state. The
  // skip assumes every waiting symbol is taken, and the new symbols are dropped when one is not.
  assign cl_skip     = pend_valid_q ? pend_end_q[ClLanes-1] : '0;
  assign cl_bits     = ClWinW'(bits_i[2*ClWinW-1:0] >> cl_skip);
  assign unused_bits = ^bits_i[WinBits-1:2*ClWinW];

  // Lengths and values after each waiting symbol, as if all were taken
  always_comb begin
    logic [9:0] run;
    logic [3:0] prev;
    run  = '0;
    prev = prev_len_q;
    for (int unsigned k = 0; k < ClLanes; k++) begin
      logic [4:0] sym;
      sym            = pend_sym_q[k];
      have_before[k] = have_q + run;
      run            = run + 10'(pend_count_q[k]);
      have_after[k]  = have_q + run;
      cl_value[k]    = (sym < 5'd16) ? 4'(sym) : ((sym == 5'd16) ? prev : 4'd0);
      prev           = cl_value[k];
    end
  end

  // Stuck once the source has ended, the first waiting symbol runs past the last bit and no bits
  // came in after its decode. A symbol decoded before the last refill is decoded again instead.
  assign pend_stuck = exhausted_i && pend_valid_q && (WinCntW'(pend_end_q[0]) > pend_avail_q) &&
      (pend_avail_q == nbits_i);

  // Header steps
  always_comb begin
    state_d      = state_q;
    consume      = '0;
    err          = ErrNone;
    lens_clear   = 1'b0;
    cl_build     = 1'b0;
    have_d       = have_q;
    prev_len_d   = prev_len_q;
    lw_valid     = '0;
    lw_start     = '0;
    lw_count     = '0;
    lw_value     = '0;
    cl_go        = 1'b0;
    cl_used      = '0;
    lens_total   = 10'(nlen_q) + 10'(ndist_q);
    finish       = 1'b0;
    pend_valid_d = 1'b0;

    unique case (state_q)
      HdrIdle: ;

      // Take HLIT, HDIST and HCLEN
      HdrCounts: begin
        if (nbits_i >= WinCntW'(14)) begin
          consume    = ConsumeW'(14);
          lens_clear = 1'b1;
          have_d     = '0;
          prev_len_d = '0;
          if (bits_i[4:0] > 5'd29 || bits_i[9:5] > 5'd29) err = ErrTooManySyms;
          else state_d = HdrCl;
        end
      end

      // Take the code-length code lengths
      HdrCl: begin
        if (nbits_i >= WinCntW'(3) * WinCntW'(ncl_q)) begin
          consume = ConsumeW'(3 * ncl_q);
          state_d = HdrClBuild;
        end
      end

      HdrClBuild: begin
        cl_build = 1'b1;
        state_d  = HdrLens;
      end

      HdrLens: begin
        if (cl_err != ErrNone) begin
          err = cl_err;
        end else begin
          // Take up to ClLanes waiting symbols, stopping at an error, the last length or the last
          // decoded bit
          cl_go = pend_valid_q;
          for (int unsigned k = 0; k < ClLanes; k++) begin
            if (cl_go && have_before[k] < lens_total &&
                WinCntW'(pend_end_q[k]) <= pend_avail_q) begin
              cl_used = ConsumeW'(pend_end_q[k]);
              if ((pend_sym_q[k] == 5'd16 && have_before[k] == '0) ||
                  (have_after[k] > lens_total)) begin
                err   = ErrBadRepeat;
                cl_go = 1'b0;
              end else begin
                lw_valid[k] = 1'b1;
                lw_start[k] = have_before[k];
                lw_count[k] = pend_count_q[k];
                lw_value[k] = cl_value[k];
                have_d      = have_after[k];
                prev_len_d  = cl_value[k];
              end
            end else begin
              cl_go = 1'b0;
            end
          end
          consume      = cl_used;
          finish       = (err == ErrNone) && (have_d == lens_total);
          pend_valid_d = !pend_valid_q || cl_go;
        end
      end

      default: state_d = HdrIdle;
    endcase

    if (err != ErrNone || finish) state_d = HdrIdle;
    if (state_d != HdrLens) pend_valid_d = 1'b0;
  end

  assign consume_o = consume;
  assign err_o = err;
  assign clear_o = lens_clear;
  assign nlen_o = nlen_q;
  assign ll_known_o = ll_known_q;
  assign done_o = done_q;
  assign stall_o = ((state_q inside {HdrCounts, HdrCl}) && (consume == '0) && (err == ErrNone)) ||
      ((state_q == HdrLens) && pend_stuck && (err == ErrNone));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= HdrIdle;
      nlen_q       <= '0;
      ndist_q      <= '0;
      ncl_q        <= '0;
      have_q       <= '0;
      prev_len_q   <= '0;
      cl_len_q     <= '0;
      lw_valid_q   <= '0;
      lw_start_q   <= '0;
      lw_count_q   <= '0;
      lw_value_q   <= '0;
      pend_valid_q <= 1'b0;
      pend_avail_q <= '0;
      pend_sym_q   <= '0;
      pend_count_q <= '0;
      pend_end_q   <= '0;
      done_q       <= 1'b0;
      ll_known_q   <= 1'b0;
    end else begin
      if (start_i) state_q <= HdrCounts;
      else if (abort_i) state_q <= HdrIdle;
      else state_q <= state_d;
      have_q       <= have_d;
      prev_len_q   <= prev_len_d;

      // Hold the symbols decoded this cycle, with the bits they could see
      pend_valid_q <= pend_valid_d && !start_i && !abort_i;
      pend_avail_q <= nbits_i - WinCntW'(cl_skip);
      pend_sym_q   <= cl_sym;
      pend_count_q <= cl_count;
      pend_end_q   <= cl_end;

      // Write the lengths one cycle later, and report the end once the last ones are in
      lw_valid_q   <= lw_valid;
      lw_start_q   <= lw_start;
      lw_count_q   <= lw_count;
      lw_value_q   <= lw_value;
      done_q       <= finish && !abort_i;

      // Report the literal/length set a cycle after its last write, once the write has landed
      ll_known_q   <= (state_q == HdrLens) && (have_q >= 10'(nlen_q)) && !abort_i;

      // Load the counts and the code-length code
      if (lens_clear) begin
        nlen_q  <= 9'(bits_i[4:0]) + 9'd257;
        ndist_q <= 6'(bits_i[9:5]) + 6'd1;
        ncl_q   <= 5'(bits_i[13:10]) + 5'd4;
      end
      if (state_q == HdrCl && consume != '0) begin
        for (int unsigned i = 0; i < NumCodeLen; i++) begin
          cl_len_q[ClOrder[i]] <= (5'(i) < ncl_q) ? bits_i[3*i+:3] : 3'd0;
        end
      end
    end
  end

  // Literal/length writes still on their way to the arrays
  always_comb begin
    ll_pending = 1'b0;
    for (int unsigned k = 0; k < ClLanes; k++) begin
      if (lw_valid_q[k] && lw_start_q[k] < 10'(nlen_q)) ll_pending = 1'b1;
    end
  end

  // Checks
  `ABZ_ASSERT(HdrLlLanded_A, ll_known_o |-> !ll_pending)
  `ABZ_ASSERT(HdrDoneLanded_A, done_o |=> lw_valid_q == '0)
  `ABZ_ASSERT(HdrHaveBound_A, state_q == HdrLens |-> have_q <= 10'(nlen_q) + 10'(ndist_q))
  `ABZ_ASSERT(HdrStartIdle_A, start_i |-> state_q == HdrIdle)
  `ABZ_ASSERT(HdrConsumeFits_A, consume != '0 |-> WinCntW'(consume) <= nbits_i)
  `ABZ_ASSERT(HdrSkipFits_A, pend_valid_d && pend_valid_q |-> WinCntW'(cl_skip) <= nbits_i)
  `ABZ_ASSERT(HdrPendingIdle_A, state_q != HdrLens |-> !pend_valid_q)
  `ABZ_STATIC_ASSERT(HdrLookaheadFits_A, 2 * ClWinW <= WinBits)
  `ABZ_ASSERT_KNOWN(HdrStateKnown_A, state_q)

  // Waiting symbols dropped for want of bits, to be decoded again
  `ABZ_COVER(HdrRedecode_C, pend_valid_q && !pend_valid_d && !finish && err == ErrNone && !abort_i)

endmodule
