# Port bits of one netlist module and the cell pins on them

foreach lib $::env(BUDGET_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BUDGET_NETLIST)

# Escape the brackets of a generate scope in the module name, as the Verilog reader stores them
link_design [string map {[ \\[ ] \\]} $::env(BUDGET_MODULE)]

# Write one line a port bit: direction, bit, and the cell pins it drives or is driven by
set out [open $::env(BUDGET_MAP) w]
set bits 0
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name eq "clk_i"} {
    continue
  }
  set direction [get_property $port direction]
  set net [get_nets -quiet $name]
  set pins [list]
  if {$net ne ""} {
    set iterator [$net connected_pin_iterator]
    while {[$iterator has_next]} {
      set pin [$iterator next]
      if {[$pin is_leaf] && ($direction eq "input") == ([get_property $pin direction] eq "input")} {
        lappend pins [get_full_name $pin]
      }
    }
    $iterator finish
  }
  puts $out [list $direction $name $pins]
  incr bits
}
close $out
puts "budget: $bits port bits of $::env(BUDGET_MODULE) in $::env(BUDGET_MAP)"

# Time the register-free paths from each input group to each output group, with zero port delays
create_clock -name clk_i -period 3000 [get_ports clk_i]
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i 0 $inputs
set_output_delay -clock clk_i 0 [all_outputs]
array set through {}
foreach path [find_timing_paths -from $inputs -to [all_outputs] -path_delay max \
                -group_path_count 100000 -endpoint_path_count 50 -unique_paths_to_endpoint] {
  set from [lindex [split [get_full_name [get_property $path startpoint]] {[}] 0]
  set to [lindex [split [get_full_name [get_property $path endpoint]] {[}] 0]
  set delay [expr {3000 - [get_property $path slack]}]
  if {![info exists through($from,$to)] || $delay > $through($from,$to)} {
    set through($from,$to) $delay
  }
}
set out [open [file rootname $::env(BUDGET_MAP)].thru w]
foreach key [lsort [array names through]] {
  puts $out [concat [split $key ,] [format %.0f $through($key)]]
}
close $out
puts "budget: [array size through] combinational port pairs in [file rootname $::env(BUDGET_MAP)].thru"
