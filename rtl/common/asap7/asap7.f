// file list of rtl/common/asap7: simulation models that the common wrappers instantiate with
// JICE_ASAP7 defined (never read by synthesis). The fakeregfile_* models named after platform
// macros are not listed: only the simulation of a synthesized netlist needs them.
rtl/common/asap7/jice_asap7_sp_model.sv
rtl/common/asap7/jice_asap7_rf_model.sv
rtl/common/asap7/ICGx1_ASAP7_75t_R.sv
