# Gate netlist to plain Verilog for Verilator

set netlist $::env(GATE_NETLIST)
set top $::env(GATE_TOP)
set output $::env(GATE_FLAT)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Read the cell functions, leaving the RAM macros as black boxes
foreach lib {
  asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
} {
  yosys read_liberty -ignore_miss_func $lib_dir/$lib
}
foreach lib [glob -nocomplain $lib_dir/fake*.lib] {
  yosys read_liberty -lib $lib
}

# Flatten the cells into the netlist
yosys read_verilog $netlist
yosys hierarchy -check -top $top
yosys flatten
yosys opt_clean -purge
yosys stat
yosys write_verilog -noattr $output
