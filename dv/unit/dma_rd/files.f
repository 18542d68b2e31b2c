+incdir+rtl/include
rtl/lint/verilator.vlt
rtl/pkg/abz_pkg.sv
rtl/prim/abz_ram_pkg.sv
rtl/dma/abz_dma_pkg.sv
rtl/prim/abz_fifo.sv
rtl/prim/abz_fifo_ram.sv
rtl/prim/abz_rr_arb.sv
rtl/prim/abz_ram_1r1w.sv
rtl/dma/abz_dma_rd_chan.sv
rtl/dma/abz_dma_rd_pack.sv
rtl/dma/abz_dma_sg_walk.sv
rtl/dma/abz_dma_rd_src.sv
rtl/dma/abz_dma_rd.sv
dv/formal/abz_formal_pkg.sv
dv/formal/abz_dma_rd_job_track.sv
dv/formal/abz_dma_rd_sva.sv
dv/unit/dma_rd/tb_dma_rd.sv
