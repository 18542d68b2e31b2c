// RAM FIFO, first word fall-through

module abz_fifo_ram #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  T                  in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output T                  out_data_o,
    output logic [CountW-1:0] count_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  localparam int unsigned DataW = $bits(T);
  localparam int unsigned RamDepth = (Depth > 3) ? Depth - 2 : 0;
  localparam bit RamInMacros =
      (RamDepth > 0) && abz_ram_pkg::fifo_in_macros(DataW, RamDepth, Depth);

  // Fall back to the flop FIFO where the rule keeps the RAM part in flops. The two agree at the
  // ports cycle by cycle.
  if (!RamInMacros) begin : g_flops
    abz_fifo #(
        .T    (T),
        .Depth(Depth)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (in_valid_i),
        .in_ready_o (in_ready_o),
        .in_data_i  (in_data_i),
        .out_valid_o(out_valid_o),
        .out_ready_i(out_ready_i),
        .out_data_o (out_data_o),
        .count_o    (count_o)
    );
  end else begin : g_slots
    // Three output slots let the RAM read enable come from registers only, keeping out_ready_i
    // away from the macro pins. The RAM part then never holds more than Depth - 2 words.
    localparam int unsigned Slots = 3;
    localparam int unsigned SlotW = $clog2(Slots);
    localparam int unsigned SlotCountW = $clog2(Slots + 1);
    localparam int unsigned RamAddrW = (RamDepth > 1) ? $clog2(RamDepth) : 1;

    T                      slot_q       [Slots];
    T                      slot_d       [Slots];
    logic [SlotCountW-1:0] slot_count_q;
    logic [SlotCountW-1:0] slot_kept;
    logic                  pending_q;
    logic [    CountW-1:0] ram_count_q;
    logic [    CountW-1:0] count_q;
    logic                  push;
    logic                  pop;
    logic [  SlotCountW:0] slot_used;
    logic                  slot_space;
    logic                  bypass;
    logic                  ram_wr_en;
    logic                  ram_rd_en;
    logic [     DataW-1:0] ram_rd_data;

    assign in_ready_o  = (count_q != CountW'(Depth));
    assign out_valid_o = (count_q != '0);
    assign out_data_o  = slot_q[0];
    assign count_o     = count_q;
    assign push        = in_valid_i && in_ready_o;
    assign pop         = out_valid_o && out_ready_i;

    // Route a push past the RAM while the RAM part is empty
    assign slot_used   = (SlotCountW + 1)'(slot_count_q) + (SlotCountW + 1)'(pending_q);
    assign slot_space  = (slot_used < (SlotCountW + 1)'(Slots));
    assign bypass      = push && (ram_count_q == '0) && slot_space;
    assign ram_wr_en   = push && !bypass;
    assign ram_rd_en   = (ram_count_q != '0) && slot_space;
    assign slot_kept   = slot_count_q - SlotCountW'(pop);

    // Shift out the head, then append the RAM word and the bypassed push in order
    always_comb begin
      slot_d = slot_q;
      if (pop) begin
        for (int i = 0; i + 1 < Slots; i++) begin
          slot_d[i] = slot_q[i+1];
        end
      end
      if (pending_q) begin
        slot_d[SlotW'(slot_kept)] = T'(ram_rd_data);
      end
      if (bypass) begin
        slot_d[SlotW'(slot_kept+SlotCountW'(pending_q))] = in_data_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_count_q <= '0;
        pending_q    <= 1'b0;
        ram_count_q  <= '0;
        count_q      <= '0;
      end else begin
        slot_count_q <= slot_kept + SlotCountW'(pending_q) + SlotCountW'(bypass);
        pending_q    <= ram_rd_en;
        ram_count_q  <= ram_count_q + CountW'(ram_wr_en) - CountW'(ram_rd_en);
        count_q      <= count_q + CountW'(push) - CountW'(pop);
      end
    end

    // Store slot data without reset
    always_ff @(posedge clk_i) begin
      slot_q <= slot_d;
    end

    logic [RamAddrW-1:0] wr_ptr_q;
    logic [RamAddrW-1:0] rd_ptr_q;

    // Advance a pointer with wrap at the RAM depth
    function automatic logic [RamAddrW-1:0] next_ptr(logic [RamAddrW-1:0] ptr);
      return (ptr == RamAddrW'(RamDepth - 1)) ? '0 : ptr + 1'b1;
    endfunction

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (ram_wr_en) begin
          wr_ptr_q <= next_ptr(wr_ptr_q);
        end
        if (ram_rd_en) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
      end
    end

    // Place the RAM part in macros even where it alone would fit in flops, because the flop FIFO
    // would then hold more than 4,096 bits
    abz_ram_1r1w #(
        .Width     (DataW),
        .Depth     (RamDepth),
        .MacrosOnly(1'b1)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (ram_wr_en),
        .wr_addr_i(wr_ptr_q),
        .wr_data_i(in_data_i),
        .rd_en_i  (ram_rd_en),
        .rd_addr_i(rd_ptr_q),
        .rd_data_o(ram_rd_data)
    );

    // Check that a read never meets a write to the same word
    `ABZ_ASSERT(RamNoCollision_A, ram_wr_en && ram_rd_en |-> wr_ptr_q != rd_ptr_q)
    `ABZ_ASSERT(RamCountInRange_A, ram_count_q <= CountW'(RamDepth))

    // Check the count only where its width can exceed the depth
    if ((2 ** CountW) - 1 > Depth) begin : g_count_check
      `ABZ_ASSERT(CountInRange_A, count_q <= CountW'(Depth))
    end
    `ABZ_ASSERT(CountsAgree_A, count_q == CountW'(slot_count_q) + CountW'(pending_q) + ram_count_q)
    `ABZ_ASSERT(HeadInSlot_A, count_q != '0 |-> slot_count_q != '0)
    `ABZ_ASSERT(NextInSlotOrRead_A, count_q >= CountW'(2) |-> slot_used >= (SlotCountW + 1)'(2))
    `ABZ_ASSERT(SlotsInRange_A, slot_used <= (SlotCountW + 1)'(Slots))
    `ABZ_ASSERT(RamOnlyBehindSlots_A, ram_count_q != '0 |-> slot_count_q != '0)
  end

  `ABZ_ASSERT_KNOWN(OutValidKnown_A, out_valid_o)
  `ABZ_ASSERT_HANDSHAKE(OutHold_A, out_valid_o, out_ready_i, out_data_o)

endmodule
