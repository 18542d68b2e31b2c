+incdir+rtl/include
rtl/lint/verilator.vlt
rtl/pkg/abz_pkg.sv
rtl/prim/abz_ram_pkg.sv
rtl/dma/abz_dma_pkg.sv
rtl/prim/abz_fifo.sv
rtl/prim/abz_fifo_ram.sv
rtl/prim/abz_skid.sv
rtl/prim/abz_rr_arb.sv
rtl/prim/abz_ram_1r1w.sv
rtl/dma/abz_dma_wr_chan.sv
rtl/dma/abz_dma_wr_ctx.sv
rtl/dma/abz_dma_wr.sv
dv/unit/dma_wr/tb_dma_wr.sv
