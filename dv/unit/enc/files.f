-LDFLAGS -lz
+incdir+rtl/include
rtl/pkg/abz_pkg.sv
rtl/prim/abz_ram_pkg.sv
rtl/prim/abz_secded_pkg.sv
rtl/enc/abz_enc_pkg.sv
rtl/huff_tree/abz_huff_tree_pkg.sv
rtl/prim/abz_secded_enc.sv
rtl/prim/abz_secded_dec.sv
rtl/prim/abz_ram_1r1w.sv
rtl/prim/abz_ram_1r1w_ecc.sv
rtl/prim/abz_ram_1rw.sv
rtl/prim/abz_fifo.sv
rtl/prim/abz_fifo_ram.sv
rtl/tok_buf/abz_tok_hist.sv
rtl/tok_buf/abz_tok_buf.sv
rtl/huff_tree/abz_huff_merge.sv
rtl/huff_tree/abz_huff_replay.sv
rtl/huff_tree/abz_huff_canon.sv
rtl/huff_tree/abz_huff_rank.sv
rtl/huff_tree/abz_huff_build.sv
rtl/huff_tree/abz_huff_hdr.sv
rtl/huff_tree/abz_huff_pass.sv
rtl/huff_tree/abz_huff_sorter.sv
rtl/huff_tree/abz_huff_tree.sv
rtl/enc/abz_enc_fetch.sv
rtl/enc/abz_enc_pipe.sv
rtl/enc/abz_enc_pack.sv
rtl/enc/abz_enc_ctrl.sv
rtl/enc/abz_enc.sv
dv/dpi/abz_zlib_dpi_pkg.sv
dv/dpi/abz_zlib_dpi.c
dv/unit/enc/tb_enc.sv
