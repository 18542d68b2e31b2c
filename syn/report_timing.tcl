# Post-synthesis timing, cells and area by unit

source $::env(SCRIPTS_DIR)/load.tcl

set report_start [clock seconds]
proc elapsed {step} {
  puts [format "report: %s after %d s" $step [expr {[clock seconds] - $::report_start}]]
}

# Time one module of the netlist alone when ABZ_UNIT_MODULE names it, with the default port
# budgets at its ports, so a unit can be timed from the engine netlist without the engine. Only
# the whole netlist is kept buffered, so a module is always buffered again.
set unit_module [info exists ::env(ABZ_UNIT_MODULE)]
set reuse_buffered [expr {[info exists ::env(ABZ_REUSE_BUFFERED)] && !$unit_module}]
if {$unit_module} {
  set ::env(DESIGN_NAME) $::env(ABZ_UNIT_MODULE)
  load_design 1_2_yosys.v 1_synth.sdc
} elseif {$reuse_buffered} {
  load_design 1_synth_buffered.odb 1_synth.sdc
} else {
  load_design 1_synth.odb 1_synth.sdc
}
elapsed "loaded [llength [get_cells *]] cells"

puts "== worst setup slack (WC) as synthesized, before buffering"
report_worst_slack -max -digits 1
elapsed "timed before buffering"

# Buffer high-fanout nets before timing, as the floorplan and placement steps will. A RAM
# write bus or a job-start clear driven by one gate otherwise shows several ns of false
# violation from its unbuffered slew.
if {$reuse_buffered} {
  puts "report: netlist buffered by an earlier run of this report"
} else {
  set_max_fanout 24 [current_design]
  repair_design -buffer_gain 4.0
  elapsed "buffered"

  # Keep the buffered netlist, so the report can run again without buffering
  if {!$unit_module} {
    write_db $::env(RESULTS_DIR)/1_synth_buffered.odb
  }
}

set units {
  abz_lz_match  u_deflate/u_lz_match/
  abz_tok_buf   u_deflate/u_tok_buf/
  abz_huff_tree u_deflate/u_huff_tree/
  abz_enc       u_deflate/u_enc/
  abz_deflate   u_deflate/
  abz_inf_dec   u_inflate/u_dec/
  abz_inf_copy  u_inflate/u_copy/
  abz_inflate   u_inflate/
  abz_dma_rd    u_dma_rd/
  abz_dma_wr    u_dma_wr/
  abz_cmd       u_cmd/
  abz_verify    u_verify/
  abz_integrity u_integrity/
  abz_top       ""
}
if {$::env(DESIGN_NAME) ne "abz_top"} {
  set units [list [lindex [split $::env(DESIGN_NAME) "\$"] 0] ""]
}

# Count cells and macros and sum their area (um2) under each prefix
proc count_insts {prefix} {
  set cells 0
  set macros 0
  set area 0.0
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  set prefix [string map {. /} $prefix]
  foreach inst [[ord::get_db_block] getInsts] {
    if {$prefix ne "" && [string first $prefix [string map {. /} [$inst getName]]] != 0} {
      continue
    }
    set master [$inst getMaster]
    if {[$master isBlock]} {
      incr macros
    } else {
      incr cells
    }
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  }
  return [list $cells $macros $area]
}

# Cells under an instance path. The flattened names separate some levels with a dot rather than
# a slash, so every mix of the two is matched.
proc unit_cells {prefix} {
  set patterns [list ""]
  foreach level [lrange [split $prefix /] 0 end-1] {
    set longer [list]
    foreach pattern $patterns {
      foreach separator {/ .} {
        lappend longer "${pattern}${level}${separator}"
      }
    }
    set patterns $longer
  }
  set cells [list]
  foreach pattern $patterns {
    set cells [concat $cells [get_cells -quiet "${pattern}*"]]
  }
  return $cells
}

# Report the worst register path ending in each unit
proc worst_path {prefix corner delay} {
  if {$prefix eq ""} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -path_group {clk_i vclk_i} \
      -group_path_count 1]
  } else {
    set ends [unit_cells $prefix]
    set paths [find_timing_paths -path_delay $delay -corner $corner -path_group {clk_i vclk_i} \
      -to $ends -group_path_count 1]
  }
  if {[llength $paths] == 0} {
    return [list "-" "-" "-"]
  }
  set path [lindex $paths 0]
  return [list [format %.1f [get_property $path slack]] [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

set run "make synth SYN_TOP=$::env(DESIGN_NAME)"
if {$unit_module} {
  set run "make synth-report SYN_MODULE=$::env(ABZ_UNIT_MODULE)"
}
if {[info exists ::env(ABZ_COMMIT)]} {
  append run ", commit $::env(ABZ_COMMIT)"
}
puts "== cells, area and worst setup slack (WC, 3 ns, high-fanout nets buffered) by unit, from $run"
puts "| Unit | Cells | Area (um2) | Macros | Worst setup slack (ps) |"
puts "|---|---:|---:|---:|---:|"
set worst_paths [list]
foreach {name prefix} $units {
  lassign [count_insts $prefix] cells macros area
  if {$cells == 0} {
    puts "report: FAIL, no cells under $name ($prefix)"
    exit 1
  }
  lassign [worst_path $prefix WC max] slack start end
  puts [format "| `%s` | %d | %.1f | %d | %s |" $name $cells $area $macros $slack]
  lappend worst_paths [format "%-14s %9s  %s -> %s" $name $slack $start $end]
}

puts "\n== worst setup path by unit (WC)"
puts [join $worst_paths "\n"]

puts "\n== ten worst setup paths (WC), one per endpoint"
foreach path [find_timing_paths -path_delay max -corner WC -path_group {clk_i vclk_i} -group_path_count 10 \
  -endpoint_path_count 1] {
  puts [format "%9.1f  %s -> %s" [get_property $path slack] [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# Time the decoder's distance table and header parse where they sit, since their ports have
# no budget of their own
foreach {label prefix} {
  "the distance table" u_inflate/u_dec/u_dtab/
  "the header parse" u_inflate/u_dec/u_hdr/
  "the code-length decode of the header parse" u_inflate/u_dec/u_hdr/u_cl/
} {
  set block_cells [unit_cells $prefix]
  if {[llength $block_cells] > 0} {
    puts "\n== worst setup path through $label (WC)"
    report_checks -path_delay max -corner WC -path_group {clk_i vclk_i} -through $block_cells -digits 1
  }
}
elapsed "timed units"

puts "\n== worst setup path in detail (WC)"
report_checks -path_delay max -corner WC -path_group {clk_i vclk_i} -fields {fanout cap slew} -digits 1

puts "\n== worst hold path (BC)"
report_checks -path_delay min -corner BC -path_group {clk_i vclk_i} -digits 1

# Time the reset release at every asynchronous clear and preset
set sta_recovery_removal_checks_enabled 1
puts "\n== reset release by corner (recovery and removal, high-fanout nets buffered)"
puts "| Check | Corner | Endpoints | Worst slack (ps) | Startpoint | Endpoint |"
puts "|---|---|---:|---:|---|---|"
set reset_failed 0
foreach {check delay} {recovery max removal min} {
  foreach corner {WC BC} {
    # Take one path for every endpoint, so the paths count the endpoints timed
    set paths [find_timing_paths -path_delay $delay -corner $corner -path_group asynchronous \
      -group_path_count 10000000 -endpoint_path_count 1]
    set path [lindex $paths 0]
    set problem ""
    if {$path eq ""} {
      set problem "no asynchronous endpoint timed for $check at $corner"
    } else {
      set slack [get_property $path slack]
      if {[$path check_role] ne $check || ![string is double -strict $slack] || abs($slack) > 1e6} {
        set problem "the worst $check slack at $corner cannot be read"
      }
    }
    if {$problem ne ""} {
      puts "| $check | $corner | [llength $paths] | - | - | - |"
      puts "report: FAIL, $problem"
      set reset_failed 1
      continue
    }
    puts [format "| %s | %s | %d | %.1f | %s | %s |" $check $corner [llength $paths] $slack \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
}

foreach {check delay} {recovery max removal min} {
  foreach corner {WC BC} {
    puts "\n== worst $check path in detail ($corner)"
    report_checks -path_delay $delay -corner $corner -path_group asynchronous \
      -fields {fanout cap slew} -digits 1
  }
}
elapsed "timed the reset release"

puts "\n== slack summary"
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -digits 1
elapsed "done"

if {$reset_failed} {
  exit 1
}
