// Canonical code decoder over a register table

`include "abz_assert.svh"

module abz_inf_canon #(
    parameter int unsigned MaxLen  = 15,
    parameter int unsigned NumSyms = 32,
    parameter int unsigned SymW    = 5,
    localparam int unsigned IdxW   = (NumSyms > 1) ? $clog2(NumSyms) : 1
) (
    input  logic [ MaxLen-1:0]           bits_i,
    input  logic [   MaxLen:1][MaxLen:0] limit_i,
    input  logic [   MaxLen:1][MaxLen:0] index_base_i,
    input  logic [NumSyms-1:0][SymW-1:0] sorted_i,
    output logic                         valid_o,
    output logic [        3:0]           len_o,
    output logic [   IdxW-1:0]           rank_o,
    output logic [   SymW-1:0]           sym_o
);

  logic [MaxLen:1]           hit;
  logic [MaxLen:1]           first;
  logic [MaxLen:1][IdxW-1:0] rank_at;

  // Compare every length at once, then pick the shortest hit with an AND-OR select so that
  // the result does not pass through a fifteen-deep priority chain. The rank is formed in IdxW
  // bits only, because a hit in an accepted code set always has a rank below NumSyms.
  always_comb begin
    logic [MaxLen:0] code;
    logic            seen;
    code = '0;
    for (int unsigned l = 1; l <= MaxLen; l++) begin
      code       = {code[MaxLen-1:0], bits_i[l-1]};
      hit[l]     = code < limit_i[l];
      rank_at[l] = IdxW'(code) + IdxW'(index_base_i[l]);
    end

    seen = 1'b0;
    for (int unsigned l = 1; l <= MaxLen; l++) begin
      first[l] = hit[l] && !seen;
      seen     = seen || hit[l];
    end

    valid_o = seen;
    len_o   = '0;
    rank_o  = '0;
    for (int unsigned l = 1; l <= MaxLen; l++) begin
      len_o  = len_o | ({4{first[l]}} & 4'(l));
      rank_o = rank_o | ({IdxW{first[l]}} & rank_at[l]);
    end
    sym_o = (32'(rank_o) < NumSyms) ? sorted_i[rank_o] : '0;
  end

  `ABZ_STATIC_ASSERT(CanonLenFits_A, MaxLen <= 15)

endmodule
