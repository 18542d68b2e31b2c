[tasks]
n4
n7

[options]
mode prove

[engines]
abc pdr

[script]
n4: read_slang -DSYNTHESIS -DFORMAL -G N=4 abz_rr_arb.sv abz_rr_arb_formal.sv --top abz_rr_arb_formal
n7: read_slang -DSYNTHESIS -DFORMAL -G N=7 abz_rr_arb.sv abz_rr_arb_formal.sv --top abz_rr_arb_formal
prep -top abz_rr_arb_formal

[files]
../../rtl/prim/abz_rr_arb.sv
../../rtl/include/abz_assert.svh
abz_rr_arb_formal.sv
