// file list of rtl/stream: inline stream unit (paths relative to the repository root; the
// packages of rtl/pkg and the common cells of rtl/common/common.f come first)
rtl/stream/jice_stream_pkg.sv
rtl/stream/jice_stream_in.sv
rtl/stream/jice_stream_admit.sv
rtl/stream/jice_stream_realign.sv
rtl/stream/jice_stream_cut.sv
rtl/stream/jice_stream_split.sv
rtl/stream/jice_stream_tok.sv
rtl/stream/jice_stream_log.sv
rtl/stream/jice_stream_pnrec.sv
rtl/stream/jice_stream_ftab.sv
rtl/stream/jice_stream_check.sv
rtl/stream/jice_stream_verdict.sv
rtl/stream/jice_stream_raise.sv
rtl/stream/jice_stream_state.sv
rtl/stream/jice_stream_eg.sv
rtl/stream/jice_stream.sv
