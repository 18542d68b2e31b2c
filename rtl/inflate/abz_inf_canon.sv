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
    output logic [   SymW-1:0]           sym_o
);

  logic [MaxLen:0] code;
  logic [MaxLen:0] index;

  // Take the shortest length whose code value is under its limit
  always_comb begin
    code    = '0;
    index   = '0;
    valid_o = 1'b0;
    len_o   = '0;
    for (int unsigned l = 1; l <= MaxLen; l++) begin
      code = {code[MaxLen-1:0], bits_i[l-1]};
      if (!valid_o && code < limit_i[l]) begin
        valid_o = 1'b1;
        len_o   = 4'(l);
        index   = code + index_base_i[l];
      end
    end
    sym_o = (index < (MaxLen + 1)'(NumSyms)) ? sorted_i[IdxW'(index)] : '0;
  end

  `ABZ_STATIC_ASSERT(CanonLenFits, MaxLen <= 15)

endmodule
