# SymbiYosys proof of mutant M08 of dv/mutants/mutants.tsv (a deliberate test fault):
# jice_rdma_desc with the margin of its descriptor output FIFO cut by one entry. The mutated
# line drives only space_o; the proof shows space_o is 1 in every cycle after reset, with
# drd_ready_i 1 as jice_top connects it, for the unmutated module (gold) and the mutated one
# (gate), so the two are equivalent in jice_top (dv/mutants/fv_m08.sv). make mutants runs it
# from the fault's copy, where gold/ holds the unmutated tree and the copy's rtl/ the mutated
# one. Tasks: both proofs at 64 bits (body-controller, the fault's configuration) and a cover
# run; every task must pass.
[tasks]
gold64 prove
gate64 prove
cover64 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc

[script]
gold64: read_slang -D SYNTHESIS -I . jice_pkg.sv jice_ram_macro_pkg.sv jice_ram_1r1w_macro.sv jice_ram_ecc.sv jice_ram_1r1w.sv jice_fifo.sv jice_rdma_pkg.sv gold_desc.sv fv_m08.sv --top fv_m08 -G AXI_DATA_W=64 -G AXI_ADDR_W=32
gate64: read_slang -D SYNTHESIS -I . jice_pkg.sv jice_ram_macro_pkg.sv jice_ram_1r1w_macro.sv jice_ram_ecc.sv jice_ram_1r1w.sv jice_fifo.sv jice_rdma_pkg.sv gate_desc.sv fv_m08.sv --top fv_m08 -G AXI_DATA_W=64 -G AXI_ADDR_W=32
cover64: read_slang -D SYNTHESIS -I . jice_pkg.sv jice_ram_macro_pkg.sv jice_ram_1r1w_macro.sv jice_ram_ecc.sv jice_ram_1r1w.sv jice_fifo.sv jice_rdma_pkg.sv gate_desc.sv fv_m08.sv --top fv_m08 -G AXI_DATA_W=64 -G AXI_ADDR_W=32
prep -top fv_m08

[files]
rtl/common/jice_assert.svh
rtl/pkg/jice_pkg.sv
rtl/common/jice_ram_macro_pkg.sv
rtl/common/jice_ram_1r1w_macro.sv
rtl/common/jice_ram_ecc.sv
rtl/common/jice_ram_1r1w.sv
rtl/common/jice_fifo.sv
rtl/rdma/jice_rdma_pkg.sv
gold_desc.sv gold/rtl/rdma/jice_rdma_desc.sv
gate_desc.sv rtl/rdma/jice_rdma_desc.sv
dv/mutants/fv_m08.sv
