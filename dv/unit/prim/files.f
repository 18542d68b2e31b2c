rtl/lint/verilator.vlt
rtl/pkg/abz_pkg.sv
rtl/prim/abz_ram_pkg.sv
rtl/prim/abz_secded_pkg.sv
rtl/prim/abz_secded_enc.sv
rtl/prim/abz_secded_dec.sv
rtl/prim/abz_ram_1r1w.sv
rtl/prim/abz_ram_1r1w_ecc.sv
rtl/prim/abz_fifo.sv
rtl/prim/abz_fifo_ram.sv
rtl/prim/abz_skid.sv
rtl/prim/abz_rr_arb.sv
dv/unit/prim/tb_fifo_pair.sv
dv/unit/prim/tb_prim.sv
