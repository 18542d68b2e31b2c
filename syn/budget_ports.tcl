# Port bits of one netlist module and the cell pins on them

foreach lib $::env(BUDGET_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BUDGET_NETLIST)
link_design $::env(BUDGET_MODULE)

# Write one line a port bit: direction, bit, and the cell pins it drives or is driven by
set out [open $::env(BUDGET_MAP) w]
set bits 0
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name in {clk_i rst_ni}} {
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
