+incdir+rtl/include
-f rtl/abz_top.f
+incdir+dv/tb
+incdir+dv/model
dv/dpi/abz_zlib_dpi_pkg.sv
dv/model/abz_model_pkg.sv
dv/tb/abz_tb_ctl_if.sv
dv/tb/abz_axi_if.sv
dv/tb/abz_axil_if.sv
dv/tb/abz_tb_pkg.sv
dv/tb/tb_top.sv
dv/formal/abz_cmd_sva.sv
dv/formal/abz_cmd_bind.sv
dv/dpi/abz_zlib_dpi.c
