# SymbiYosys proofs of jice_rr_arb (4 and 3 requesters) and jice_wrr_arb (3 requesters,
# 2-bit weights). make formal runs it from the repository root; every task must pass.
[tasks]
rr4
rr3
wrr3

[options]
mode prove

[engines]
abc pdr

[script]
rr4: read_slang -D SYNTHESIS -I . jice_rr_arb.sv jice_wrr_arb.sv fv_rr_arb.sv --top fv_rr_arb -G N=4 -G WRR=0
rr3: read_slang -D SYNTHESIS -I . jice_rr_arb.sv jice_wrr_arb.sv fv_rr_arb.sv --top fv_rr_arb -G N=3 -G WRR=0
wrr3: read_slang -D SYNTHESIS -I . jice_rr_arb.sv jice_wrr_arb.sv fv_rr_arb.sv --top fv_rr_arb -G N=3 -G WRR=1 -G WEIGHT_W=2
prep -top fv_rr_arb

[files]
rtl/common/jice_assert.svh
rtl/common/jice_rr_arb.sv
rtl/common/jice_wrr_arb.sv
dv/formal/fv_rr_arb.sv
