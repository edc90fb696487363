`verilator_config
// Waivers for the lint run with assertions compiled in. A second run with SYNTHESIS defined
// (assertions removed) keeps every rule below switched on.

// The concurrent assertions of jice_assert.svh are disabled by !rst_ni (disable iff), which
// the linter counts as a synchronous use of the asynchronous reset. The run with SYNTHESIS
// defined, where no assertion exists, checks this rule on the logic itself.
lint_off -rule SYNCASYNCNET

// jice_rst_sync: the simulation-only flag that arms the reset assertion after the first clock
// edge starts at 0 by its declaration (a simulation may start with the reset already low, so
// no reset can clear it); it exists only with assertions compiled in.
lint_off -rule PROCASSINIT -file "*rtl/common/jice_rst_sync.sv" -match "*armed*"
