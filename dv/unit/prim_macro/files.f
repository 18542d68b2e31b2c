+define+ABZ_ASAP7_MACROS
rtl/lint/verilator.vlt
dv/unit/prim_macro/prim_macro.vlt
rtl/pkg/abz_pkg.sv
rtl/prim/abz_ram_pkg.sv
rtl/prim/asap7/fakeregfile_128x64.sv
rtl/prim/asap7/fakeregfile_64x64.sv
rtl/prim/asap7/fakeregfile_32x46.sv
rtl/prim/asap7/fakeram7_256x32.sv
rtl/prim/asap7/fakeram_256x64.sv
rtl/prim/asap7/fakeram7_2048x39.sv
rtl/prim/abz_ram_1r1w.sv
rtl/prim/abz_ram_1rw.sv
rtl/prim/abz_secded_pkg.sv
rtl/prim/abz_secded_enc.sv
rtl/prim/abz_secded_dec.sv
rtl/prim/abz_ram_1r1w_ecc.sv
rtl/prim/abz_fifo.sv
rtl/prim/abz_fifo_ram.sv
dv/unit/prim/tb_fifo_pair.sv
dv/unit/prim_macro/tb_ram_check.sv
dv/unit/prim_macro/tb_prim_macro.sv
