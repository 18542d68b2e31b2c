# Sign-off report of a finished layout

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] parasitics.tcl]
set stage 6_final
if {[info exists ::env(SIGNOFF_STAGE)] && $::env(SIGNOFF_STAGE) ne ""} {
  set stage $::env(SIGNOFF_STAGE)
}

# Time the layout under the constraints of this tree, which may be newer than the layout
file copy -force $::env(SDC_FILE) $::env(RESULTS_DIR)/7_signoff.sdc
load_design $stage.odb 7_signoff.sdc
set_propagated_clock [get_clocks clk_i]

# Time an earlier stage on estimates, only to give the best figures of a run that did not finish
set parasitics [abz_read_parasitics $stage]

set report $::env(REPORTS_DIR)/7_signoff.rpt
if {$stage ne "6_final"} {
  set report $::env(REPORTS_DIR)/7_signoff_$stage.rpt
}
set out [open $report w]
puts $out "stage: $stage"
puts $out "parasitics: $parasitics"
puts $out "insertion delay WC, BC: [join $::abz_insertion {, }] ps"

# Worst slack of one kind at one corner, or "none" without a constrained path
proc worst_slack {corner delay} {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
    -sort_by_slack]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

# Slack at each corner, with the virtual clock at that corner's insertion delay
puts $out "\n== slack"
foreach corner $::env(CORNERS) insertion $::abz_insertion {
  set_clock_latency -source $insertion [get_clocks vclk_i]
  puts $out [format "%s setup %s" $corner [worst_slack $corner max]]
  puts $out [format "%s hold %s" $corner [worst_slack $corner min]]
}

# Recovery and removal at every asynchronous clear and preset, with the reset at its budget
puts $out "\n== reset"
foreach corner $::env(CORNERS) insertion $::abz_insertion {
  set_clock_latency -source $insertion [get_clocks vclk_i]
  foreach {check delay} {recovery max removal min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -path_group asynchronous \
      -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $out [format "%s %s none 0" $corner $check]
    } else {
      puts $out [format "%s %s %.1f %d" $corner $check \
        [get_property [lindex $paths 0] slack] [llength $paths]]
    }
  }
}

# Ports lacking a minimum or maximum delay, read back from the written constraints
set sdc_copy [file rootname $report].sdc
write_sdc $sdc_copy
set sdc [open $sdc_copy r]
array set delays {}
while {[gets $sdc line] >= 0} {
  if {![regexp {^set_(input|output)_delay .* -(min|max) .*get_ports \{([^\}]*)\}} $line -> dir kind names]} {
    continue
  }
  foreach name $names {
    set delays($dir,$kind,$name) 1
  }
}
close $sdc

set clock_ports [list]
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}

puts $out "\n== ports"
set checked 0
set missing 0
foreach bterm [[ord::get_db_block] getBTerms] {
  set name [$bterm getName]
  if {[lsearch -exact $clock_ports $name] >= 0 || [[$bterm getNet] getSigType] in {POWER GROUND}} {
    continue
  }
  set dir [expr {[$bterm getIoType] eq "OUTPUT" ? "output" : "input"}]
  incr checked
  foreach kind {min max} {
    if {![info exists delays($dir,$kind,$name)]} {
      puts $out "no $kind $dir delay: $name"
      incr missing
    }
  }
}
puts $out "ports checked $checked"
puts $out "port delays missing $missing"

# Signal nets with more than one pin and no routed wire
puts $out "\n== routing"
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    puts $out "unrouted: [$net getName]"
    incr unrouted
  }
}
puts $out "nets checked $nets"
puts $out "nets unrouted $unrouted"

# Row segments without a tap cell, as the tap insertion may leave a short row beside a macro
puts $out "\n== taps"
set tap_rows [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getName] ne $::env(TAP_CELL_NAME)} {
    continue
  }
  set box [$inst getBBox]
  dict lappend tap_rows [$box yMin] [list [$box xMin] [$box xMax]]
}
set rows 0
set bare 0
foreach row [[ord::get_db_block] getRows] {
  set box [$row getBBox]
  incr rows
  set found 0
  if {[dict exists $tap_rows [$box yMin]]} {
    foreach span [dict get $tap_rows [$box yMin]] {
      if {[lindex $span 0] >= [$box xMin] && [lindex $span 1] <= [$box xMax]} {
        set found 1
        break
      }
    }
  }
  if {!$found} {
    puts $out "no tap: [$row getName]"
    incr bare
  }
}
puts $out "rows checked $rows"
puts $out "rows without tap $bare"

puts $out "\n== end"
close $out
puts "signoff: report in $report"
