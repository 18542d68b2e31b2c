// Encoder code assembly pipeline

`include "abz_assert.svh"

module abz_enc_pipe
  import abz_pkg::*;
  import abz_enc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Item with its ring and header data
    input logic                    item_valid_i,
    input item_t                   item_i,
    input logic  [    RawRowW-1:0] raw_rd_data_i,
    input logic                    raw_rd_uncorr_i,
    input logic  [HdrReadBits-1:0] hdr_rd_data_i,

    // Literal code tables, one per lane
    output logic  [Lanes-1:0]                lane_rd_en_o,
    output logic  [Lanes-1:0][LaneAddrW-1:0] lane_rd_addr_o,
    input  code_t [Lanes-1:0]                lane_rd_data_i,

    // Length and distance codes of both banks, index 0 is end of block
    input code_t [1:0][NumLitLen-EobSym-1:0] ll_hi_i,
    input code_t [1:0][         NumDist-1:0] dist_i,

    // To the packer
    output logic     pack_valid_o,
    output pack_in_t pack_o
);

  `ABZ_ASSERT_RESET_SEEN
  localparam int unsigned PairW = 64;
  localparam int unsigned QuadW = 128;
  localparam int unsigned GroupW = 256;
  localparam int unsigned PairLenW = $clog2(PairW + 1);
  localparam int unsigned QuadLenW = $clog2(QuadW + 1);
  localparam int unsigned GroupLenW = $clog2(GroupW + 1);
  localparam int unsigned Pairs = Lanes / 2;
  localparam int unsigned Quads = Lanes / 4;

  // Fields carried by every stage
  typedef struct packed {
    item_kind_e           kind;
    logic                 bank;
    logic                 fixed;
    logic                 err_ecc;
    logic                 check_pos;
    logic [2:0]           bitpos;
    logic [PackW-1:0]     data;
    logic [PackBitsW-1:0] nbits;
  } carry_t;

  // Match codes
  typedef struct packed {
    logic             valid;
    logic [LaneW-1:0] lane;
    len_code_t        lcode;
    dist_code_t       dcode;
  } sym_t;

  typedef struct packed {
    logic [MatchBits-1:0]  bits;
    logic [MatchBitsW-1:0] len;
  } chunk_t;

  // Keep only the low len bits of a code
  function automatic logic [MaxCodeBits-1:0] code_bits(code_t code);
    logic [MaxCodeBits-1:0] mask;
    for (int unsigned i = 0; i < MaxCodeBits; i++) begin
      mask[i] = (CodeLenW'(i) < code.len);
    end
    return code.code & mask;
  endfunction

  // Stage 2: ring data selected, match symbols known
  logic                        s2_valid_q;
  carry_t                      s2_q;
  logic   [       Lanes*8-1:0] s2_bytes_q;
  logic   [         Lanes-1:0] s2_lit_q;
  sym_t   [MaxMatchStarts-1:0] s2_sym_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= item_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_valid_i) begin
      s2_q.kind <= item_i.kind;
      s2_q.bank <= item_i.bank;
      s2_q.fixed <= item_i.fixed;
      s2_q.err_ecc   <= item_i.err_ecc ||
          (raw_rd_uncorr_i && (item_i.kind == ItemGroup || item_i.kind == ItemStored));
      s2_q.check_pos <= item_i.check_pos;
      s2_q.bitpos <= item_i.bitpos;
      s2_q.nbits <= item_i.nbits;
      unique case (item_i.kind)
        ItemStored: s2_q.data <= raw_rd_data_i >> {item_i.offset, 3'b000};
        ItemHdr:    s2_q.data <= PackW'(hdr_rd_data_i);
        ItemBits:   s2_q.data <= PackW'(item_i.data);
        default:    s2_q.data <= '0;
      endcase
      s2_bytes_q <= raw_rd_data_i[Lanes*8*item_i.slot+:Lanes*8];
      s2_lit_q   <= (item_i.kind == ItemGroup) ? item_i.lit_mask : '0;
      for (int unsigned k = 0; k < MaxMatchStarts; k++) begin
        s2_sym_q[k].valid <= (item_i.kind == ItemGroup) && item_i.toks[k].valid;
        s2_sym_q[k].lane  <= item_i.toks[k].lane;
        s2_sym_q[k].lcode <= len_code(item_i.toks[k].len);
        s2_sym_q[k].dcode <= dist_code(item_i.toks[k].distance);
      end
    end
  end

  // Stage 2: literal table reads, length and distance code lookup
  logic                        s3_valid_q;
  carry_t                      s3_q;
  logic   [       Lanes*8-1:0] s3_bytes_q;
  logic   [         Lanes-1:0] s3_lit_q;
  sym_t   [MaxMatchStarts-1:0] s3_sym_q;
  code_t  [MaxMatchStarts-1:0] s3_len_code_q;
  code_t  [MaxMatchStarts-1:0] s3_dist_code_q;

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      lane_rd_en_o[i]   = s2_valid_q && s2_lit_q[i] && !s2_q.fixed;
      lane_rd_addr_o[i] = {s2_q.bank, s2_bytes_q[8*i+:8]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_q       <= s2_q;
      s3_bytes_q <= s2_bytes_q;
      s3_lit_q   <= s2_lit_q;
      s3_sym_q   <= s2_sym_q;
      for (int unsigned k = 0; k < MaxMatchStarts; k++) begin
        if (s2_q.fixed) begin
          s3_len_code_q[k] <= fixed_ll_code(
              LitLenSymW'(EobSym + 1) + LitLenSymW'(s2_sym_q[k].lcode.index)
          );
          s3_dist_code_q[k] <= fixed_dist_code(s2_sym_q[k].dcode.sym);
        end else begin
          s3_len_code_q[k]  <= ll_hi_i[s2_q.bank][s2_sym_q[k].lcode.index+1'b1];
          s3_dist_code_q[k] <= dist_i[s2_q.bank][s2_sym_q[k].dcode.sym];
        end
      end
    end
  end

  // Stage 3: one chunk of bits per lane
  chunk_t [MaxMatchStarts-1:0] match_chunk;
  chunk_t [         Lanes-1:0] lane_chunk;
  logic                        s4_valid_q;
  carry_t                      s4_q;
  chunk_t [         Lanes-1:0] s4_chunk_q;

  always_comb begin
    for (int unsigned k = 0; k < MaxMatchStarts; k++) begin
      logic [MatchBitsW-1:0] at;
      match_chunk[k].bits = MatchBits'(code_bits(s3_len_code_q[k]));
      at                  = MatchBitsW'(s3_len_code_q[k].len);
      match_chunk[k].bits = match_chunk[k].bits | (MatchBits'(s3_sym_q[k].lcode.extra) << at);
      at                  = at + MatchBitsW'(s3_sym_q[k].lcode.extra_bits);
      match_chunk[k].bits = match_chunk[k].bits | (MatchBits'(code_bits(s3_dist_code_q[k])) << at);
      at                  = at + MatchBitsW'(s3_dist_code_q[k].len);
      match_chunk[k].bits = match_chunk[k].bits | (MatchBits'(s3_sym_q[k].dcode.extra) << at);
      match_chunk[k].len  = at + MatchBitsW'(s3_sym_q[k].dcode.extra_bits);
    end

    for (int unsigned i = 0; i < Lanes; i++) begin
      code_t lit;
      lit = s3_q.fixed ? fixed_ll_code(LitLenSymW'(s3_bytes_q[8*i+:8])) : lane_rd_data_i[i];
      lane_chunk[i] = '0;
      if (s3_lit_q[i]) begin
        lane_chunk[i].bits = MatchBits'(code_bits(lit));
        lane_chunk[i].len  = MatchBitsW'(lit.len);
      end
      for (int unsigned k = 0; k < MaxMatchStarts; k++) begin
        if (s3_sym_q[k].valid && (s3_sym_q[k].lane == LaneW'(i))) begin
          lane_chunk[i] = match_chunk[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_q       <= s3_q;
      s4_chunk_q <= lane_chunk;
    end
  end

  // Stage 4: join lane pairs
  logic                             s5_valid_q;
  carry_t                           s5_q;
  logic   [Pairs-1:0][   PairW-1:0] s5_bits_q;
  logic   [Pairs-1:0][PairLenW-1:0] s5_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      s5_q <= s4_q;
      for (int unsigned p = 0; p < Pairs; p++) begin
        s5_bits_q[p] <= PairW'(s4_chunk_q[2*p].bits) |
            (PairW'(s4_chunk_q[2*p+1].bits) << s4_chunk_q[2*p].len);
        s5_len_q[p] <= PairLenW'(s4_chunk_q[2*p].len) + PairLenW'(s4_chunk_q[2*p+1].len);
      end
    end
  end

  // Stage 5: join pairs into quads
  // Bank and code choice are spent by the last stage
  logic                             s6_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  carry_t                           s6_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [Quads-1:0][   QuadW-1:0] s6_bits_q;
  logic   [Quads-1:0][QuadLenW-1:0] s6_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s5_valid_q) begin
      s6_q <= s5_q;
      for (int unsigned p = 0; p < Quads; p++) begin
        s6_bits_q[p] <= QuadW'(s5_bits_q[2*p]) | (QuadW'(s5_bits_q[2*p+1]) << s5_len_q[2*p]);
        s6_len_q[p]  <= QuadLenW'(s5_len_q[2*p]) + QuadLenW'(s5_len_q[2*p+1]);
      end
    end
  end

  // Stage 6: join the group, and trim other items to their length
  logic [   GroupW-1:0] group_bits;
  logic [GroupLenW-1:0] group_len;
  logic [    PackW-1:0] out_data;
  logic [PackBitsW-1:0] out_bits;
  logic [    PackW-1:0] keep_mask;

  always_comb begin
    group_bits = GroupW'(s6_bits_q[0]) | (GroupW'(s6_bits_q[1]) << s6_len_q[0]);
    group_len  = GroupLenW'(s6_len_q[0]) + GroupLenW'(s6_len_q[1]);
    for (int unsigned i = 0; i < PackW; i++) begin
      keep_mask[i] = (PackBitsW'(i) < s6_q.nbits);
    end
    if (s6_q.kind == ItemGroup) begin
      out_data = PackW'(group_bits);
      out_bits = PackBitsW'(group_len);
    end else begin
      out_data = s6_q.data & keep_mask;
      out_bits = s6_q.nbits;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_valid_o <= 1'b0;
    end else begin
      pack_valid_o <= s6_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s6_valid_q) begin
      pack_o.kind      <= s6_q.kind;
      pack_o.err_ecc   <= s6_q.err_ecc;
      pack_o.check_pos <= s6_q.check_pos;
      pack_o.bitpos    <= s6_q.bitpos;
      pack_o.data      <= out_data;
      pack_o.nbits     <= out_bits;
    end
  end

  // Checks
  for (genvar p = 0; p < Pairs; p++) begin : g_pair_check
    `ABZ_ASSERT(PairFits_A,
                s4_valid_q |->
                (PairLenW + 1)'(s4_chunk_q[2*p].len) + (PairLenW + 1)'(s4_chunk_q[2*p+1].len)
                <= (PairLenW + 1)'(PairW))
  end
  `ABZ_ASSERT(GroupFits_A, s6_valid_q |-> group_len <= GroupLenW'(PackW))
  `ABZ_ASSERT(
      StoredBits_A,
      item_valid_i && item_i.kind == ItemStored |-> item_i.nbits <= PackBitsW'(PackW) - {item_i.offset, 3'b000})
  for (genvar i = 0; i < Lanes; i++) begin : g_lane_check
    `ABZ_ASSERT(
        LiteralCoded_A,
        s3_valid_q && s3_lit_q[i] && !s3_q.fixed && !s3_q.err_ecc |-> lane_rd_data_i[i].len != '0)
  end
  for (genvar k = 0; k < MaxMatchStarts; k++) begin : g_match_check
    `ABZ_ASSERT(MatchCoded_A,
                s3_valid_q && s3_sym_q[k].valid && !s3_q.err_ecc |->
                              s3_len_code_q[k].len != '0 && s3_dist_code_q[k].len != '0)
  end

endmodule
