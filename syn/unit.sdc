# Timing constraints of one unit of Jerez-ICE synthesized alone on ASAP7 (make synth-unit).
# Units are those of the ASAP7 Liberty views: ps and fF. The unit has one clock, clk_i, and
# an active-low asynchronous reset rst_ni. Specification: "Synthesis and timing",
# "Constraints".

# Core clock, 500 MHz at the slow corner (the specification's target).
set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk_i]

# Ports: a unit's neighbours inside jice_top are taken to use 30% of the cycle on each side
# of every port (their own logic from or to a register), leaving 70% to the unit. A path
# that fails only because of this budget is a port path, reported as such.
set io_pct 0.30
set_input_delay [expr {$clk_period * $io_pct}] -clock clk [all_inputs -no_clocks]
set_output_delay [expr {$clk_period * $io_pct}] -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.9 [all_outputs]

# Reset input: inside jice_top it comes from the core domain's jice_rst_sync, whose release
# is timed at the top level; alone, the unit's reset port is asserted asynchronously and has
# no clock relation to time.
if {[llength [get_ports -quiet rst_ni]] != 0} {
  set_false_path -from [get_ports rst_ni]
}
