# SymbiYosys equivalence proof of mutant M07 of dv/mutants/mutants.tsv (a deliberate test
# fault): jice_wdma_wgen with its pad and skip modes left at once (if (fin) -> if (!fin)),
# against the unmutated module, under the module's input rules (dv/mutants/fv_m07.sv).
# make mutants runs it from the fault's copy, where gold/ holds the unmutated tree and the
# copy's rtl/ the mutated one. Tasks: the proof at both shipped bus widths (64 bits,
# body-controller, the fault's configuration; 128 bits, zonal-gateway) and a cover run of
# the pad and skip cases; every task must pass.
[tasks]
prove64 prove
prove128 prove
cover64 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc

[script]
prove64: read_slang -D SYNTHESIS -I . jice_pkg.sv jice_wdma_pkg.sv gold_wgen.sv --top jice_wdma_wgen -G AXI_DATA_W=64
prove128: read_slang -D SYNTHESIS -I . jice_pkg.sv jice_wdma_pkg.sv gold_wgen.sv --top jice_wdma_wgen -G AXI_DATA_W=128
cover64: read_slang -D SYNTHESIS -I . jice_pkg.sv jice_wdma_pkg.sv gold_wgen.sv --top jice_wdma_wgen -G AXI_DATA_W=64
rename jice_wdma_wgen wgen_gold
prove64: read_slang -D SYNTHESIS -I . jice_pkg.sv jice_wdma_pkg.sv gate_wgen.sv --top jice_wdma_wgen -G AXI_DATA_W=64
prove128: read_slang -D SYNTHESIS -I . jice_pkg.sv jice_wdma_pkg.sv gate_wgen.sv --top jice_wdma_wgen -G AXI_DATA_W=128
cover64: read_slang -D SYNTHESIS -I . jice_pkg.sv jice_wdma_pkg.sv gate_wgen.sv --top jice_wdma_wgen -G AXI_DATA_W=64
rename jice_wdma_wgen wgen_gate
prove64: read_slang -D SYNTHESIS -I . jice_pkg.sv jice_wdma_pkg.sv fv_m07.sv --top fv_m07 -G AXI_DATA_W=64
prove128: read_slang -D SYNTHESIS -I . jice_pkg.sv jice_wdma_pkg.sv fv_m07.sv --top fv_m07 -G AXI_DATA_W=128
cover64: read_slang -D SYNTHESIS -I . jice_pkg.sv jice_wdma_pkg.sv fv_m07.sv --top fv_m07 -G AXI_DATA_W=64
prep -top fv_m07

[files]
rtl/common/jice_assert.svh
rtl/pkg/jice_pkg.sv
rtl/wdma/jice_wdma_pkg.sv
gold_wgen.sv gold/rtl/wdma/jice_wdma_wgen.sv
gate_wgen.sv rtl/wdma/jice_wdma_wgen.sv
dv/mutants/fv_m07.sv
