# Equivalence proof of mutant M14 of dv/mutants/mutants.tsv (a deliberate test fault): the
# carry of the descriptor address add in jice_sched_pf, body-controller configuration. make
# mutants runs it in the fault's copy, where gold/ holds the unmutated tree and the copy's
# rtl/ the mutated one. The wrapper eq_sched_pf cuts the address to AXI_ADDR_W bits, as its
# only user in the design does (eq_sched_pf.sv).
[options]

[gold]
read_slang -D SYNTHESIS -I gold/rtl/common gold/rtl/pkg/jice_pkg.sv gold/rtl/common/jice_ram_macro_pkg.sv gold/rtl/common/jice_ram_1r1w_macro.sv gold/rtl/common/jice_ram_1r1w.sv gold/rtl/common/jice_wrr_arb.sv gold/rtl/common/jice_rr_arb.sv gold/rtl/sched/jice_sched_pf.sv gold/dv/mutants/eq_sched_pf.sv --top eq_sched_pf -G NUM_QUEUES=2 -G AXI_ADDR_W=32
prep -top eq_sched_pf
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -I rtl/common rtl/pkg/jice_pkg.sv rtl/common/jice_ram_macro_pkg.sv rtl/common/jice_ram_1r1w_macro.sv rtl/common/jice_ram_1r1w.sv rtl/common/jice_wrr_arb.sv rtl/common/jice_rr_arb.sv rtl/sched/jice_sched_pf.sv dv/mutants/eq_sched_pf.sv --top eq_sched_pf -G NUM_QUEUES=2 -G AXI_ADDR_W=32
prep -top eq_sched_pf
memory_map
opt_clean

# The mutated carry reaches only the address bits above AXI_ADDR_W, which the wrapper does
# not observe; the wrapper's full address and the registers and the add that carry those
# bits are not match points, so the proof compares what the wrapper's outputs depend on.
[match *]
gold-nomatch addr,u_pf.drd_req_addr_o,u_pf.req_addr_q,u_pf.pb_sum,u_pf.pb_carry_q
gate-nomatch addr,u_pf.drd_req_addr_o,u_pf.req_addr_q,u_pf.pb_sum,u_pf.pb_carry_q

[strategy sat]
use sat
depth 5
