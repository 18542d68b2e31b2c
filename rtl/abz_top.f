rtl/pkg/abz_pkg.sv
rtl/prim/abz_ram_pkg.sv
rtl/prim/abz_secded_pkg.sv
rtl/cmd/abz_cmd_pkg.sv
rtl/dma/abz_dma_pkg.sv
rtl/enc/abz_enc_pkg.sv
rtl/huff_tree/abz_huff_tree_pkg.sv
rtl/inflate/abz_inflate_pkg.sv
rtl/lz_match/abz_lz_match_pkg.sv
rtl/prim/abz_fifo.sv
rtl/prim/abz_fifo_ram.sv
rtl/prim/abz_ram_1r1w.sv
rtl/prim/abz_ram_1r1w_ecc.sv
rtl/prim/abz_ram_1rw.sv
rtl/prim/abz_rr_arb.sv
rtl/prim/abz_rst_sync.sv
rtl/prim/abz_secded_dec.sv
rtl/prim/abz_secded_enc.sv
rtl/prim/abz_skid.sv
rtl/integrity/abz_integrity.sv
rtl/cksum/abz_crc32.sv
rtl/cksum/abz_adler32.sv
rtl/cksum/abz_cksum.sv
rtl/lz_match/abz_lz_hash.sv
rtl/lz_match/abz_lz_match.sv
rtl/lz_match/abz_lz_outq.sv
rtl/lz_match/abz_lz_save_sum.sv
rtl/lz_match/abz_lz_save.sv
rtl/lz_match/abz_lz_select.sv
rtl/lz_match/abz_lz_table.sv
rtl/lz_match/abz_lz_unpack.sv
rtl/lz_match/abz_lz_window_lane.sv
rtl/lz_match/abz_lz_window.sv
rtl/tok_buf/abz_tok_buf.sv
rtl/tok_buf/abz_tok_hist.sv
rtl/huff_tree/abz_huff_merge.sv
rtl/huff_tree/abz_huff_replay.sv
rtl/huff_tree/abz_huff_canon.sv
rtl/huff_tree/abz_huff_rank.sv
rtl/huff_tree/abz_huff_build.sv
rtl/huff_tree/abz_huff_hdr.sv
rtl/huff_tree/abz_huff_pass.sv
rtl/huff_tree/abz_huff_sorter.sv
rtl/huff_tree/abz_huff_tree.sv
rtl/enc/abz_enc.sv
rtl/enc/abz_enc_ctrl.sv
rtl/enc/abz_enc_fetch.sv
rtl/enc/abz_enc_pack.sv
rtl/enc/abz_enc_pipe.sv
rtl/deflate/abz_deflate.sv
rtl/inflate/abz_inf_canon.sv
rtl/inflate/abz_inf_cl.sv
rtl/inflate/abz_inf_save.sv
rtl/inflate/abz_inf_copy.sv
rtl/inflate/abz_inf_hdr.sv
rtl/inflate/abz_inf_dec.sv
rtl/inflate/abz_inf_dtab.sv
rtl/inflate/abz_inf_frame.sv
rtl/inflate/abz_inf_lens.sv
rtl/inflate/abz_inf_src.sv
rtl/inflate/abz_inf_tab.sv
rtl/inflate/abz_inflate.sv
rtl/dma/abz_dma_rd.sv
rtl/dma/abz_dma_rd_chan.sv
rtl/dma/abz_dma_rd_pack.sv
rtl/dma/abz_dma_rd_src.sv
rtl/dma/abz_dma_sg_walk.sv
rtl/dma/abz_dma_wr.sv
rtl/dma/abz_dma_wr_chan.sv
rtl/dma/abz_dma_wr_ctx.sv
rtl/cmd/abz_cmd.sv
rtl/cmd/abz_cmd_cpl.sv
rtl/cmd/abz_cmd_dispatch.sv
rtl/cmd/abz_cmd_fetch.sv
rtl/cmd/abz_cmd_load.sv
rtl/cmd/abz_cmd_queue.sv
rtl/cmd/abz_cmd_regs.sv
rtl/cmd/abz_cmd_sched.sv
rtl/top/abz_verify.sv
rtl/top/abz_top.sv
