// RAM mapping rule

package abz_ram_pkg;

  // Flop bit area in 0.01 um2, with its share of write enable, read mux and read register.
  // make synth SYN_TOP=abz_ram_1r1w with FlopsOnly set gave 1,631.9 um2 for Width 256 Depth 8
  // and 3,271.9 um2 for Width 64 Depth 64, both 0.80 um2 a bit.
  localparam int unsigned FlopBitArea = 80;
  localparam int unsigned MaxFlopBits = 4096;

  // Halo in 0.01 um at the pin sides (x) and at the other sides (y) of a macro. These must match
  // MACRO_PLACE_HALO of syn/config.mk, and make lint fails when they differ.
  localparam int unsigned MacroHaloX = 1000;
  localparam int unsigned MacroHaloY = 200;

  // Macro kinds with their shapes and LEF sizes in 0.01 um. The one-port RAM wrapper may use
  // every kind, the two-port wrapper only the register files.
  localparam int unsigned Kinds = 6;
  typedef logic [$clog2(Kinds)-1:0] kind_t;

  localparam int unsigned Kind256x32 = 0;
  localparam int unsigned Kind256x64 = 1;
  localparam int unsigned Kind2048x39 = 2;
  localparam int unsigned KindRf128x64 = 3;
  localparam int unsigned KindRf64x64 = 4;
  localparam int unsigned KindRf32x46 = 5;
  localparam int unsigned KindDepth[Kinds] = '{256, 256, 2048, 128, 64, 32};
  localparam int unsigned KindWidth[Kinds] = '{32, 64, 39, 64, 64, 46};
  localparam int unsigned KindSizeX[Kinds] = '{836, 1672, 2033, 836, 836, 608};
  localparam int unsigned KindSizeY[Kinds] = '{4200, 4200, 16660, 3360, 2800, 1680};

  // Footprint of one macro with its halo in 0.01 um2
  function automatic int unsigned macro_area(kind_t kind);
    return ((KindSizeX[kind] + 2 * MacroHaloX) * (KindSizeY[kind] + 2 * MacroHaloY) + 50) / 100;
  endfunction

  // Tile one macro kind over an array
  function automatic int unsigned tile_area(kind_t kind, int unsigned width,
                                            int unsigned depth);
    return ((depth + KindDepth[kind] - 1) / KindDepth[kind]) *
        ((width + KindWidth[kind] - 1) / KindWidth[kind]) * macro_area(kind);
  endfunction

  function automatic int unsigned flop_area(int unsigned width, int unsigned depth);
    return width * depth * FlopBitArea;
  endfunction

  // Find the kind with the smallest tiled footprint, the earlier kind on a tie
  function automatic int unsigned cheapest_kind(int unsigned first, int unsigned width,
                                                int unsigned depth);
    kind_t best = kind_t'(first);
    for (int unsigned kind = first + 1; kind < Kinds; kind++) begin
      if (tile_area(kind_t'(kind), width, depth) < tile_area(best, width, depth)) begin
        best = kind_t'(kind);
      end
    end
    return int'(best);
  endfunction

  // Decide whether an array belongs in macros, whatever the build
  function automatic bit in_macros(int unsigned first, int unsigned width, int unsigned depth);
    return (tile_area(kind_t'(cheapest_kind(first, width, depth)), width, depth) <
            flop_area(width, depth)) || ((width * depth) > MaxFlopBits);
  endfunction

  // Decide whether a RAM FIFO keeps its RAM part in macros. Its flop form holds every entry in
  // flops, so it is used only where the whole FIFO stays within MaxFlopBits.
  function automatic bit fifo_in_macros(int unsigned width, int unsigned ram_depth,
                                        int unsigned depth);
    return in_macros(KindRf128x64, width, ram_depth) || ((width * depth) > MaxFlopBits);
  endfunction

endpackage
