# Clock insertion delay of a block

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] parasitics.tcl]
set stage 4_cts
if {[info exists ::env(LATENCY_STAGE)] && $::env(LATENCY_STAGE) ne ""} {
  set stage $::env(LATENCY_STAGE)
}

# Fail a finished layout without its extracted parasitics
load_design $stage.odb $stage.sdc
set_propagated_clock [get_clocks clk_i]
set parasitics [abz_read_parasitics $stage]
if {$stage eq "6_final" && $parasitics ne "spef"} {
  puts "latency: FAIL, no extracted parasitics at $::env(RESULTS_DIR)/6_final.spef"
  exit 1
}

# Take the mean rising clock arrival over the register and macro clock pins at each corner
set pins [all_registers -clock_pins]
if {[llength $pins] == 0} {
  puts "latency: FAIL, no register clock pins"
  exit 1
}
set figures [list]
foreach corner $::env(CORNERS) {
  set sum 0.0
  set count 0
  foreach pin $pins {
    with_output_to_variable text [list report_arrival -scene $corner [get_full_name $pin]]
    if {![regexp {\(clk_i \^\) r (-?[0-9.]+):(-?[0-9.]+)} $text -> early late]} {
      puts "latency: FAIL, no clock arrival at [get_full_name $pin]"
      exit 1
    }
    set sum [expr {$sum + $late}]
    incr count
  }
  set mean [expr {round($sum / $count)}]
  puts [format "latency: %s %d ps over %d clock pins" $corner $mean $count]
  lappend figures $mean
}

# Print the line for syn/constraint.sdc
set commit [exec git -C [file dirname [info script]] rev-parse --short HEAD]
set source "make pnr-latency"
if {$stage ne "4_cts"} {
  set source "make pnr-latency LATENCY_STAGE=$stage"
}
puts "latency: sdc line for $source at $commit"
set key $::env(DESIGN_NAME)
if {[info exists ::env(VERILOG_TOP_PARAMS)] && $::env(VERILOG_TOP_PARAMS) ne ""} {
  set key "{$key $::env(VERILOG_TOP_PARAMS)}"
}
puts "dict set insertion_delay $key {$figures}"
