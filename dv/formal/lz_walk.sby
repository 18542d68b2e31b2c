# Match finder deep walks: depth, candidate distance and pipeline hold of one window lane at
# the full window size, with the lane RAMs cut to free read data, bounded at depth 72
[options]
mode bmc
depth 72

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -DFORMAL abz_pkg.sv abz_ram_pkg.sv abz_secded_pkg.sv abz_lz_match_pkg.sv abz_secded_enc.sv abz_secded_dec.sv abz_ram_1r1w.sv abz_lz_window_lane.sv abz_lz_walk_formal.sv --top abz_lz_walk_formal
cutpoint -noscopeinfo w:*u_ram.rd_data_o
prep -top abz_lz_walk_formal
flatten
opt -full
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../../rtl/include/abz_assert.svh
../../rtl/pkg/abz_pkg.sv
../../rtl/prim/abz_ram_pkg.sv
../../rtl/prim/abz_secded_pkg.sv
../../rtl/lz_match/abz_lz_match_pkg.sv
../../rtl/prim/abz_secded_enc.sv
../../rtl/prim/abz_secded_dec.sv
../../rtl/prim/abz_ram_1r1w.sv
../../rtl/lz_match/abz_lz_window_lane.sv
abz_lz_walk_formal.sv
