// jice_il_vector: one line of dv/tests/cases/macsec_vectors.txt (read by jice_il_vectors).
// Function: the frame's name, direction, mode and confidentiality offset, key and key size,
//           SCI, PN and AAD_LEN; the context attributes before the frame (last transmitted
//           PN, PN threshold, receive next PN, replay window and enable); the ingress frame,
//           the expected egress frame, the ICV, status, the PN field after the frame
//           (transmit PN or receive next PN) and the PN threshold flag (PN at or above it).
//           sideband() and ctx_state() give the sideband word and the attributes.
// Usage:    top_il_scapy drives each vector through the port (jice_test_il_scapy).
class jice_il_vector;

  int unsigned            line_no;
  string                  name;
  dir_e                   dir;
  ms_mode_e               mode;
  int unsigned            conf_ofs;
  key_size_e              ks;
  bytes_t                 key;
  logic        [    63:0] sci;
  logic        [PN_W-1:0] pn;
  int unsigned            aad_len;
  logic        [PN_W-1:0] tx_pn;
  logic        [PN_W-1:0] pn_thr;
  logic        [PN_W-1:0] rx_next_pn;
  logic        [    31:0] window;
  bit                     replay_en;
  bytes_t                 ingress;
  bytes_t                 egress;
  bytes_t                 icv;
  status_e                status;
  logic        [PN_W-1:0] state_pn;
  bit                     pn_flag;

  function il_sideband_t sideband(int unsigned ctx);
    return jice_il_gen::sideband(ctx, pn, aad_len, mode, conf_ofs, dir);
  endfunction

  function ctx_state_t ctx_state();
    ctx_state_t s;
    s            = '0;
    s.sci        = sci;
    s.tx_pn      = tx_pn;
    s.pn_thresh  = pn_thr;
    s.rx_next_pn = rx_next_pn;
    s.replay_win = window;
    s.replay_en  = replay_en;
    return s;
  endfunction

  function string describe();
    return $sformatf("vector line %0d (%s)", line_no, name);
  endfunction

endclass : jice_il_vector
