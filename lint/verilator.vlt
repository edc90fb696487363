`verilator_config
// Waivers of Jerez-ICE for Verilator, each with its reason. Used by make lint (both runs) and
// by the test builds. Waivers that apply only with assertions compiled in are in
// lint/verilator_assert.vlt.

// The shared packages define every width and field of the specification; a unit uses only
// the constants it needs, so some are unused in any one elaboration.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// An output port left open on purpose is connected as .port(); inputs are never left open
// (an open input is driven by x and fails make elab).
lint_off -rule PINCONNECTEMPTY

// tb_common_misc places reset and enable changes at random delays inside the clock period;
// a delay unknown at compile time is the point there.
lint_off -rule ZERODLY -file "*dv/unit/common/tb_common_misc.sv"

