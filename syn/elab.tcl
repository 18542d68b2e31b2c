# Elaboration check of the whole design

set top abz_top
if {[info exists ::env(ELAB_TOP)]} {
  set top $::env(ELAB_TOP)
}
set file_list rtl/abz_top.f
if {[info exists ::env(ELAB_F)]} {
  set file_list $::env(ELAB_F)
}

yosys read_slang -D SYNTHESIS -I rtl/include -f $file_list --top $top
yosys hierarchy -check -top $top
yosys proc
yosys opt_clean

# Reject latches, loops, undriven and multiply driven nets
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert -noinit
