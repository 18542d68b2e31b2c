`verilator_config

// The shared package defines widths for every unit, so one unit never uses them all
lint_off -rule UNUSEDPARAM -file "*abz_pkg.sv"

// Reset assertions sample the internal reset on the clock; no design flop uses it synchronously
lint_off -rule SYNCASYNCNET
