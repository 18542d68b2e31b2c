# Port budgets of sub-blocks from the whole-engine timing

source $::env(SCRIPTS_DIR)/load.tcl

set report_start [clock seconds]
proc elapsed {step} {
  puts [format "budget: %s after %d s" $step [expr {[clock seconds] - $::report_start}]]
}

# Read the engine netlist buffered by an earlier timing report, without writing beside it
set ::env(RESULTS_DIR) $::env(ABZ_BUDGET_RESULTS)
load_design 1_synth_buffered.odb 1_synth.sdc
elapsed "loaded [llength [get_cells *]] cells"
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
elapsed "timed"

set period [get_property [get_clocks clk_i] period]

# Parse "(clk_i ^) r min:max f min:max" of report_arrival or report_required at one corner
proc pin_times {command pin scene} {
  with_output_to_variable text [list $command -scene $scene $pin]
  set times [list]
  foreach {all edge min max} [regexp -all -inline {([rf]) (-?[0-9.]+):(-?[0-9.]+)} $text] {
    lappend times [list $min $max]
  }
  return $times
}

proc instance_of {pin} {
  return [get_full_name [get_cells -of_objects $pin]]
}

# Buffers added by repair_design carry the name gain<n>
proc is_repair_buffer {instance} {
  return [regexp {(^|/)gain[0-9]+$} $instance]
}

proc inside {instance prefix} {
  return [string equal -length [string length $prefix] $instance $prefix]
}

# Follow a port bit out of the block through the buffers inside it
proc boundary_drivers {pin prefix} {
  set drivers [list]
  foreach driver [get_pins -quiet -of_objects [get_nets -of_objects $pin] -filter "direction == output"] {
    set instance [instance_of $driver]
    if {[inside $instance $prefix] && [is_repair_buffer $instance]} {
      set drivers [concat $drivers [boundary_drivers [get_pins $instance/A] $prefix]]
    } elseif {![inside $instance $prefix]} {
      lappend drivers $driver
    }
  }
  return $drivers
}

proc boundary_loads {pin prefix} {
  set loads [list]
  foreach load [get_pins -quiet -of_objects [get_nets -of_objects $pin] -filter "direction == input"] {
    set instance [instance_of $load]
    if {[inside $instance $prefix] && [is_repair_buffer $instance]} {
      set loads [concat $loads [boundary_loads [get_pins $instance/Y] $prefix]]
    } elseif {![inside $instance $prefix]} {
      lappend loads $load
    }
  }
  return $loads
}

# Escape the brackets of generate scopes in the instance name, but not the pin's bus index,
# which a macro pin such as wdata_in[25] needs unescaped
proc find_flat_pin {name} {
  set cut [string last / $name]
  set instance [string map {[ \\[ ] \\]} [string range $name 0 [expr {$cut - 1}]]]
  return [get_pins -quiet $instance/[string range $name [expr {$cut + 1}] end]]
}

proc group_of {bit} {
  return [lindex [split $bit {[}] 0]
}

# Wrap a comment into lines of at most 100 characters
proc comment_lines {text} {
  set lines [list]
  set line "  #"
  foreach word [split $text] {
    if {[string length "$line $word"] > 100} {
      lappend lines $line
      set line "  #"
    }
    append line " $word"
  }
  lappend lines $line
  return $lines
}

# The key of a section is its module, followed by the parameters that its instances set to
# other than their defaults (abz_rr_arb,N=8 in BUDGET_BLOCKS gives {abz_rr_arb N 8})
proc section_key {key} {
  set words [list]
  foreach field [split $key ,] {
    set words [concat $words [split $field =]]
  }
  return $words
}

# Print the section of one key. Where several instances share a key, each group takes the
# largest delay and the smallest minimum of any of them, and each combinational path the
# longest delay.
proc print_section {key} {
  set words [section_key $key]
  set label [expr {[llength $words] > 1 ? "\{$words\}" : $words}]
  puts "\n== constraint.sdc section of $words from [join $::key_paths($key) {, }]"
  puts "dict set budget_sections $label \{"
  set untimed [list]
  foreach group [lsort $::key_groups($key)] {
    if {![info exists ::merged($key,$group)]} {
      lappend untimed $group
      continue
    }
    lassign $::merged($key,$group) delay_max delay_min comment
    foreach line [comment_lines $comment] {
      puts $line
    }
    puts "  set_port_budget $group $delay_max $delay_min"
  }
  if {[llength $untimed] == 1} {
    puts [join [comment_lines "$untimed meets only engine ports or constants, so the default budget stays"] \n]
  } elseif {[llength $untimed] > 1} {
    puts [join [comment_lines "[join $untimed {, }] meet only engine ports or constants, so the default budget stays"] \n]
  }
  set paths [list]
  foreach pair [lsort [array names ::through_delay $key|*]] {
    lassign [split $pair |] - from to
    set left [expr {int($::period)}]
    foreach port [list $from $to] {
      if {[info exists ::merged($key,$port)]} {
        set left [expr {$left - [lindex $::merged($key,$port) 0]}]
      } else {
        set left [expr {$left - 1000}]
      }
    }
    lappend paths "$from to $to $::through_delay($pair) of $left ps"
  }
  if {[llength $paths] > 0} {
    puts "  # Combinational paths, each with its delay in synthesis and the time its budgets leave:"
    puts [join [comment_lines [join $paths {, }]] \n]
  }
  puts "\}"
}

# Name of the map and path files of one instance
proc instance_file {path} {
  return [string map {/ - . - [ - ] -} $path]
}

# Report each port group's worst figures at the block boundary
set keys [list]
foreach {key path} $::env(ABZ_BUDGET_BLOCKS) {
  set block [lindex [split $key ,] 0]
  set prefix "$path/"
  if {$key ni $keys} {
    lappend keys $key
    set key_paths($key) [list]
    set key_groups($key) [list]
  }
  lappend key_paths($key) $path
  array unset worst
  array unset count
  array unset group_direction
  set missing 0
  set map [open $::env(ABZ_BUDGET_MAPS)/[instance_file $path].map]
  while {[gets $map line] >= 0} {
    lassign $line direction bit pins
    set group [group_of $bit]
    set group_direction($group) $direction
    foreach name {bits timed} {
      if {![info exists count($group,$name)]} {
        set count($group,$name) 0
      }
    }
    incr count($group,bits)
    set ends [list]
    foreach relative $pins {
      set pin [find_flat_pin $prefix$relative]
      if {$pin eq ""} {
        incr missing
        continue
      }
      if {$direction eq "input"} {
        set ends [concat $ends [boundary_drivers $pin $prefix]]
      } else {
        set ends [concat $ends [boundary_loads $pin $prefix]]
      }
    }
    if {[llength $ends] > 0} {
      incr count($group,timed)
    }

    # Inputs: latest arrival at WC, earliest at BC. Outputs: earliest setup required time at
    # WC and latest hold required time at either corner.
    foreach end [lsort -unique $ends] {
      set name [get_full_name $end]
      if {$direction eq "input"} {
        foreach time [pin_times report_arrival $end WC] {
          set value [lindex $time 1]
          if {![info exists worst($group,max)] || $value > [lindex $worst($group,max) 0]} {
            set worst($group,max) [list $value $bit $name]
          }
        }
        foreach time [pin_times report_arrival $end BC] {
          set value [lindex $time 0]
          if {![info exists worst($group,min)] || $value < [lindex $worst($group,min) 0]} {
            set worst($group,min) [list $value $bit $name]
          }
        }
      } else {
        foreach time [pin_times report_required $end WC] {
          set value [lindex $time 1]
          if {![info exists worst($group,max)] || $value < [lindex $worst($group,max) 0]} {
            set worst($group,max) [list $value $bit $name]
          }
        }
        foreach scene {WC BC} {
          foreach time [pin_times report_required $end $scene] {
            set value [lindex $time 0]
            if {![info exists worst($group,min)] || $value > [lindex $worst($group,min) 0]} {
              set worst($group,min) [list $value $bit $name]
            }
          }
        }
      }
    }
  }
  close $map

  puts "\n== port budgets of $block at $path ($::env(ABZ_BUDGET_RUN))"
  puts "| Port | Bits | Timed | Max | Min | Delay -max | Delay -min | Worst setup bit, pin |"
  puts "|---|---:|---:|---:|---:|---:|---:|---|"
  foreach group [lsort [array names group_direction]] {
    set direction $group_direction($group)
    if {$group ni $key_groups($key)} {
      lappend key_groups($key) $group
    }
    if {![info exists worst($group,max)] || ![info exists worst($group,min)]} {
      puts "| `$group` | $count($group,bits) | $count($group,timed) | - | - | - | - | no path at the boundary |"
      continue
    }
    lassign $worst($group,max) max bit name
    set min [lindex $worst($group,min) 0]

    # Round each delay to 10 ps on the side that leaves the block less time
    if {$direction eq "input"} {
      set delay_max [expr {int(ceil($max / 10.0)) * 10}]
      set delay_min [expr {int(floor($min / 10.0)) * 10}]
    } else {
      set delay_max [expr {int(ceil(($period - $max) / 10.0)) * 10}]
      set delay_min [expr {int(floor(-$min / 10.0)) * 10}]
    }
    puts [format "| `%s` | %d | %d | %.1f | %.1f | %d | %d | %s, %s |" $group $count($group,bits) \
      $count($group,timed) $max $min $delay_max $delay_min $bit $name]

    # Keep the worst figures of the key, with the instance that sets the maximum
    set instance [file dirname $name]
    if {$direction eq "input"} {
      set comment "$group: latest $bit from $instance"
    } else {
      set comment "$group: earliest required $bit at $instance"
    }
    if {![info exists merged($key,$group)]} {
      set merged($key,$group) [list $delay_max $delay_min $comment]
    } else {
      lassign $merged($key,$group) old_max old_min old_comment
      if {$delay_max > $old_max} {
        set merged($key,$group) [list $delay_max [expr {min($delay_min, $old_min)}] $comment]
      } else {
        set merged($key,$group) [list $old_max [expr {min($delay_min, $old_min)}] $old_comment]
      }
    }
  }

  # Keep the longest delay of each combinational path of the key
  set through [open $::env(ABZ_BUDGET_MAPS)/[instance_file $path].thru]
  while {[gets $through line] >= 0} {
    lassign $line from to path_delay
    if {![info exists through_delay($key|$from|$to)] || $path_delay > $through_delay($key|$from|$to)} {
      set through_delay($key|$from|$to) $path_delay
    }
  }
  close $through
  if {$missing > 0} {
    puts "budget: FAIL, $missing pins of $block not found under $path"
  }
  elapsed "reported $block at $path"
}

foreach key $keys {
  print_section $key
}

# Worst setup path ending in the own logic of each unit top, outside the blocks named above, the
# flattened blocks of BUDGET_FLAT and the units below it, with the top last. A flattened block
# keeps its instance path in the names of its registers, which end every path timed here.
proc quote_prefix {prefix} {
  return [regsub -all {\W} $prefix {\\&}]
}

puts "\n== worst setup path (WC) ending in the own logic of each unit, outside the blocks above"
foreach unit [concat $::env(ABZ_BUDGET_UNITS) {{}}] {
  set others [list]
  foreach {key path} $::env(ABZ_BUDGET_BLOCKS) {
    if {$path ne $unit} {
      lappend others [quote_prefix $path]
    }
  }
  foreach path $::env(ABZ_BUDGET_FLAT) {
    lappend others [quote_prefix $path]
  }
  foreach other $::env(ABZ_BUDGET_UNITS) {
    if {$other ne $unit && ![regexp "^[quote_prefix $other]\[/.\]" $unit]} {
      lappend others [quote_prefix $other]
    }
  }
  set outside "^([join $others |])\[/.\]"
  if {$unit eq ""} {
    set cells [get_cells *]
    set label abz_top
  } else {
    set cells [concat [get_cells -quiet "$unit/*"] [get_cells -quiet "$unit.*"]]
    set label $unit
  }
  set ends [list]
  foreach cell $cells {
    if {![regexp $outside [get_full_name $cell]]} {
      lappend ends $cell
    }
  }
  if {[llength $ends] == 0} {
    puts [format "%-22s no own cells" $label]
    continue
  }
  set paths [find_timing_paths -path_delay max -corner WC -path_group {clk_i vclk_i} -to $ends \
    -group_path_count 1]
  if {[llength $paths] == 0} {
    puts [format "%-22s %8d own cells, no timed path ends there" $label [llength $ends]]
    continue
  }
  set path [lindex $paths 0]
  puts [format "%-22s %8d own cells %9.1f  %s -> %s" $label [llength $ends] \
    [get_property $path slack] [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}
elapsed "done"
