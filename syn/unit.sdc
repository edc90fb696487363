# Timing constraints of one unit of Jerez-ICE synthesized or laid out alone on ASAP7 (make
# synth-unit, make pnr). Units are those of the ASAP7 Liberty views: ps and fF. The unit has
# one clock, clk_i, and an active-low asynchronous reset rst_ni. Specification: "Synthesis
# and timing", "Constraints".

# Core clock, 500 MHz at the slow corner (the specification's target).
set clk_period 2000
create_clock -name clk -period $clk_period [get_ports clk_i]

# Ports. Inside jice_top every input of a unit is driven, directly or through logic, by a
# register of a neighbouring unit (or of the SoC, through a jice_top port), and every output
# is captured by one, all on clk.
# -max: the neighbours are taken to use 30% of the cycle on each side of every port (their
# own logic from or to a register), leaving 70% to the unit. A path that fails only because
# of this budget is a port path, reported as such. No run checks that a unit's own port logic
# keeps to the 30% its neighbour is given: a path through two units is timed whole only in
# the synthesis of jice_top, without wires.
# -min (hold at the ports, checked at both corners after layout): an input changes no earlier
# than the fastest clock-to-Q of the platform's rising-edge flops at the fast corner (BC),
# 32 ps (DFFHQNx1_ASAP7_75t_R, QN falling, at the smallest slew and load of its Liberty
# table; 32.2 ps), as if the neighbour's register drove the port with no logic between. An
# output must not change before the largest hold requirement of a capturing cell at the fast
# corner has passed: the RAM macros' flat 50 ps (the flops need at most 34.6 ps,
# DFFASRHQNx1_ASAP7_75t_R), as if the neighbour's register or macro sat right behind the
# port, hence a minimum output delay of -50 ps.
# Clock edge of the neighbours: jice_top's clock tree is taken to be balanced, so that a
# neighbour's register sees the clock when this unit's registers do. Every port delay is
# given relative to the clock pin of one register of the unit (-reference_pin; the first
# flop by name), whose propagated clock latency after the clock tree is built, at each
# corner, is then the neighbour's too; before the tree is built the clock is ideal and the
# latency 0. Skew between that register and the unit's others is timed; the skew of
# jice_top's own tree between units is not (jice_top is not laid out). The choice of that
# register is not neutral: a reference later by L than a port's own register adds L to the
# hold slack of an input path and takes L from that of an output path (and the same for
# the removal of rst_ni).
proc jice_ref_pin {clock} {
  set names {}
  foreach cell [all_registers -clock $clock -cells -edge_triggered] {
    if {[string match DFF* [get_property $cell ref_name]]} {
      lappend names [get_full_name $cell]
    }
  }
  if {[llength $names] == 0} {
    error "no flop of clock $clock to take the port delays from"
  }
  return [get_pins "[lindex [lsort $names] 0]/CLK"]
}
set io_pct 0.30
set in_min 32
set out_min -50
set ref [jice_ref_pin clk]
set in_ports [all_inputs -no_clocks]
set io_max [expr {$clk_period * $io_pct}]
set_input_delay -max $io_max -clock clk -reference_pin $ref $in_ports
set_input_delay -min $in_min -clock clk -reference_pin $ref $in_ports
set_output_delay -max $io_max -clock clk -reference_pin $ref [all_outputs]
set_output_delay -min $out_min -clock clk -reference_pin $ref [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
set_load 3.9 [all_outputs]

# Reset input: inside jice_top rst_ni is the core reset from the last flop of jice_rst_sync
# (DFFASRHQNx1_ASAP7_75t_R), asserted asynchronously and released on a clk edge. Its release
# is timed like any input, so the recovery and removal checks of the unit's own reset tree
# are real: -max the 30% budget (that flop's clock-to-Q and the reset distribution in
# jice_top), -min that flop's fastest clock-to-Q at the fast corner, 36 ps (36.5 ps, QN
# falling). The assertion is asynchronous and needs no timing.
if {[llength [get_ports -quiet rst_ni]] != 0} {
  set_input_delay -min 36 -clock clk -reference_pin $ref [get_ports rst_ni]
}
