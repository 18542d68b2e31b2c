# Read engine streams: bursts in buffer order (depth 10), job ends (depth 12) and delivered
# bytes (depth 12), all bounded
[tasks]
bursts
ends
data

[options]
bursts: mode bmc
bursts: depth 10
ends: mode bmc
ends: depth 12
data: mode bmc
data: depth 12

[engines]
abc bmc3

[script]
bursts: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_BURSTS abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_rr_arb.sv abz_ram_1r1w.sv abz_dma_rd_chan.sv abz_dma_rd_pack.sv abz_dma_sg_walk.sv abz_dma_rd_src.sv abz_dma_rd.sv abz_dma_rd_job_track.sv abz_dma_rd_formal.sv --top abz_dma_rd_formal
ends: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_ENDS abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_rr_arb.sv abz_ram_1r1w.sv abz_dma_rd_chan.sv abz_dma_rd_pack.sv abz_dma_sg_walk.sv abz_dma_rd_src.sv abz_dma_rd.sv abz_dma_rd_job_track.sv abz_dma_rd_formal.sv --top abz_dma_rd_formal
data: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_DATA abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_rr_arb.sv abz_ram_1r1w.sv abz_dma_rd_chan.sv abz_dma_rd_pack.sv abz_dma_sg_walk.sv abz_dma_rd_src.sv abz_dma_rd.sv abz_dma_rd_job_track.sv abz_dma_rd_formal.sv --top abz_dma_rd_formal
prep -top abz_dma_rd_formal
flatten
opt -full
memory_map
opt -full

[files]
../../rtl/include/abz_assert.svh
../../rtl/pkg/abz_pkg.sv
../../rtl/prim/abz_ram_pkg.sv
../../rtl/dma/abz_dma_pkg.sv
../../rtl/prim/abz_fifo.sv
../../rtl/prim/abz_fifo_ram.sv
../../rtl/prim/abz_rr_arb.sv
../../rtl/prim/abz_ram_1r1w.sv
../../rtl/dma/abz_dma_rd_chan.sv
../../rtl/dma/abz_dma_rd_pack.sv
../../rtl/dma/abz_dma_sg_walk.sv
../../rtl/dma/abz_dma_rd_src.sv
../../rtl/dma/abz_dma_rd.sv
abz_formal_pkg.sv
abz_dma_rd_job_track.sv
abz_dma_rd_formal.sv
