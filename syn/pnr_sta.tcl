# pnr_sta.tcl: sign-off checks of a routed Jerez-ICE layout, run by syn/pnr.sh in OpenROAD.
# Environment: JICE_ODB (6_final.odb), JICE_SDC (6_final.sdc), JICE_SPEF (6_final.spef),
# JICE_WC_LIBS, JICE_BC_LIBS, JICE_OUT.
# Reads the final database with the Liberty views of both corners and the extracted
# parasitics, propagates the routed clock tree, and reports setup and hold at the slow (WC)
# and the fast (BC) corner (with the worst hold path from an input port and to an output
# port on its own), the recovery and removal checks of the asynchronous resets at both
# corners, the constraint coverage, the parasitic annotation, the routing state and the cell
# count and area. A figure that cannot be read or a slack with no timed path stops it. Writes
# JICE_OUT/signoff.rpt (sections "=== name", closed by "=== end") and JICE_OUT/summary.txt
# (one "key value" a line, "complete 1" last).

set out $::env(JICE_OUT)
# read_corner_libs, section, capture, check_setup_counts, slack_figure
source [file join [file dirname [file normalize [info script]]] sta_util.tcl]
# The flow's steps run OpenROAD with its default for recovery and removal checks (the flow
# sets none), so their timing repair sees the reset release only if that default is on: the
# value is recorded before it is set here.
set rr_default $sta_recovery_removal_checks_enabled
set sta_recovery_removal_checks_enabled 1
read_corner_libs
read_db $::env(JICE_ODB)
read_sdc $::env(JICE_SDC)
read_spef $::env(JICE_SPEF)
set_propagated_clock [all_clocks]

set rpt [open $out/signoff.rpt w]
set sum [open $out/summary.txt w]
puts $sum "recovery_removal_default $rr_default"
# Routing: every net with a connection has its wires.
section "routing"
set routed [expr {[design_is_routed] ? 1 : 0}]
puts $rpt "design_is_routed $routed"
puts $sum "routed $routed"

# Extracted parasitics: every driver of a net with a load has its wires from the SPEF, so that
# no path is timed without its wire delay. OpenSTA lists each driver without parasitics; a
# driver whose net has no load (an unused output, a supply port) needs none and is not counted.
section "parasitic annotation"
set text [capture {report_parasitic_annotation -report_unannotated}]
puts $rpt $text
set pattern {Found ([0-9]+) unannotated drivers?\.\n(.*)Found ([0-9]+) partially unannotated}
if {![regexp $pattern $text -> n_unannotated listed n_partial]} {
  error "report_parasitic_annotation not understood"
}
set names [lsearch -all -inline -not -regexp [split $listed "\n"] {^\s*$}]
if {[llength $names] != $n_unannotated} {
  error "report_parasitic_annotation lists [llength $names] drivers, not $n_unannotated"
}
# Whether the net of an unannotated driver (a pin of a cell or an input port) has a load; a
# supply net is not timed.
proc driver_has_load {name} {
  set pin [get_pins -quiet $name]
  if {[llength $pin] == 1} {
    set net [get_nets -quiet -of_objects $pin]
    return [expr {[llength $net] != 0
      && ([llength [get_pins -quiet -of_objects $net -filter "direction == input"]] != 0
        || [llength [get_ports -quiet -of_objects $net -filter "direction == output"]] != 0)}]
  }
  set bterm [[ord::get_db_block] findBTerm $name]
  if {$bterm eq "NULL"} {
    error "unannotated driver $name: no such pin or port"
  }
  set net [$bterm getNet]
  return [expr {$net ne "NULL" && [lsearch {POWER GROUND} [$net getSigType]] < 0
    && [$net getITermCount] != 0}]
}
set loaded 0
foreach name $names {
  set name [string trim $name]
  if {[driver_has_load $name]} {
    puts $rpt "unannotated driver with a load: $name"
    incr loaded
  }
}
puts $sum "unannotated_loaded $loaded"
puts $sum "partially_unannotated $n_partial"

# Constraint coverage: every port delayed, every register clocked, no loop.
section "check_setup"
set text [capture {check_setup -verbose}]
puts $rpt $text
dict for {key n} [check_setup_counts $text] {
  puts $sum "$key $n"
}

# The first of the paths found, the worst: its slack, start and end into the report, and as
# KEY_wns_CORNER and KEY_path_CORNER into the summary. Returns whether there was one; with
# none, the summary has no figure and syn/pnr.sh fails on its absence.
proc worst_path {key corner paths} {
  global rpt sum
  set c [string tolower $corner]
  foreach p [lrange $paths 0 0] {
    set sp [get_full_name [get_property $p startpoint]]
    set ep [get_full_name [get_property $p endpoint]]
    puts $rpt [format "%s: slack %.1f ps, %s -> %s" $key [get_property $p slack] $sp $ep]
    puts $sum "${key}_wns_$c [slack_figure "$key $corner" [get_property $p slack]]"
    puts $sum "${key}_path_$c $sp -> $ep"
  }
  return [llength $paths]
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
  puts $sum "setup_wns_$c [slack_figure "setup $corner" $wns]"
  puts $sum [format "setup_tns_%s %.1f" $c $tns]
  puts $sum "hold_wns_$c [slack_figure "hold $corner" $hws]"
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
    if {[worst_path $key $corner $pe]} {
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
    if {[worst_path $key $corner $pe]} {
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
if {![regexp {Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization} $area -> a u]} {
  error "report_design_area not understood: $area"
}
puts $sum "area $a"
puts $sum "utilization $u"

section "end"
close $rpt
puts $sum "complete 1"
close $sum
