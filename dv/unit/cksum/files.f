-LDFLAGS -lz
+incdir+rtl/include
rtl/pkg/abz_pkg.sv
rtl/cksum/abz_crc32.sv
rtl/cksum/abz_adler32.sv
rtl/cksum/abz_cksum.sv
dv/unit/cksum/tb_cksum.c
dv/unit/cksum/tb_cksum.sv
