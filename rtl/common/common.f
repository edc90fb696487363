// file list of rtl/common: common cells (paths relative to the repository root)
+incdir+rtl/common
rtl/common/jice_ram_macro_pkg.sv
rtl/common/jice_secded_pkg.sv
rtl/common/jice_sync.sv
rtl/common/jice_rst_sync.sv
rtl/common/jice_hs_cdc.sv
rtl/common/jice_clk_gate.sv
rtl/common/jice_ram_1p_macro.sv
rtl/common/jice_ram_1r1w_macro.sv
rtl/common/jice_secded_enc.sv
rtl/common/jice_secded_dec.sv
rtl/common/jice_ram_ecc.sv
rtl/common/jice_ram_1p.sv
rtl/common/jice_ram_1r1w.sv
rtl/common/jice_fifo.sv
rtl/common/jice_skid.sv
rtl/common/jice_rr_arb.sv
rtl/common/jice_wrr_arb.sv
rtl/common/jice_credit.sv
