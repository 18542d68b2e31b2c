[tasks]
shape
strobe
cover
ctx
ctx_done
ctx_cover

[options]
shape: mode bmc
shape: depth 14
strobe: mode bmc
strobe: depth 11
cover: mode cover
cover: depth 10
ctx: mode bmc
ctx: depth 14
ctx_done: mode bmc
ctx_done: depth 19
ctx_cover: mode cover
ctx_cover: depth 14

[engines]
shape: abc bmc3
strobe: abc bmc3
cover: smtbmc yices
ctx: abc bmc3
ctx_done: abc bmc3
ctx_cover: smtbmc yices

[script]
shape: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_SHAPE abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_ram_1r1w.sv abz_skid.sv abz_rr_arb.sv abz_dma_wr_chan.sv abz_dma_wr_ctx.sv abz_dma_wr.sv abz_dma_wr_track.sv abz_dma_wr_formal.sv --top abz_dma_wr_formal
strobe: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_STROBE abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_ram_1r1w.sv abz_skid.sv abz_rr_arb.sv abz_dma_wr_chan.sv abz_dma_wr_ctx.sv abz_dma_wr.sv abz_dma_wr_track.sv abz_dma_wr_formal.sv --top abz_dma_wr_formal
cover: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_COVER abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_ram_1r1w.sv abz_skid.sv abz_rr_arb.sv abz_dma_wr_chan.sv abz_dma_wr_ctx.sv abz_dma_wr.sv abz_dma_wr_track.sv abz_dma_wr_formal.sv --top abz_dma_wr_formal
ctx: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_CTX abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_ram_1r1w.sv abz_skid.sv abz_rr_arb.sv abz_dma_wr_chan.sv abz_dma_wr_ctx.sv abz_dma_wr.sv abz_dma_wr_track.sv abz_dma_wr_formal.sv --top abz_dma_wr_formal
ctx_done: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_CTX -DFORMAL_CTX_DONE abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_ram_1r1w.sv abz_skid.sv abz_rr_arb.sv abz_dma_wr_chan.sv abz_dma_wr_ctx.sv abz_dma_wr.sv abz_dma_wr_track.sv abz_dma_wr_formal.sv --top abz_dma_wr_formal
ctx_cover: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_CTX -DFORMAL_CTX_COVER abz_pkg.sv abz_ram_pkg.sv abz_dma_pkg.sv abz_fifo.sv abz_fifo_ram.sv abz_ram_1r1w.sv abz_skid.sv abz_rr_arb.sv abz_dma_wr_chan.sv abz_dma_wr_ctx.sv abz_dma_wr.sv abz_dma_wr_track.sv abz_dma_wr_formal.sv --top abz_dma_wr_formal
prep -top abz_dma_wr_formal

[files]
../../rtl/include/abz_assert.svh
../../rtl/pkg/abz_pkg.sv
../../rtl/prim/abz_ram_pkg.sv
../../rtl/dma/abz_dma_pkg.sv
../../rtl/prim/abz_fifo.sv
../../rtl/prim/abz_fifo_ram.sv
../../rtl/prim/abz_ram_1r1w.sv
../../rtl/prim/abz_skid.sv
../../rtl/prim/abz_rr_arb.sv
../../rtl/dma/abz_dma_wr_chan.sv
../../rtl/dma/abz_dma_wr_ctx.sv
../../rtl/dma/abz_dma_wr.sv
abz_dma_wr_track.sv
abz_dma_wr_formal.sv
