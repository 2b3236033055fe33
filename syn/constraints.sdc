# Flameback-DPC timing constraints for ASAP7 (times in ps, loads in fF)

# Clock
set clock_period 1876
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Port budgets
set input_delay_max  [expr {0.30 * $clock_period}]
set output_delay_max [expr {0.30 * $clock_period}]
set input_delay_min  50
set output_delay_min 50

# Design name
# current_design gives the name in the router and a design object in
# synthesis, where get_name turns it into the name.
set design_name [current_design]
catch {set design_name [get_name $design_name]}

# Data ports
# In fbk_top rst_ni is asynchronous and only reaches the reset synchronizer,
# so it gets no delay there. Inside the chip a unit's rst_ni comes from that
# synchronizer's flop, so in a unit layout it is timed like any other input
# and its recovery and removal checks are met against the same budget.
if {$design_name eq "fbk_top"} {
  set clock_and_reset [get_ports -quiet {clk_i rst_ni}]
} else {
  set clock_and_reset [get_ports -quiet {clk_i}]
}
set data_inputs [delete_from_list [all_inputs] $clock_and_reset]
set data_outputs [all_outputs]

set_input_delay -clock clk_i -max $input_delay_max $data_inputs
set_input_delay -clock clk_i -min $input_delay_min $data_inputs
set_output_delay -clock clk_i -max $output_delay_max $data_outputs
set_output_delay -clock clk_i -min $output_delay_min $data_outputs

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 $data_outputs

# Reset tree before placement
# The synchronized reset fans out to every control register and stays
# unbuffered until the placer builds its tree, so the recovery checks on the
# asynchronous pins mean nothing before then. Synthesis sets
# time_resets to 0 to drop them, and the layout flow times them in full.
if {![info exists time_resets]} {
  set time_resets 1
}
if {!$time_resets} {
  set_false_path -to [all_registers -async_pins]
}
