// file list of rtl/ghash: GHASH unit (paths relative to the repository root; needs
// rtl/pkg/jice_pkg.sv and rtl/common/common.f)
rtl/ghash/jice_gf128_red.sv
rtl/ghash/jice_gf128_kmul.sv
rtl/ghash/jice_ghash_lanes.sv
rtl/ghash/jice_ghash_chan.sv
rtl/ghash/jice_ghash_issue.sv
rtl/ghash/jice_ghash_ivh.sv
rtl/ghash/jice_ghash.sv
