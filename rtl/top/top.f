// file list of rtl/top: route stage, output sequencer and top level (paths relative to the
// repository root; the packages of rtl/pkg, rtl/common/common.f and the unit lists come first)
rtl/top/jice_route.sv
rtl/top/jice_outseq.sv
rtl/top/jice_top.sv
