# sta_util.tcl: procedures shared by syn/sta.tcl (synthesized netlist, OpenSTA) and
# syn/pnr_sta.tcl (routed layout, the flow's OpenROAD), which source it. Reports go to the
# channel in the global rpt.

# Corners WC (slow) and BC (fast), each with the Liberty files of JICE_WC_LIBS or
# JICE_BC_LIBS. The cells read first, those of WC, are the ones the design links to.
proc read_corner_libs {} {
  define_corners WC BC
  foreach lib $::env(JICE_WC_LIBS) {
    read_liberty -corner WC $lib
  }
  foreach lib $::env(JICE_BC_LIBS) {
    read_liberty -corner BC $lib
  }
}

# A report section, "=== name".
proc section {name} {
  global rpt
  puts $rpt "\n=== $name"
}

# Output of a report command as a string.
proc capture {cmd} {
  sta::redirect_string_begin
  set rc [catch {uplevel #0 $cmd} err]
  set text [sta::redirect_string_end]
  if {$rc} {
    error $err
  }
  return $text
}

# Findings of check_setup -verbose, as a dictionary of counts by kind. OpenSTA prints nothing
# for a kind it does not find and "Warning: There is 1 ..." or "There are N ..." for one it
# finds. A "There is" or "There are" line of a kind not listed here stops the script, so a
# finding worded otherwise by another OpenSTA release cannot be counted as none.
proc check_setup_counts {text} {
  set kinds {
    no_input_delay {input ports? missing set_input_delay}
    no_output_delay {output ports? missing set_output_delay}
    unclocked {unclocked register/latch pins?}
    multiple_clock {register/latch pins? with multiple clocks}
    unconstrained {unconstrained endpoints?}
    loops {combinational loops? in the design}
    generated_clock {generated clocks? not connected to a clock source}
  }
  set counts [dict create]
  foreach {key pattern} $kinds {
    dict set counts $key 0
  }
  foreach line [split $text "\n"] {
    if {![regexp {There (?:is|are) ([0-9]+) (.*)\.$} $line -> n what]} {
      continue
    }
    set kind ""
    foreach {key pattern} $kinds {
      if {[regexp "^(?:$pattern)\$" $what]} {
        set kind $key
      }
    }
    if {$kind eq ""} {
      error "check_setup: finding not understood: $line"
    }
    dict set counts $kind $n
  }
  return $counts
}

# A slack figure in ps, one decimal. OpenSTA gives 1e30 or more (INF) when no path of the
# kind asked for is timed; that is no figure and stops the script.
proc slack_figure {what value} {
  if {![string is double -strict $value] || abs($value) >= 1e29} {
    error "$what: no timed path (OpenSTA gives $value)"
  }
  return [format "%.1f" $value]
}
