// file list of rtl/sched: queue scheduler (paths relative to the repository root; the
// packages of rtl/pkg and the common cells of rtl/common/common.f come first)
rtl/sched/jice_sched_pf.sv
rtl/sched/jice_sched_sel.sv
rtl/sched/jice_sched_chk.sv
rtl/sched/jice_sched_jtab.sv
rtl/sched/jice_sched_out.sv
rtl/sched/jice_sched_cpl.sv
rtl/sched/jice_sched_qctl.sv
rtl/sched/jice_sched.sv
