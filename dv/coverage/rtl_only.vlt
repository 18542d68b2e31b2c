`verilator_config

// Instrument the RTL only
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
