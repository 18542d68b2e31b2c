+incdir+rtl/include
rtl/pkg/abz_pkg.sv
rtl/prim/abz_ram_pkg.sv
rtl/prim/abz_secded_pkg.sv
rtl/prim/abz_secded_enc.sv
rtl/prim/abz_secded_dec.sv
rtl/prim/abz_ram_1r1w.sv
rtl/prim/abz_ram_1r1w_ecc.sv
rtl/prim/abz_fifo.sv
rtl/prim/abz_fifo_ram.sv
rtl/cksum/abz_adler32.sv
rtl/lz_match/abz_lz_match_pkg.sv
rtl/lz_match/abz_lz_unpack.sv
rtl/lz_match/abz_lz_hash.sv
rtl/lz_match/abz_lz_table.sv
rtl/lz_match/abz_lz_window_lane.sv
rtl/lz_match/abz_lz_window.sv
rtl/lz_match/abz_lz_select.sv
rtl/lz_match/abz_lz_outq.sv
rtl/lz_match/abz_lz_save_sum.sv
rtl/lz_match/abz_lz_save.sv
rtl/lz_match/abz_lz_match.sv
+incdir+dv/model
+incdir+dv/unit/lz_match
dv/dpi/abz_zlib_dpi_pkg.sv
dv/dpi/abz_zlib_dpi.c
dv/model/abz_model_pkg.sv
dv/unit/lz_match/tb_lz_match.sv
