[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -DSYNTHESIS -DFORMAL -G Depth=3 abz_fifo.sv abz_track_word.sv abz_fifo_formal.sv --top abz_fifo_formal
depth4: read_slang -DSYNTHESIS -DFORMAL -G Depth=4 abz_fifo.sv abz_track_word.sv abz_fifo_formal.sv --top abz_fifo_formal
prep -top abz_fifo_formal

[files]
../../rtl/prim/abz_fifo.sv
../../rtl/include/abz_assert.svh
abz_fifo_formal.sv
abz_track_word.sv
