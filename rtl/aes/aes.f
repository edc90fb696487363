// file list of rtl/aes: AES unit (paths relative to the repository root; the packages of
// rtl/pkg and the common cells of rtl/common/common.f come first)
rtl/aes/jice_aes_pkg.sv
rtl/aes/jice_aes_sbox.sv
rtl/aes/jice_aes_keyexp.sv
rtl/aes/jice_aes_round.sv
rtl/aes/jice_aes_unrolled.sv
rtl/aes/jice_aes_iter.sv
rtl/aes/jice_aes.sv
