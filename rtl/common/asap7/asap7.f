// file list of rtl/common/asap7: simulation models of the ASAP7 macros and cells that the
// common wrappers instantiate with JICE_ASAP7 defined (never read by synthesis)
rtl/common/asap7/jice_asap7_sp_model.sv
rtl/common/asap7/jice_asap7_rf_model.sv
rtl/common/asap7/fakeram7_256x256.sv
rtl/common/asap7/fakeram7_64x256.sv
rtl/common/asap7/fakeram7_256x32.sv
rtl/common/asap7/fakeram7_256x34.sv
rtl/common/asap7/fakeram7_128x64.sv
rtl/common/asap7/fakeram7_2048x39.sv
rtl/common/asap7/fakeram7_64x21.sv
rtl/common/asap7/fakeram7_64x25.sv
rtl/common/asap7/fakeram7_64x28.sv
rtl/common/asap7/fakeregfile_128x64.sv
rtl/common/asap7/fakeregfile_64x64.sv
rtl/common/asap7/fakeregfile_32x46.sv
rtl/common/asap7/ICGx1_ASAP7_75t_R.sv
