// Formal and checker helpers

package abz_formal_pkg;

  import abz_pkg::*;

  // Give each memory byte a value from its address and the reading ID. With mark_only set, only
  // bit 0 varies, which keeps the formal model of the 256-bit data path small.
  function automatic logic [7:0] rd_byte(input logic [AxiAddrW-1:0] addr,
                                         input logic [AxiIdW-1:0] id, input logic mark_only);
    if (mark_only) begin
      return {7'd0, ^{addr[15:0], id[0]}};
    end
    return addr[7:0] ^ addr[15:8] ^ {id[1:0], 6'd0};
  endfunction

  // Fill a memory beat at a 32-byte aligned address
  function automatic logic [AxiDataW-1:0] rd_beat(
      input logic [AxiAddrW-1:0] addr, input logic [AxiIdW-1:0] id, input logic mark_only);
    logic [AxiDataW-1:0] data;
    for (int unsigned b = 0; b < AxiDataW / 8; b++) begin
      data[8*b+:8] = rd_byte(addr + AxiAddrW'(b), id, mark_only);
    end
    return data;
  endfunction

endpackage
