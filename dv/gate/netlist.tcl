# Gate netlist and cell functions for Verilator

set netlist $::env(GATE_NETLIST)
set top $::env(GATE_TOP)
set cells_out $::env(GATE_CELLS)
set flat_out $::env(GATE_FLAT)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set logic_libs {
  asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz
}
set seq_lib asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib

# Write each logic cell as one expression where ABC can. Liberty functions arrive as sums of
# products with an inverter per literal, which costs Verilator several times the memory.
foreach lib $logic_libs {
  yosys read_liberty -ignore_miss_func $lib_dir/$lib
}
yosys opt -purge
yosys abc -g AND,NAND,OR,NOR,XOR,XNOR,ANDNOT,ORNOT,MUX,AOI3,OAI3,AOI4,OAI4
yosys opt_clean -purge
yosys write_verilog -noattr $cells_out.logic
yosys design -reset

# Write the flip-flops and latches as Liberty gives them
yosys read_liberty -ignore_miss_func $lib_dir/$seq_lib
yosys write_verilog -noattr $cells_out.seq
yosys design -reset

# Join both into one cell file
set out [open $cells_out w]
foreach part {logic seq} {
  set in [open $cells_out.$part]
  puts -nonewline $out [read $in]
  close $in
  file delete $cells_out.$part
}
close $out

# Flatten the hierarchy of a unit, keeping cells and RAM macros as instances
if {$flat_out ne ""} {
  foreach lib [concat $logic_libs $seq_lib] {
    yosys read_liberty -lib $lib_dir/$lib
  }
  foreach lib [glob -nocomplain $lib_dir/fake*.lib] {
    yosys read_liberty -lib $lib
  }
  yosys read_verilog $netlist
  yosys hierarchy -check -top $top
  yosys setattr -mod -unset keep_hierarchy
  yosys flatten
  yosys hierarchy -top $top
  yosys stat
  yosys write_verilog -noattr $flat_out
}
