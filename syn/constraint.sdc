# Timing constraints for ASAP7 (ps)

set clk_period 3000

# Port budgets: a third of the cycle for logic outside the block on each side
set in_delay_max 1000
set in_delay_min 100
set out_delay_max 1000
set out_delay_min 50

# Clock
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Inputs and outputs
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -max $in_delay_max $data_inputs
set_input_delay -clock clk_i -min $in_delay_min $data_inputs
set_output_delay -clock clk_i -max $out_delay_max [all_outputs]
set_output_delay -clock clk_i -min $out_delay_min [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Static test mode and asynchronous reset at the top
if {[llength [get_ports -quiet test_mode_i]] > 0} {
  # Hold test_mode_i low, because it changes only in scan test with the clock stopped.
  # This also turns off the scan path from rst_ni around the reset synchronizer.
  set_case_analysis 0 [get_ports test_mode_i]

  # Cut paths from rst_ni, because it reaches only the asynchronous clear of the reset
  # synchronizer, whose release is retimed by two flops before any other flop sees it.
  set_false_path -from [get_ports rst_ni]
}
