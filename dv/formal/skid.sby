[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL abz_skid.sv abz_track_word.sv abz_skid_formal.sv --top abz_skid_formal
prep -top abz_skid_formal

[files]
../../rtl/prim/abz_skid.sv
../../rtl/include/abz_assert.svh
abz_skid_formal.sv
abz_track_word.sv
