# pnr_sta.tcl: sign-off checks of a routed Jerez-ICE layout, run by syn/pnr.sh in OpenROAD.
# Environment: JICE_ODB (6_final.odb), JICE_SDC (6_final.sdc), JICE_SPEF (6_final.spef),
# JICE_WC_LIBS, JICE_BC_LIBS, JICE_OUT.
# Reads the final database with the Liberty views of both corners and the extracted
# parasitics, propagates the routed clock tree, and reports setup and hold at the slow (WC)
# and the fast (BC) corner (with the worst hold path from an input port and to an output
# port on its own), the recovery and removal checks of the asynchronous resets at both
# corners, the constraint coverage, the routing state and the cell count and area. Writes
# JICE_OUT/signoff.rpt (sections "=== name", closed by "=== end") and JICE_OUT/summary.txt
# (one "key value" a line, "complete 1" last).

set out $::env(JICE_OUT)
# The flow's steps run OpenROAD with its default for recovery and removal checks (the flow
# sets none), so their timing repair sees the reset release only if that default is on: the
# value is recorded before it is set here.
set rr_default $sta_recovery_removal_checks_enabled
set sta_recovery_removal_checks_enabled 1
define_corners WC BC
foreach lib $::env(JICE_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(JICE_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $::env(JICE_ODB)
read_sdc $::env(JICE_SDC)
read_spef $::env(JICE_SPEF)
set_propagated_clock [all_clocks]

set rpt [open $out/signoff.rpt w]
set sum [open $out/summary.txt w]
puts $sum "recovery_removal_default $rr_default"
proc section {name} {
  global rpt
  puts $rpt "\n=== $name"
}
proc capture {cmd} {
  sta::redirect_string_begin
  set rc [catch {uplevel #0 $cmd} err]
  set text [sta::redirect_string_end]
  if {$rc} {
    error $err
  }
  return $text
}

# Routing: every net with a connection has its wires.
section "routing"
set routed [expr {[design_is_routed] ? 1 : 0}]
puts $rpt "design_is_routed $routed"
puts $sum "routed $routed"

# Constraint coverage: every port delayed, every register clocked, no loop.
section "check_setup"
set text [capture {check_setup -verbose}]
puts $rpt $text
foreach {key pattern} {
  no_input_delay {input ports? missing set_input_delay}
  no_output_delay {output ports? missing set_output_delay}
  unclocked {register/latch pins? with no clock}
  loops {combinational loops?}
  multiple_clock {register/latch pins? with multiple clocks}
} {
  set n 0
  if {[regexp -- "There (?:is|are) (\[0-9\]+) $pattern" $text -> count]} {
    set n $count
  }
  puts $sum "$key $n"
}

# Setup and hold at both corners, with the routed clock tree and the extracted wires.
foreach corner {WC BC} {
  section "setup and hold $corner"
  set wns [worst_slack -max -corner $corner]
  set tns [total_negative_slack -max -corner $corner]
  set hws [worst_slack -min -corner $corner]
  set hns [total_negative_slack -min -corner $corner]
  puts $rpt "setup: worst slack $wns ps, total negative slack $tns ps"
  puts $rpt "hold:  worst slack $hws ps, total negative slack $hns ps"
  set c [string tolower $corner]
  puts $sum [format "setup_wns_%s %.1f" $c $wns]
  puts $sum [format "setup_tns_%s %.1f" $c $tns]
  puts $sum [format "hold_wns_%s %.1f" $c $hws]
  puts $sum [format "hold_tns_%s %.1f" $c $hns]
  puts $rpt [capture "report_checks -path_delay max -corner $corner -group_path_count 3\
    -endpoint_path_count 1 -fields {fanout slew cap} -digits 1"]
  puts $rpt [capture "report_checks -path_delay min -corner $corner -group_path_count 3\
    -endpoint_path_count 1 -digits 1"]

  # Hold at the ports: the worst path from an input port and to an output port, against the
  # minimum delays of the SDC (the neighbours' fastest change and their hold requirement), in
  # the clocks' path groups (the reset input's removal check is reported below).
  section "hold $corner at the ports"
  set groups [lmap clock [all_clocks] {get_name $clock}]
  foreach {key dir ports} [list hold_in -from [all_inputs -no_clocks] hold_out \
    -to [all_outputs]] {
    set pe [find_timing_paths -path_delay min -corner $corner $dir $ports -sort_by_slack \
      -path_group $groups -group_path_count 1 -endpoint_path_count 1]
    foreach p [lrange $pe 0 0] {
      set sp [get_full_name [get_property $p startpoint]]
      set ep [get_full_name [get_property $p endpoint]]
      puts $rpt [format "%s: slack %.1f ps, %s -> %s" $key [get_property $p slack] $sp $ep]
      puts $sum [format "${key}_wns_%s %.1f" $c [get_property $p slack]]
      puts $sum "${key}_path_$c $sp -> $ep"
      puts $rpt [capture {report_checks -path_delay min -corner $corner $dir $ports \
        -path_group $groups -group_path_count 1 -endpoint_path_count 1 -digits 1}]
    }
  }

  # Reset release: recovery (max) and removal (min) checks of the asynchronous reset pins,
  # OpenSTA's path group "asynchronous", with the routed reset tree.
  section "recovery and removal $corner"
  foreach {key mm} {recovery max removal min} {
    set pe [find_timing_paths -path_delay $mm -corner $corner -path_group asynchronous \
      -group_path_count 1 -endpoint_path_count 1]
    foreach p [lrange $pe 0 0] {
      set sp [get_full_name [get_property $p startpoint]]
      set ep [get_full_name [get_property $p endpoint]]
      puts $rpt [format "%s: slack %.1f ps, %s -> %s" $key [get_property $p slack] $sp $ep]
      puts $sum [format "${key}_wns_%s %.1f" $c [get_property $p slack]]
      puts $sum "${key}_path_$c $sp -> $ep"
      puts $rpt [capture {report_checks -path_delay $mm -corner $corner \
        -path_group asynchronous -group_path_count 1 -endpoint_path_count 1 -digits 1}]
    }
  }
}

# Clock tree: skew of the routed tree at the slow corner.
section "clock skew"
puts $rpt [capture {report_clock_skew}]

# Liberty limits after the flow's repair.
section "Liberty limit violations (WC), first 20 each"
puts $rpt [capture {report_check_types -corner WC -max_slew -max_capacitance -violators \
  -max_count 20}]

# Cells: standard cells that carry logic (not tap, filler or decap cells), macros, area.
section "cells and area"
set logic 0
set macros 0
set physical 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[regexp {^(TAPCELL|FILLER|DECAP)} [$master getName]]} {
    incr physical
  } else {
    incr logic
  }
}
set area [capture {report_design_area}]
puts $rpt "logic cells $logic, macros $macros, tap/filler/decap cells $physical"
puts $rpt $area
puts $sum "cells $logic"
puts $sum "macros $macros"
if {[regexp {Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization} $area -> a u]} {
  puts $sum "area $a"
  puts $sum "utilization $u"
}

section "end"
close $rpt
puts $sum "complete 1"
close $sum
