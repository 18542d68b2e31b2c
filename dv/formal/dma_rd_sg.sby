# Read engine scatter-gather lists, all bounded: list reads and their order (depth 24) and
# extents (depth 14) of a destination walk, and list reads (depth 24), delivered bytes
# (depth 20), stream ends (depth 19) and progress (depth 24) of a source walk, with a cover run
# of each walk at the depth of its extent or byte proof
[tasks]
walk_order proofs
walk proofs
lists proofs
data proofs
ends proofs
progress proofs
cover covers
walk_cover covers

[options]
proofs: mode bmc
covers: mode cover
walk_order: depth 24
walk: depth 14
lists: depth 24
data: depth 20
ends: depth 19
progress: depth 24
cover: depth 20
walk_cover: depth 14

[engines]
proofs: abc bmc3
covers: smtbmc yices

[script]
walk_order: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_WALK -DFORMAL_SG_ORDER -DFORMAL_SG_ERRORS abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_rr_arb.sv abz_ram_1r1w.sv abz_dma_rd_chan.sv abz_dma_rd_pack.sv abz_dma_sg_walk.sv abz_dma_rd_src.sv abz_dma_rd.sv abz_dma_sg_track.sv abz_dma_rd_sg_formal.sv --top abz_dma_rd_sg_formal
walk: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_WALK -DFORMAL_SG_EXT -DFORMAL_SG_ERRORS abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_rr_arb.sv abz_ram_1r1w.sv abz_dma_rd_chan.sv abz_dma_rd_pack.sv abz_dma_sg_walk.sv abz_dma_rd_src.sv abz_dma_rd.sv abz_dma_sg_track.sv abz_dma_rd_sg_formal.sv --top abz_dma_rd_sg_formal
lists: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_SG_ERRORS abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_rr_arb.sv abz_ram_1r1w.sv abz_dma_rd_chan.sv abz_dma_rd_pack.sv abz_dma_sg_walk.sv abz_dma_rd_src.sv abz_dma_rd.sv abz_dma_sg_track.sv abz_dma_rd_sg_formal.sv --top abz_dma_rd_sg_formal
data: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_SG_DATA -DFORMAL_SG_BASES abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_rr_arb.sv abz_ram_1r1w.sv abz_dma_rd_chan.sv abz_dma_rd_pack.sv abz_dma_sg_walk.sv abz_dma_rd_src.sv abz_dma_rd.sv abz_dma_sg_track.sv abz_dma_rd_sg_formal.sv --top abz_dma_rd_sg_formal
ends: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_SG_ENDS -DFORMAL_SG_ERRORS -DFORMAL_SG_BASES abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_rr_arb.sv abz_ram_1r1w.sv abz_dma_rd_chan.sv abz_dma_rd_pack.sv abz_dma_sg_walk.sv abz_dma_rd_src.sv abz_dma_rd.sv abz_dma_sg_track.sv abz_dma_rd_sg_formal.sv --top abz_dma_rd_sg_formal
progress: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_SG_PROGRESS abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_rr_arb.sv abz_ram_1r1w.sv abz_dma_rd_chan.sv abz_dma_rd_pack.sv abz_dma_sg_walk.sv abz_dma_rd_src.sv abz_dma_rd.sv abz_dma_sg_track.sv abz_dma_rd_sg_formal.sv --top abz_dma_rd_sg_formal
cover: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_SG_COVER -DFORMAL_SG_ERRORS abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_rr_arb.sv abz_ram_1r1w.sv abz_dma_rd_chan.sv abz_dma_rd_pack.sv abz_dma_sg_walk.sv abz_dma_rd_src.sv abz_dma_rd.sv abz_dma_sg_track.sv abz_dma_rd_sg_formal.sv --top abz_dma_rd_sg_formal
walk_cover: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_WALK -DFORMAL_SG_COVER -DFORMAL_SG_ERRORS abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_rr_arb.sv abz_ram_1r1w.sv abz_dma_rd_chan.sv abz_dma_rd_pack.sv abz_dma_sg_walk.sv abz_dma_rd_src.sv abz_dma_rd.sv abz_dma_sg_track.sv abz_dma_rd_sg_formal.sv --top abz_dma_rd_sg_formal
prep -top abz_dma_rd_sg_formal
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
abz_dma_sg_track.sv
abz_dma_rd_sg_formal.sv
