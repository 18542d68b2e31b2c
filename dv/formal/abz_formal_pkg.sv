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

  // Build a context state block that passes every load check, with its CRC
  function automatic logic [2*AxiDataW-1:0] ctx_good_state(opcode_e direction);
    ctx_state_t        block;
    logic       [31:0] crc;
    block              = '0;
    block.magic        = CtxMagic;
    block.version      = CtxVersion;
    block.direction    = 8'(direction);
    block.seq          = 32'd1;
    block.adler32      = 32'd1;
    block.hist_adler32 = 32'd1;
    crc                = 32'hffff_ffff;
    for (int b = 0; b < CtxStateBytes - 4; b++) begin
      crc = crc ^ {24'd0, 8'(block >> (8 * b))};
      for (int i = 0; i < 8; i++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hedb8_8320) : (crc >> 1);
      end
    end
    block.crc = ~crc;
    return block;
  endfunction

endpackage
