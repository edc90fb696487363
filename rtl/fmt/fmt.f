// file list of rtl/fmt: job formatter (paths relative to the repository root; the packages of
// rtl/pkg and the common cells of rtl/common/common.f come first)
rtl/fmt/jice_fmt_pkg.sv
rtl/fmt/jice_fmt_gap.sv
rtl/fmt/jice_fmt_ctxq.sv
rtl/fmt/jice_fmt_iv.sv
rtl/fmt/jice_fmt_la_xts.sv
rtl/fmt/jice_fmt_la.sv
rtl/fmt/jice_fmt_chain_kw.sv
rtl/fmt/jice_fmt_chain_cmac.sv
rtl/fmt/jice_fmt_chain_xts.sv
rtl/fmt/jice_fmt_chain_res.sv
rtl/fmt/jice_fmt_chain_rdy.sv
rtl/fmt/jice_fmt_chain.sv
rtl/fmt/jice_fmt.sv
