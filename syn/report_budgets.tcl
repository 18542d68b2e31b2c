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
  set line "    #"
  foreach word [split $text] {
    if {[string length "$line $word"] > 100} {
      lappend lines $line
      set line "    #"
    }
    append line " $word"
  }
  lappend lines $line
  return $lines
}

# Print the block's section of syn/constraint.sdc. A combinational path is given with its delay
# from budget_ports.tcl and the time its two budgets leave, a port without a budget counting
# the default of 1,000 ps.
proc print_section {block section untimed delays through_file} {
  array set delay $delays
  puts "\n== constraint.sdc section of $block"
  puts "  $block \{"
  foreach line $section {
    puts $line
  }
  if {[llength $untimed] == 1} {
    puts [join [comment_lines "$untimed meets only engine ports or constants, so the default budget stays"] \n]
  } elseif {[llength $untimed] > 1} {
    puts [join [comment_lines "[join $untimed {, }] meet only engine ports or constants, so the default budget stays"] \n]
  }
  set paths [list]
  set through [open $through_file]
  while {[gets $through line] >= 0} {
    lassign $line from to path_delay
    set left [expr {int($::period)}]
    foreach port [list $from $to] {
      set left [expr {$left - ([info exists delay($port)] ? $delay($port) : 1000)}]
    }
    lappend paths "$from to $to $path_delay of $left ps"
  }
  close $through
  if {[llength $paths] > 0} {
    puts "    # Combinational paths, each with its delay in synthesis and the time its budgets leave:"
    puts [join [comment_lines [join $paths {, }]] \n]
  }
  puts "  \}"
}

# Report each port group's worst figures at the block boundary
foreach {block path} $::env(ABZ_BUDGET_BLOCKS) {
  set prefix "$path/"
  array unset worst
  array unset count
  array unset group_direction
  set missing 0
  set map [open $::env(ABZ_BUDGET_MAPS)/$block.map]
  while {[gets $map line] >= 0} {
    lassign $line direction bit pins
    set group [group_of $bit]
    set group_direction($group) $direction
    foreach key {bits timed} {
      if {![info exists count($group,$key)]} {
        set count($group,$key) 0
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
  set section [list]
  set untimed [list]
  array unset delay
  foreach group [lsort [array names group_direction]] {
    set direction $group_direction($group)
    if {![info exists worst($group,max)] || ![info exists worst($group,min)]} {
      puts "| `$group` | $count($group,bits) | $count($group,timed) | - | - | - | - | no path at the boundary |"
      lappend untimed $group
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

    # Keep the SDC lines of the group, with the instance that sets its budget
    set instance [file dirname $name]
    if {$direction eq "input"} {
      set section [concat $section [comment_lines "$group: latest $bit from $instance"]]
    } else {
      set section [concat $section [comment_lines "$group: earliest required $bit at $instance"]]
    }
    lappend section "    set_port_budget $group $delay_max $delay_min"
    set delay($group) $delay_max
  }
  print_section $block $section $untimed [array get delay] $::env(ABZ_BUDGET_MAPS)/$block.thru
  if {$missing > 0} {
    puts "budget: FAIL, $missing pins of $block not found under $path"
  }
  elapsed "reported $block"
}
