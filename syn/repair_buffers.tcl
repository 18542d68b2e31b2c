# Hold repair beside RAM macros

# Let timing repair add buffers up to half the instance count. The fakeram and fakeregfile
# Liberty asks 50 ps of hold at the write pins in both corners, so each write pin driven
# straight from a flop needs a chain of hold buffers, and ten macros exceed the stock limit
# of 20%.
rename repair_timing_helper repair_timing_helper_stock
proc repair_timing_helper {args} {
  repair_timing_helper_stock -max_buffer_percent 50 {*}$args
}

# Buffer port-to-port feedthroughs
# Put a buffer on every net that joins an input port straight to an output port, because
# remove_buffers in global placement strips the synthesis buffer, buffer_ports skips such nets
# and the hold repair left one of four unbuffered in abz_lz_select (grp_o[173] at -10 ps).
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set feedthroughs 0
foreach net [$block getNets] {
  if {[llength [$net getITerms]] > 0} {
    continue
  }
  set bterms [$net getBTerms]
  if {[lsort -unique [lmap bterm $bterms {$bterm getIoType}]] ne {INPUT OUTPUT}} {
    continue
  }

  # Place it between the pins and leave legalizing to the next detailed placement
  set xs {}
  set ys {}
  foreach bterm $bterms {
    lassign [$bterm getFirstPinLocation] found x y
    lappend xs $x
    lappend ys $y
  }
  set x [expr {([tcl::mathfunc::min {*}$xs] + [tcl::mathfunc::max {*}$xs]) / 2.0 / $dbu}]
  set y [expr {([tcl::mathfunc::min {*}$ys] + [tcl::mathfunc::max {*}$ys]) / 2.0 / $dbu}]

  # Name the buffer and net, because insert_buffer crashes naming them on a net without cells
  incr feedthroughs
  insert_buffer -buffer_cell BUFx2_ASAP7_75t_R -net [get_nets [$net getName]] \
    -location [list $x $y] -buffer_name feedthrough_buf$feedthroughs \
    -net_name feedthrough_net$feedthroughs
}
puts "repair_buffers: buffered $feedthroughs port-to-port feedthroughs"
