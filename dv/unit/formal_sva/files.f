+incdir+rtl/include
rtl/pkg/abz_pkg.sv
rtl/prim/abz_ram_pkg.sv
rtl/dma/abz_dma_pkg.sv
rtl/prim/abz_fifo.sv
rtl/prim/abz_fifo_ram.sv
rtl/prim/abz_skid.sv
rtl/prim/abz_rr_arb.sv
rtl/prim/abz_ram_1r1w.sv
rtl/prim/abz_secded_pkg.sv
rtl/prim/abz_secded_enc.sv
rtl/prim/abz_secded_dec.sv
rtl/lz_match/abz_lz_match_pkg.sv
rtl/lz_match/abz_lz_window_lane.sv
rtl/dma/abz_dma_wr_chan.sv
rtl/dma/abz_dma_wr_ctx.sv
rtl/dma/abz_dma_wr.sv
rtl/dma/abz_dma_rd_chan.sv
rtl/dma/abz_dma_rd_pack.sv
rtl/dma/abz_dma_rd_src.sv
rtl/dma/abz_dma_sg_walk.sv
rtl/dma/abz_dma_rd.sv
dv/formal/abz_formal_pkg.sv
dv/formal/abz_track_word.sv
dv/formal/abz_fifo_sva.sv
dv/formal/abz_skid_sva.sv
dv/formal/abz_rr_arb_sva.sv
dv/formal/abz_dma_wr_track.sv
dv/formal/abz_dma_wr_sva.sv
dv/formal/abz_dma_rd_job_track.sv
dv/formal/abz_dma_rd_sva.sv
dv/formal/abz_dma_sg_track.sv
dv/formal/abz_dma_rd_sg_sva.sv
dv/formal/abz_lz_walk_sva.sv
dv/formal/abz_formal_bind.sv
dv/unit/formal_sva/tb_formal_sva.sv
