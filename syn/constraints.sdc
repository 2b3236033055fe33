# Flameback-DPC timing constraints for ASAP7 (times in ps, loads in fF)

# Clock
set clock_period 1876
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Clock uncertainty
# The setup allowance covers jitter and the skew between this block's tree
# and a neighbour's, which a layout of one block never sees. Hold gets a
# fixed 10 ps for the same skew.
set setup_uncertainty [expr {0.02 * $clock_period}]
set hold_uncertainty  10
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk_i]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk_i]

# Port budgets
set input_delay_max  [expr {0.30 * $clock_period}]
set output_delay_max [expr {0.30 * $clock_period}]
set input_delay_min  50
set output_delay_min 50

# Reset stage
# rst_ni clears the block's own reset flops and nothing else: the two flops
# of the synchronizer in a top, the single reset stage in a unit. A top's
# rst_ni is the asynchronous chip reset, which only that synchronizer may
# take. A unit's rst_ni comes from a top's synchronizer flop, so it changes
# just after a clock edge and is timed as a data input.
set reset_flops {}
foreach pin [get_pins -quiet -of_objects [get_nets -quiet rst_ni]] {
  if {[get_property $pin direction] eq "input"} {
    lappend reset_flops [get_cells -of_objects $pin]
  }
}
set reset_is_async [expr {[llength $reset_flops] >= 2}]

# Neighbours' clock
# A neighbour on the chip is clocked from the same tree as this block, so
# its flops see the edge when ours do, up to a few hundred picoseconds after
# the clock port once the tree is built. The port delays therefore count from
# the clock's arrival at one of the reset flops, which the layout propagates
# at each corner, and input and output paths each keep 70% of the period.
# With ideal clocks, as in synthesis and before the tree, that arrival is the
# clock edge itself.
set reference_pin {}
foreach flop $reset_flops {
  foreach pin [get_pins -quiet -of_objects $flop] {
    if {[get_property $pin direction] eq "input" && [get_property $pin is_register_clock]} {
      set reference_pin $pin
    }
  }
}
if {$reference_pin ne ""} {
  set delay_clock [list -clock clk_i -reference_pin $reference_pin]
} else {
  set delay_clock [list -clock clk_i]
}

# Data ports
if {$reset_is_async} {
  set clock_and_reset [get_ports -quiet {clk_i rst_ni}]
} else {
  set clock_and_reset [get_ports -quiet {clk_i}]
}
set data_inputs [delete_from_list [all_inputs] $clock_and_reset]
set data_outputs [all_outputs]

set_input_delay {*}$delay_clock -max $input_delay_max $data_inputs
set_input_delay {*}$delay_clock -min $input_delay_min $data_inputs
set_output_delay {*}$delay_clock -max $output_delay_max $data_outputs
set_output_delay {*}$delay_clock -min $output_delay_min $data_outputs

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
