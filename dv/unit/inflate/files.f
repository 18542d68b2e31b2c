+incdir+rtl/include
+incdir+dv/unit/inflate
rtl/pkg/abz_pkg.sv
rtl/prim/abz_ram_pkg.sv
rtl/prim/abz_secded_pkg.sv
rtl/prim/abz_secded_enc.sv
rtl/prim/abz_secded_dec.sv
rtl/prim/abz_ram_1rw.sv
rtl/prim/abz_ram_1r1w.sv
rtl/prim/abz_ram_1r1w_ecc.sv
rtl/prim/abz_fifo.sv
rtl/prim/abz_skid.sv
rtl/cksum/abz_crc32.sv
rtl/cksum/abz_adler32.sv
rtl/cksum/abz_cksum.sv
rtl/inflate/abz_inflate_pkg.sv
rtl/inflate/abz_inf_canon.sv
rtl/inflate/abz_inf_src.sv
rtl/inflate/abz_inf_cl.sv
rtl/inflate/abz_inf_frame.sv
rtl/inflate/abz_inf_lens.sv
rtl/inflate/abz_inf_tab.sv
rtl/inflate/abz_inf_dtab.sv
rtl/inflate/abz_inf_hdr.sv
rtl/inflate/abz_inf_dec.sv
rtl/inflate/abz_inf_save.sv
rtl/inflate/abz_inf_copy.sv
rtl/inflate/abz_inflate.sv
dv/dpi/abz_zlib_dpi_pkg.sv
dv/dpi/abz_zlib_dpi.c
dv/unit/inflate/tb_inflate_dict_pkg.sv
dv/unit/inflate/tb_inflate_dict.c
dv/unit/inflate/tb_inflate.sv
