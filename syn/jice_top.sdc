# Timing constraints of jice_top on ASAP7 (functional mode), also used for jice_regs alone
# (the APB side and the clock crossing, with the same port and register names). Units are
# those of the ASAP7 Liberty views: ps and fF. Every exception below states its reason.
# Specification: "Synthesis and timing", "Constraints".

# ------------------------------------------------------------------------------------------
# Clocks
# ------------------------------------------------------------------------------------------
# Core clock, 500 MHz at the slow corner (the specification's target).
set clk_period 2000
# APB clock, 100 MHz.
set pclk_period 10000

create_clock -name clk -period $clk_period [get_ports clk_i]
create_clock -name pclk -period $pclk_period [get_ports pclk_i]

# The two clocks are asynchronous. They are deliberately not declared with
# set_clock_groups -asynchronous: OpenSTA (the flow's timer) gives a clock group precedence
# over set_max_delay, which would leave the CDC buses below untimed, and it has no
# set_max_delay -datapath_only. Instead every intended crossing carries a maximum delay
# below (set_max_delay -ignore_clock_latency, the SDC form of a data-path-only limit); any
# other path between the clocks stays timed at the closest edges and shows up as a failing
# path, which is what an unintended crossing should do.

# ------------------------------------------------------------------------------------------
# Ports. -max: 30% of the port's clock period is taken by logic outside jice_top on every
# input and every output, so 70% is left to the engine's own port logic. -min (hold at the
# ports): the SoC side is taken to be built of the same ASAP7 cells, with a register of the
# port's clock behind every port and its clock edge at the engine's clock pin (no skew
# between the SoC's clock and clk_i or pclk_i). An input then changes no earlier than the
# fastest clock-to-Q of the platform's rising-edge flops at the fast corner, 32 ps
# (DFFHQNx1_ASAP7_75t_R, QN falling, at the smallest slew and load of its Liberty table;
# 32.2 ps); an output must hold until the largest hold requirement of a capturing cell at the
# fast corner has passed, the RAM macros' flat 50 ps (flops at most 34.6 ps,
# DFFASRHQNx1_ASAP7_75t_R): a minimum output delay of -50 ps. jice_regs alone sees the same
# figures at its core-side ports, whose neighbours are the core units. The clock edge of the
# register on the other side is taken to be that of one register of the design on the same
# clock (-reference_pin; the first flop by name): its propagated latency once the clock tree
# is built, at each corner, and 0 with ideal clocks (a balanced clock tree across the
# boundary; the skew between the two sides is not modelled).
# ------------------------------------------------------------------------------------------
proc jice_ref_pin {clock} {
  set names {}
  foreach cell [all_registers -clock $clock -cells -edge_triggered] {
    if {[string match DFF* [get_property $cell ref_name]]} {
      lappend names [get_full_name $cell]
    }
  }
  if {[llength $names] == 0} {
    error "jice_top.sdc: no flop of clock $clock to take the port delays from"
  }
  return [get_pins "[lindex [lsort $names] 0]/CLK"]
}
set io_pct 0.30
set in_min 32
set out_min -50
# APB4 ports belong to pclk, every other port to clk.
set apb_ports {presetn_i psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i prdata_o
  pready_o pslverr_o}
proc jice_is_apb {port apb_ports} {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} base
  return [expr {[lsearch -exact $apb_ports $base] >= 0}]
}
set core_in_ports {}
set apb_in_ports {}
foreach port [all_inputs -no_clocks] {
  if {[jice_is_apb $port $apb_ports]} {
    lappend apb_in_ports $port
  } else {
    lappend core_in_ports $port
  }
}
set core_out_ports {}
set apb_out_ports {}
foreach port [all_outputs] {
  if {[jice_is_apb $port $apb_ports]} {
    lappend apb_out_ports $port
  } else {
    lappend core_out_ports $port
  }
}

foreach {clock period in_ports out_ports} [list clk $clk_period $core_in_ports $core_out_ports \
  pclk $pclk_period $apb_in_ports $apb_out_ports] {
  set ref [jice_ref_pin $clock]
  set io_max [expr {$period * $io_pct}]
  set_input_delay -max $io_max -clock $clock -reference_pin $ref $in_ports
  set_input_delay -min $in_min -clock $clock -reference_pin $ref $in_ports
  set_output_delay -max $io_max -clock $clock -reference_pin $ref $out_ports
  set_output_delay -min $out_min -clock $clock -reference_pin $ref $out_ports
}

# Port electrical environment: inputs driven by a BUFx2 cell, outputs loaded with about four
# cell inputs (the platform's synthesis load), so port slews are realistic.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.9 [all_outputs]

# ------------------------------------------------------------------------------------------
# Exceptions
# ------------------------------------------------------------------------------------------
# A pattern that matches no cell would silently constrain nothing: stop instead.
proc jice_cells {pattern} {
  set cells [get_cells -hierarchical $pattern]
  if {[llength $cells] == 0} {
    error "jice_top.sdc: no cell matches $pattern"
  }
  return $cells
}

# Functional mode: test_en_i (scan) is held low. It passes the reset inputs around the reset
# synchronizers (the RTL has no clock gate); scan timing is not part of this flow.
set_case_analysis 0 [get_ports test_en_i]

# Reset inputs. presetn_i is the raw APB reset in jice_top and in jice_regs alone (released
# through jice_regs' own jice_rst_sync); rst_ni is the raw core reset in jice_top (released
# through u_rst_sync). A raw reset is asserted asynchronously (no timing needed) and released
# through the two flops of jice_rst_sync, which resolve the asynchronous release: no path
# from it is timed. The synchronized resets that leave jice_rst_sync are not excepted; their
# recovery and removal checks run in the layout sign-off (syn/pnr_sta.tcl): the APB reset's
# in the layout of jice_regs, the core reset's in the layout of each unit, whose rst_ni input
# stands for it (syn/unit.sdc). make synth does not run those checks (syn/sta.tcl: the reset
# nets are not buffered before placement). In jice_regs alone, rst_ni is that synchronized
# core reset, from the last flop of jice_top's u_rst_sync (DFFASRHQNx1_ASAP7_75t_R): it is
# timed as an input, like a unit's rst_ni, with the 30% budget as -max and that flop's
# fastest clock-to-Q at the fast corner, 36 ps (36.5 ps, QN falling), as -min.
set_false_path -from [get_ports presetn_i]
if {[current_design] eq "jice_regs"} {
  set_input_delay -min 36 -clock clk -reference_pin [jice_ref_pin clk] [get_ports rst_ni]
} else {
  set_false_path -from [get_ports rst_ni]
}

# APB handshake CDC (jice_hs_cdc, request side in pclk, serving side in clk). The held buses
# are sampled by the other domain only after its synchronized control level has risen, at
# least SYNC_STAGES destination cycles after the bus was loaded, and they do not change until
# that level falls again. A maximum delay of one destination period, without clock latency,
# keeps each bus well inside that window whatever the phase of the two clocks; it is a limit,
# not a false path. The control levels into the first flop of their two-flop synchronizer
# (jice_sync) get the same limit, so that a level never arrives later than the bus it
# announces. Each constraint starts at the source registers, named as in jice_hs_cdc
# (Specification: "Common cells"; the synthesized netlist keeps these names), and ends at any
# register of the other clock: the destination registers are renamed by synthesis after the
# outputs they drive, and nothing else of the other domain reads these registers.
# Request word, its phase bit and the request level: pclk to clk. The phase bit is loaded
# with the request word and held with it; the destination samples it with the word.
set_max_delay $clk_period -ignore_clock_latency -from [jice_cells *src_req_data_q*] \
  -to [get_clocks clk]
set_max_delay $clk_period -ignore_clock_latency -from [jice_cells *src_phase_q*] \
  -to [get_clocks clk]
set_max_delay $clk_period -ignore_clock_latency -from [jice_cells *src_req_q*] \
  -to [get_clocks clk]
# Response word, its phase bit and the acknowledge level: clk to pclk. The phase bit is
# loaded with the response word and held with it; the source compares it with its own phase
# only on the synchronized rise of the acknowledge level, into the response word's enable.
set_max_delay $pclk_period -ignore_clock_latency -from [jice_cells *dst_rsp_data_q*] \
  -to [get_clocks pclk]
set_max_delay $pclk_period -ignore_clock_latency -from [jice_cells *dst_rsp_phase_q*] \
  -to [get_clocks pclk]
set_max_delay $pclk_period -ignore_clock_latency -from [jice_cells *dst_ack_q*] \
  -to [get_clocks pclk]

# Hold between the asynchronous clocks has no defined edge relation; the handshake keeps
# each bus stable for several destination cycles around its sampling edge.
set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
