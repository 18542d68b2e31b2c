+incdir+rtl/include
+incdir+dv/model
rtl/pkg/abz_pkg.sv
rtl/prim/abz_ram_pkg.sv
rtl/prim/abz_ram_1r1w.sv
rtl/prim/abz_fifo.sv
rtl/huff_tree/abz_huff_tree_pkg.sv
rtl/huff_tree/abz_huff_sorter.sv
rtl/huff_tree/abz_huff_merge.sv
rtl/huff_tree/abz_huff_replay.sv
rtl/huff_tree/abz_huff_canon.sv
rtl/huff_tree/abz_huff_rank.sv
rtl/huff_tree/abz_huff_build.sv
rtl/huff_tree/abz_huff_pass.sv
rtl/huff_tree/abz_huff_hdr.sv
rtl/huff_tree/abz_huff_tree.sv
dv/dpi/abz_zlib_dpi_pkg.sv
dv/dpi/abz_zlib_dpi.c
dv/model/abz_model_pkg.sv
dv/unit/huff_tree/tb_huff_tree.sv
