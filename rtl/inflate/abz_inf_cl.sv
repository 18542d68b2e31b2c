// Code-length code table and multi-symbol decoder

`include "abz_assert.svh"

module abz_inf_cl
  import abz_pkg::*;
  import abz_inflate_pkg::*;
#(
    parameter  int unsigned ClLanes = ClPerCycle,
    localparam int unsigned ClWinW  = ClLanes * ClBitsW
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       build_i,
    input  logic [NumCodeLen-1:0][2:0] lens_i,
    output err_e                       err_o,
    input  logic [    ClWinW-1:0]      bits_i,
    output logic [   ClLanes-1:0][4:0] sym_o,
    output logic [   ClLanes-1:0][7:0] count_o,
    output logic [   ClLanes-1:0][5:0] end_o
);

  `ABZ_ASSERT_RESET_SEEN
  localparam int unsigned SymW = 5;
  localparam int unsigned ClMax = MaxClCodeBits;
  localparam int unsigned KraftW = ClMax + 6;

  err_e                            err_q;
  logic                            empty_q;
  logic [       ClMax:1][ ClMax:0] limit_q;
  logic [       ClMax:1][ ClMax:0] index_base_q;
  logic [NumCodeLen-1:0][SymW-1:0] sorted_q;

  // Table from the lengths, in one cycle
  logic [       ClMax:1][     4:0] counts;
  logic [       ClMax:1][ ClMax:0] limit_d;
  logic [       ClMax:1][ ClMax:0] index_base_d;
  logic [NumCodeLen-1:0][SymW-1:0] sorted_d;
  logic [    KraftW-1:0]           kraft;
  logic [     ClMax+1:0]           first;
  logic [           4:0]           offs;

  always_comb begin
    counts = '0;
    for (int unsigned s = 0; s < NumCodeLen; s++) begin
      for (int unsigned l = 1; l <= ClMax; l++) begin
        if (lens_i[s] == 3'(l)) counts[l] = counts[l] + 5'd1;
      end
    end

    kraft = '0;
    first = '0;
    offs  = '0;
    for (int unsigned l = 1; l <= ClMax; l++) begin
      kraft           = kraft + (KraftW'(counts[l]) << (ClMax - l));
      limit_d[l]      = (ClMax + 1)'(first + (ClMax + 2)'(counts[l]));
      index_base_d[l] = (ClMax + 1)'(offs) - (ClMax + 1)'(first);
      first           = (first + (ClMax + 2)'(counts[l])) << 1;
      offs            = offs + counts[l];
    end

    sorted_d = '0;
    for (int unsigned s = 0; s < NumCodeLen; s++) begin
      logic [4:0] rank;
      rank = '0;
      for (int unsigned t = 0; t < NumCodeLen; t++) begin
        if (lens_i[t] != 3'd0 && (lens_i[t] < lens_i[s] || (lens_i[t] == lens_i[s] && t < s))) begin
          rank = rank + 5'd1;
        end
      end
      if (lens_i[s] != 3'd0 && rank < 5'(NumCodeLen)) sorted_d[rank] = SymW'(s);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q        <= ErrNone;
      empty_q      <= 1'b0;
      limit_q      <= '0;
      index_base_q <= '0;
      sorted_q     <= '0;
    end else if (build_i) begin
      limit_q      <= limit_d;
      index_base_q <= index_base_d;
      sorted_q     <= sorted_d;
      empty_q      <= (kraft == '0);
      if (kraft > KraftW'(1 << ClMax)) err_q <= ErrClOversub;
      else if (kraft != '0 && kraft < KraftW'(1 << ClMax)) err_q <= ErrClIncomplete;
      else err_q <= ErrNone;
    end
  end

  assign err_o = err_q;

  // Decode at every offset a symbol of this cycle can start at
  localparam int unsigned LastOffset = (ClLanes - 1) * ClBitsW;

  logic [LastOffset:0][SymW-1:0] dec_sym;
  logic [LastOffset:0][     4:0] dec_nbits;
  logic [LastOffset:0][     7:0] dec_count;
  logic [LastOffset:0][     5:0] dec_end;
  for (genvar o = 0; o <= LastOffset; o++) begin : gen_offset
    logic             valid;
    logic [      3:0] code_len;
    logic [ SymW-1:0] rank;
    logic [ SymW-1:0] sym;
    logic [ClMax-1:0] after;
    logic             unused_rank;

    assign unused_rank = ^rank;

    abz_inf_canon #(
        .MaxLen (ClMax),
        .NumSyms(NumCodeLen),
        .SymW   (SymW)
    ) u_canon (
        .bits_i      (bits_i[o+:ClMax]),
        .limit_i     (limit_q),
        .index_base_i(index_base_q),
        .sorted_i    (sorted_q),
        .valid_o     (valid),
        .len_o       (code_len),
        .rank_o      (rank),
        .sym_o       (sym)
    );

    // An empty code reads every symbol as one bit meaning length 0, as zlib does
    always_comb begin
      logic [     3:0] len_used;
      logic [SymW-1:0] sym_used;
      len_used   = empty_q ? 4'd1 : (valid ? code_len : 4'd1);
      sym_used   = empty_q ? '0 : sym;
      after      = ClMax'(bits_i[o+:ClBitsW] >> len_used);
      dec_sym[o] = sym_used;
      unique case (sym_used)
        5'd16: begin
          dec_nbits[o] = 5'(len_used) + 5'd2;
          dec_count[o] = 8'd3 + 8'(after[1:0]);
        end
        5'd17: begin
          dec_nbits[o] = 5'(len_used) + 5'd3;
          dec_count[o] = 8'd3 + 8'(after[2:0]);
        end
        5'd18: begin
          dec_nbits[o] = 5'(len_used) + 5'd7;
          dec_count[o] = 8'd11 + 8'(after[6:0]);
        end
        default: begin
          dec_nbits[o] = 5'(len_used);
          dec_count[o] = 8'd1;
        end
      endcase
      dec_end[o] = 6'(o) + 6'(dec_nbits[o]);
    end
  end

  // Each symbol starts where the one before it ends. The start is carried as a one-hot vector,
  // so that every step of the chain is an AND-OR select with no compare in front of it.
  localparam int unsigned SpanW = LastOffset + ClBitsW + 1;

  logic [LastOffset:0][SpanW-1:0] dec_next;

  for (genvar o = 0; o <= LastOffset; o++) begin : gen_next
    assign dec_next[o] = SpanW'(1) << dec_end[o];
  end

  always_comb begin
    logic [SpanW-1:0] start;
    logic [SpanW-1:0] next;
    start = SpanW'(1);
    for (int unsigned k = 0; k < ClLanes; k++) begin
      sym_o[k]   = '0;
      count_o[k] = '0;
      end_o[k]   = '0;
      next       = '0;
      for (int unsigned o = 0; o <= k * ClBitsW; o++) begin
        sym_o[k]   = sym_o[k] | ({SymW{start[o]}} & dec_sym[o]);
        count_o[k] = count_o[k] | ({8{start[o]}} & dec_count[o]);
        end_o[k]   = end_o[k] | ({6{start[o]}} & dec_end[o]);
        next       = next | ({SpanW{start[o]}} & dec_next[o]);
      end
      start = next;
    end
  end

  // Checks
  `ABZ_ASSERT(ClFirstFits_A, end_o[0] != '0 && end_o[0] <= 6'(ClBitsW))
  if (ClLanes > 1) begin : gen_second_check
    `ABZ_ASSERT(ClSecondFits_A, end_o[1] > end_o[0] && end_o[1] - end_o[0] <= 6'(ClBitsW))
  end
  `ABZ_ASSERT_KNOWN(ClErrKnown_A, err_q)

endmodule
