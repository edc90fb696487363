`verilator_config
// Waivers of the netlist checks (make gls) for Verilator, each with its reason. Used only by
// the Verilator build of dv/gls/gls.sh, beside lint/verilator.vlt and
// lint/verilator_assert.vlt.

// The ASAP7 cell models carry specify blocks (path delays and timing checks); the netlist
// simulation is zero-delay and functional, so Verilator ignoring them is what is wanted.
lint_off -rule SPECIFYIGN -file "*/asap7sc7p5t_*"
