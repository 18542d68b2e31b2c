+incdir+rtl/include
rtl/pkg/abz_pkg.sv
rtl/prim/abz_ram_pkg.sv
rtl/prim/abz_secded_pkg.sv
rtl/prim/abz_secded_enc.sv
rtl/prim/abz_secded_dec.sv
rtl/prim/abz_ram_1r1w.sv
rtl/prim/abz_ram_1r1w_ecc.sv
rtl/lz_match/abz_lz_match_pkg.sv
rtl/lz_match/abz_lz_hash.sv
rtl/lz_match/abz_lz_table.sv
dv/unit/lz_table/tb_lz_table.sv
