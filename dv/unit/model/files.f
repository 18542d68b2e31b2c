-LDFLAGS -lz
+incdir+dv/model
+incdir+dv/unit/model
rtl/pkg/abz_pkg.sv
dv/dpi/abz_zlib_dpi_pkg.sv
dv/dpi/abz_zlib_dpi.c
dv/model/abz_model_pkg.sv
dv/unit/model/tb_model_zlib.c
dv/unit/model/tb_model.sv
