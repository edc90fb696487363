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
# Ports: 30% of the port's clock period is taken by logic outside jice_top on every input
# and every output, so 70% is left to the engine's own port logic.
# ------------------------------------------------------------------------------------------
set io_pct 0.30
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

set_input_delay [expr {$clk_period * $io_pct}] -clock clk $core_in_ports
set_output_delay [expr {$clk_period * $io_pct}] -clock clk $core_out_ports
set_input_delay [expr {$pclk_period * $io_pct}] -clock pclk $apb_in_ports
set_output_delay [expr {$pclk_period * $io_pct}] -clock pclk $apb_out_ports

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

# Reset inputs: asserted asynchronously (no timing needed) and released through jice_rst_sync
# in each domain, whose two flops resolve the asynchronous release. The synchronized resets
# that leave jice_rst_sync are timed normally (recovery and removal).
set_false_path -from [get_ports {rst_ni presetn_i}]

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
