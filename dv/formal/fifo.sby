# SymbiYosys proof of jice_fifo (flop storage), depth 4 and depth 3 (pointer wrap at a
# non-power of two). make formal runs it from the repository root; every task must pass.
[tasks]
d4
d3

[options]
mode prove

[engines]
abc pdr

[script]
d4: read_slang -D SYNTHESIS -I . jice_fifo.sv jice_ram_1r1w.sv jice_ram_ecc.sv jice_ram_macro_pkg.sv fv_fifo.sv --top fv_fifo -G DEPTH=4 -G WIDTH=4
d3: read_slang -D SYNTHESIS -I . jice_fifo.sv jice_ram_1r1w.sv jice_ram_ecc.sv jice_ram_macro_pkg.sv fv_fifo.sv --top fv_fifo -G DEPTH=3 -G WIDTH=3
prep -top fv_fifo

[files]
rtl/common/jice_assert.svh
rtl/common/jice_ram_macro_pkg.sv
rtl/common/jice_ram_ecc.sv
rtl/common/jice_ram_1r1w.sv
rtl/common/jice_fifo.sv
dv/formal/fv_fifo.sv
