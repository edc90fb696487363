# sta.tcl: OpenSTA report of a synthesized Jerez-ICE netlist, run by syn/synth.sh.
# Environment: JICE_TOP, JICE_NETLIST, JICE_SDC, JICE_WC_LIBS, JICE_BC_LIBS, JICE_OUT.
# Setup at the slow corner (WC), hold at the fast corner (BC), both with ideal clocks and no
# wire parasitics (the netlist is not placed); the hold of the worst path from an input port
# and to an output port is reported on its own. The reset nets are not buffered before
# placement (one net from the reset port or synchronizer to every flop, its slew far past the
# Liberty limit), so recovery and removal checks are left to the layout's sign-off
# (syn/pnr_sta.tcl).
# Writes JICE_OUT/timing.rpt (sections "=== name", closed by "=== end") and
# JICE_OUT/summary.txt (one "key value" a line, "complete 1" last).

suppress_msg 1212
set out $::env(JICE_OUT)
set npaths 20
# read_corner_libs, section, capture, check_setup_counts, slack_figure
source [file join [file dirname [file normalize [info script]]] sta_util.tcl]

read_corner_libs
read_verilog $::env(JICE_NETLIST)
link_design $::env(JICE_TOP)
read_sdc $::env(JICE_SDC)
set sta_recovery_removal_checks_enabled 0

set rpt [open $out/timing.rpt w]
set sum [open $out/summary.txt w]
# A pin name without the pin, and a register without the cell suffix of the synthesis.
proc point_name {pin} {
  set name [get_full_name $pin]
  if {[regsub {\$_[A-Z0-9_]+_/[A-Z0-9]+$} $name {} reg]} {
    return $reg
  }
  return $name
}

# Constraint coverage: every port delayed, every register clocked, no loop.
section "check_setup"
set text [capture {check_setup -verbose}]
puts $rpt $text
dict for {key n} [check_setup_counts $text] {
  puts $sum "$key $n"
}

# Setup at the slow corner.
section "setup WC: summary"
set wns [worst_slack -max -corner WC]
set tns [total_negative_slack -max -corner WC]
set viol [llength [find_timing_paths -path_delay max -scenes WC -slack_max -0.0001 \
  -group_path_count 100000 -endpoint_path_count 1]]
puts $rpt "worst slack $wns ps, total negative slack $tns ps, $viol failing endpoints"
puts $sum "wns [slack_figure {setup WC} $wns]"
puts $sum [format "tns %.1f" $tns]
puts $sum "setup_viol $viol"

# One line per path: slack, logic levels (cells between the start and end points, buffers
# and inverters included), of which buffers, kind (r: register or macro, in: input port,
# out: output port, at each end), start and end.
proc path_line {pe} {
  set sp [get_full_name [get_property $pe startpoint]]
  set ep [get_full_name [get_property $pe endpoint]]
  set insts {}
  foreach pt [get_property $pe points] {
    set name [get_full_name [get_property $pt pin]]
    set slash [string last / $name]
    if {$slash > 0} {
      set inst [string range $name 0 [expr {$slash - 1}]]
      if {[lsearch -exact $insts $inst] < 0} {
        lappend insts $inst
      }
    }
  }
  # The start and end points' own cells (flops, macros) are not logic levels.
  set kind in
  if {[string first / $sp] > 0} {
    set insts [lrange $insts 1 end]
    set kind r
  }
  if {[string first / $ep] > 0} {
    set insts [lrange $insts 0 end-1]
    append kind -r
  } else {
    append kind -out
  }
  set bufs 0
  foreach inst $insts {
    if {[string match BUF* [get_property [get_cells $inst] ref_name]]} {
      incr bufs
    }
  }
  return [format "%9.1f %3d %3d %-6s %s -> %s" [get_property $pe slack] [llength $insts] \
    $bufs $kind [point_name [get_property $pe startpoint]] \
    [point_name [get_property $pe endpoint]]]
}

section "setup WC: worst $npaths paths, one per endpoint\
  (slack, levels, buffers, kind, start -> end)"
set ends [find_timing_paths -path_delay max -scenes WC -sort_by_slack \
  -group_path_count $npaths -endpoint_path_count 1]
foreach pe [lrange $ends 0 [expr {$npaths - 1}]] {
  set line [path_line $pe]
  puts $rpt $line
  puts $sum "path $line"
}

# The same between registers and macros only (the design's own pipeline stages).
set seq [concat [all_registers] [get_cells -hierarchical -quiet -filter "ref_name =~ fake*"]]
section "setup WC: worst $npaths register-to-register paths, one per endpoint"
set ends [find_timing_paths -path_delay max -scenes WC -sort_by_slack -from $seq -to $seq \
  -group_path_count $npaths -endpoint_path_count 1]
foreach pe [lrange $ends 0 [expr {$npaths - 1}]] {
  set line [path_line $pe]
  puts $rpt $line
  puts $sum "rpath $line"
}

# Per unit of jice_top: the worst path ending in a register or macro of each top-level
# instance (u_*), so that every unit's worst path is seen, not only the design's worst 20.
set units {}
set top_regs {}
if {$::env(JICE_TOP) eq "jice_top"} {
  set top_regs $seq
}
foreach reg $top_regs {
  set name [get_full_name $reg]
  if {[regexp {^(u_[A-Za-z0-9_]+)\.} $name -> unit] && [lsearch -exact $units $unit] < 0} {
    lappend units $unit
  }
}
if {[llength $units] != 0} {
  section "setup WC: worst path into each unit"
  foreach unit [lsort $units] {
    set pe [find_timing_paths -path_delay max -scenes WC -sort_by_slack \
      -to [get_cells "$unit.*"] -group_path_count 1 -endpoint_path_count 1]
    foreach p [lrange $pe 0 0] {
      set line [format "%-14s %s" $unit [path_line $p]]
      puts $rpt $line
      puts $sum "upath $line"
    }
  }
}

section "setup WC: worst 5 paths in full"
puts $rpt [capture {report_checks -path_delay max -scenes WC -sort_by_slack \
  -group_path_count 5 -endpoint_path_count 1 -fields {fanout slew cap} -digits 1}]
section "setup WC: worst 5 register-to-register paths in full"
puts $rpt [capture {report_checks -path_delay max -scenes WC -sort_by_slack -from $seq \
  -to $seq -group_path_count 5 -endpoint_path_count 1 -fields {fanout slew cap} -digits 1}]

# Paths between the two clocks: only the CDC limits of the SDC (path group "path delay")
# may appear; a crossing timed in a clock's own group is an unintended one.
set unintended 0
if {[llength [get_clocks -quiet pclk]] != 0} {
  section "clock crossings (setup WC)"
  foreach {from to} {clk pclk pclk clk} {
    puts $rpt "-- from $from to $to"
    puts $rpt [capture "report_checks -path_delay max -scenes WC -from \[get_clocks $from\]\
      -to \[get_clocks $to\] -group_path_count 5 -format end"]
    set other [find_timing_paths -path_delay max -scenes WC -from [get_clocks $from] \
      -to [get_clocks $to] -path_group $to -group_path_count 100000 -endpoint_path_count 1]
    incr unintended [llength $other]
  }
  puts $rpt "crossings outside the CDC limits: $unintended"
}
puts $sum "cdc_unintended $unintended"

# Hold at the fast corner, before clock tree synthesis (ideal clocks: no skew).
section "hold BC (ideal clocks)"
set hold_wns [worst_slack -min -corner BC]
puts $rpt "worst hold slack $hold_wns ps"
puts $rpt [capture {report_checks -path_delay min -scenes BC -group_path_count 5 -format end}]
puts $sum "hold_wns [slack_figure {hold BC} $hold_wns]"

# Hold at the ports: the worst path from an input port and the worst path to an output port
# (the minimum delays of the SDC against the paths inside the netlist).
section "hold BC (ideal clocks): worst path from an input port, worst path to an output port"
foreach {key dir ports} [list hold_in -from [all_inputs -no_clocks] hold_out -to [all_outputs]] {
  set pe [find_timing_paths -path_delay min -scenes BC $dir $ports -group_path_count 1 \
    -endpoint_path_count 1]
  foreach p [lrange $pe 0 0] {
    set line [path_line $p]
    puts $rpt $line
    puts $sum [format "${key}_wns %.1f" [get_property $p slack]]
    puts $sum "$key $line"
  }
}

# Liberty limits: nets the netlist does not buffer yet (fanout, slew, capacitance).
section "Liberty limit violations (WC), first 20 each"
puts $rpt [capture {report_check_types -scenes WC -max_slew -max_capacitance -violators \
  -max_count 20}]

section "end"
close $rpt
puts $sum "complete 1"
close $sum
