# Read engine: burst shape with failed beats (depth 14), reads in flight against the
# limit of 16 (depth 22) and progress of the compressor source (depth 24), all bounded
[tasks]
shape
flight
progress

[options]
shape: mode bmc
shape: depth 14
flight: mode bmc
flight: depth 22
progress: mode bmc
progress: depth 24

[engines]
abc bmc3

[script]
shape: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_SHAPE -DFORMAL_LONG abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_rr_arb.sv abz_ram_1r1w.sv abz_dma_rd_chan.sv abz_dma_rd_pack.sv abz_dma_sg_walk.sv abz_dma_rd_src.sv abz_dma_rd.sv abz_dma_rd_job_track.sv abz_dma_rd_formal.sv --top abz_dma_rd_formal
flight: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_FLIGHT -DFORMAL_LONG abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_rr_arb.sv abz_ram_1r1w.sv abz_dma_rd_chan.sv abz_dma_rd_pack.sv abz_dma_sg_walk.sv abz_dma_rd_src.sv abz_dma_rd.sv abz_dma_rd_job_track.sv abz_dma_rd_formal.sv --top abz_dma_rd_formal
progress: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_PROGRESS abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_rr_arb.sv abz_ram_1r1w.sv abz_dma_rd_chan.sv abz_dma_rd_pack.sv abz_dma_sg_walk.sv abz_dma_rd_src.sv abz_dma_rd.sv abz_dma_rd_job_track.sv abz_dma_rd_formal.sv --top abz_dma_rd_formal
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
