# Read engine with the decompressor's dictionary client in place of its source client, and
# dictionaries ahead of the compressor source: bursts in buffer order (depth 10), job ends
# (depth 12), delivered bytes (depth 12), the limit of 8 dictionary reads in flight (depth 22)
# and burst shape with failed beats (depth 14), all bounded, with a cover run of the limit, of a
# failed dictionary and of a source stream behind its dictionary
[tasks]
bursts proofs
ends proofs
data proofs
flight proofs
shape proofs
cover covers

[options]
proofs: mode bmc
covers: mode cover
bursts: depth 10
ends: depth 12
data: depth 12
flight: depth 22
shape: depth 14
cover: depth 22

[engines]
proofs: abc bmc3
covers: smtbmc yices

[script]
bursts: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_DICT -DFORMAL_BURSTS abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_rr_arb.sv abz_ram_1r1w.sv abz_dma_rd_chan.sv abz_dma_rd_pack.sv abz_dma_sg_walk.sv abz_dma_rd_src.sv abz_dma_rd.sv abz_dma_rd_job_track.sv abz_dma_rd_formal.sv --top abz_dma_rd_formal
ends: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_DICT -DFORMAL_ENDS abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_rr_arb.sv abz_ram_1r1w.sv abz_dma_rd_chan.sv abz_dma_rd_pack.sv abz_dma_sg_walk.sv abz_dma_rd_src.sv abz_dma_rd.sv abz_dma_rd_job_track.sv abz_dma_rd_formal.sv --top abz_dma_rd_formal
data: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_DICT -DFORMAL_DATA abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_rr_arb.sv abz_ram_1r1w.sv abz_dma_rd_chan.sv abz_dma_rd_pack.sv abz_dma_sg_walk.sv abz_dma_rd_src.sv abz_dma_rd.sv abz_dma_rd_job_track.sv abz_dma_rd_formal.sv --top abz_dma_rd_formal
flight: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_DICT -DFORMAL_FLIGHT -DFORMAL_LONG abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_rr_arb.sv abz_ram_1r1w.sv abz_dma_rd_chan.sv abz_dma_rd_pack.sv abz_dma_sg_walk.sv abz_dma_rd_src.sv abz_dma_rd.sv abz_dma_rd_job_track.sv abz_dma_rd_formal.sv --top abz_dma_rd_formal
shape: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_DICT -DFORMAL_SHAPE -DFORMAL_LONG abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_rr_arb.sv abz_ram_1r1w.sv abz_dma_rd_chan.sv abz_dma_rd_pack.sv abz_dma_sg_walk.sv abz_dma_rd_src.sv abz_dma_rd.sv abz_dma_rd_job_track.sv abz_dma_rd_formal.sv --top abz_dma_rd_formal
cover: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_DICT -DFORMAL_SHAPE -DFORMAL_COVER -DFORMAL_LONG abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_rr_arb.sv abz_ram_1r1w.sv abz_dma_rd_chan.sv abz_dma_rd_pack.sv abz_dma_sg_walk.sv abz_dma_rd_src.sv abz_dma_rd.sv abz_dma_rd_job_track.sv abz_dma_rd_formal.sv --top abz_dma_rd_formal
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
