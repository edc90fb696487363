# SymbiYosys proof of jice_credit with MAX 5 and MAX 1. make formal runs it from the
# repository root; every task must pass.
[tasks]
max5
max1

[options]
mode prove

[engines]
abc pdr

[script]
max5: read_slang -D SYNTHESIS -I . jice_credit.sv fv_credit.sv --top fv_credit -G MAX=5
max1: read_slang -D SYNTHESIS -I . jice_credit.sv fv_credit.sv --top fv_credit -G MAX=1
prep -top fv_credit

[files]
rtl/common/jice_assert.svh
rtl/common/jice_credit.sv
dv/formal/fv_credit.sv
