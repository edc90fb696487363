// scapy MACsec test of tb_model: every frame of the generated file dv/tests/cases/
// macsec_vectors.txt (built and protected by scapy's MACsec layer; forged, replayed and PN
// lines with their verdicts) runs through jice_macsec_ref. Line format (fields separated by
// blanks; the file's header explains each):
//   name dir mode conf_ofs key_size key sci pn aad_len tx_pn pn_thr rx_next_pn window
//   replay_en ingress egress icv status state_pn pn_event
// Checked per frame: egress status, egress frame, the ICV (transmit: appended; receive: the
// one taken from the frame), the context field the frame changes (transmit PN or receive
// next PN), the PN event, and the egress tuser word. A transmitted frame that passes is also
// received back through the model, which must give the ingress frame again. A file that
// cannot be opened, a line that does not parse, or a file without frames fails the test.
localparam int unsigned SCAPY_FIELDS = 20;

// Parses a hexadecimal number of exactly `digits` digits (even); returns 0 if it does not.
function automatic bit scapy_hex_num(string s, int unsigned digits, output logic [63:0] v);
  bytes_t b;
  v = '0;
  if (s.len() != digits || !jice_bytes::from_hex(s, b)) return 1'b0;
  foreach (b[k]) v = {v[55:0], b[k]};
  return 1'b1;
endfunction

// Parses a decimal number of one to three digits; returns 0 if it does not.
function automatic bit scapy_dec_num(string s, output int unsigned v);
  v = 0;
  if (s.len() == 0 || s.len() > 3) return 1'b0;
  for (int k = 0; k < s.len(); k++) begin
    if (s[k] < "0" || s[k] > "9") return 1'b0;
    v = v * 10 + int'(s[k]) - int'(8'h30);
  end
  return 1'b1;
endfunction

function automatic bit scapy_status(string s, output status_e st);
  st = ST_OK;
  case (s)
    "OK":         st = ST_OK;
    "AUTH_FAIL":  st = ST_AUTH_FAIL;
    "REPLAY":     st = ST_REPLAY;
    "PN_INVALID": st = ST_PN_INVALID;
    default:      return 1'b0;
  endcase
  return 1'b1;
endfunction

function automatic void test_scapy_file(string path);
  int fd;
  string line;
  string f[$];
  int unsigned n_frm;
  int unsigned n_line;
  int code;
  fd = $fopen(path, "r");
  check(fd != 0, {"MACsec vector file opens: ", path});
  if (fd == 0) return;
  n_frm  = 0;
  n_line = 0;
  while (!$feof(
      fd
  )) begin
    line = "";
    code = $fgets(line, fd);
    if (code == 0) break;
    n_line++;
    if (n_line > MAX_LINES) begin
      check(1'b0, $sformatf("MACsec vector file: more than %0d lines", MAX_LINES));
      break;
    end
    split_fields(line, f);
    if (f.size() == 0 || f[0][0] == "#") continue;
    if (run_scapy_frame(f, n_line)) n_frm++;
  end
  $fclose(fd);
  $display("tb_model: %0d MACsec frames from %s", n_frm, path);
  check(n_frm > 0, "MACsec vector file holds frames");
endfunction

// Runs one frame; returns 1 when the line parsed (the checks count the result).
function automatic bit run_scapy_frame(string f[$], int unsigned n_line);
  jice_eng_cfg_t cfg;
  jice_ctx_info_t cx;
  jice_ctx_info_t rx;
  jice_macsec_ref ms;
  il_sideband_t sb;
  il_egress_t eg;
  bytes_t key_b;
  bytes_t ingress;
  bytes_t egress;
  bytes_t icv;
  bytes_t got_icv;
  logic [63:0] sci;
  logic [63:0] pn;
  logic [63:0] tx_pn;
  logic [63:0] pn_thr;
  logic [63:0] rx_next;
  logic [63:0] window;
  logic [63:0] state_pn;
  int unsigned ofs;
  int unsigned aad_len;
  int unsigned replay_en;
  int unsigned pn_event;
  status_e st;
  key_size_e ks;
  bit parsed;
  string where;
  where  = $sformatf("MACsec vector file line %0d", n_line);
  parsed = (f.size() == SCAPY_FIELDS);
  if (parsed) begin
    where = {where, " (", f[0], ")"};
    case (f[4])
      "128":   ks = KS_128;
      "192":   ks = KS_192;
      "256":   ks = KS_256;
      default: parsed = 1'b0;
    endcase
  end
  sb = '0;
  if (parsed) begin
    case (f[1])
      "tx":    sb.dir = DIR_ENC;
      "rx":    sb.dir = DIR_DEC;
      default: parsed = 1'b0;
    endcase
    case (f[2])
      "integrity": sb.mode = MS_INTEGRITY;
      "conf":      sb.mode = MS_CONF;
      "conf_ofs":  sb.mode = MS_CONF_OFS;
      default:     parsed = 1'b0;
    endcase
  end
  parsed = parsed && scapy_dec_num(f[3], ofs) && jice_bytes::from_hex(f[5], key_b);
  parsed = parsed && scapy_hex_num(f[6], 16, sci) && scapy_hex_num(f[7], 8, pn);
  parsed = parsed && scapy_dec_num(f[8], aad_len) && scapy_hex_num(f[9], 8, tx_pn);
  parsed = parsed && scapy_hex_num(f[10], 8, pn_thr) && scapy_hex_num(f[11], 8, rx_next);
  parsed = parsed && scapy_hex_num(f[12], 8, window) && scapy_dec_num(f[13], replay_en);
  parsed = parsed && jice_bytes::from_hex(f[14], ingress);
  parsed = parsed && jice_bytes::from_hex(f[15], egress);
  parsed = parsed && jice_bytes::from_hex(f[16], icv) && scapy_status(f[17], st);
  parsed = parsed && scapy_hex_num(f[18], 8, state_pn) && scapy_dec_num(f[19], pn_event);
  parsed = parsed && (key_b.size() == 4 * jice_aes_ref::nk(ks)) && (ofs < 256) && (aad_len < 256) &&
      (replay_en < 2) && (pn_event < 2) && (icv.size() == 16) && (ingress.size() > 0) &&
      (egress.size() > 0);
  check(parsed, {where, ": parses"});
  if (!parsed) return 1'b0;
  cfg                 = eng_cfg(256, 8, 3'b111, 40);
  cx                  = job_ctx(key_b, ks);
  cx.state.sci        = sci;
  cx.state.tx_pn      = tx_pn;
  cx.state.pn_thresh  = pn_thr;
  cx.state.rx_next_pn = rx_next;
  cx.state.replay_win = window[31:0];
  cx.state.replay_en  = replay_en[0];
  sb.ctx              = 8'(n_line);
  sb.pn               = pn;
  sb.aad_len          = 8'(aad_len);
  sb.conf_ofs         = 8'(ofs);
  ms                  = new();
  ms.process(ingress, sb, cx, cfg);
  check(ms.status == st, $sformatf("%s: status %s, expected %s", where, ms.status.name(), st.name()
        ));
  check(jice_bytes::equal(ms.out, egress), {where, ": egress frame"});
  eg = ms.egress_user();
  check(eg.status == st && eg.ctx == sb.ctx && eg.rsvd == '0, {where, ": egress tuser word"});
  if (sb.dir == DIR_ENC) begin
    got_icv = jice_macsec_ref::slice(ms.out, (ms.out.size() >= 16) ? ms.out.size() - 16 : 0, 16);
    check(jice_bytes::equal(got_icv, icv), {where, ": ICV appended"});
    if (st == ST_OK) check(jice_bytes::equal(ms.icv, icv), {where, ": ICV computed"});
    check(ms.state.tx_pn == state_pn, {where, ": last transmitted PN after the frame"});
    check(ms.pn_event == pn_event[0], {where, ": PN threshold event"});
    if (st == ST_OK) begin
      // Receive the protected frame back: the unprotected frame again.
      rx = cx;
      rx.state.rx_next_pn = '0;
      rx.state.replay_en = 1'b0;
      sb.dir = DIR_DEC;
      ms.process(egress, sb, rx, cfg);
      check(ms.status == ST_OK && jice_bytes::equal(ms.out, ingress), {
            where, ": model receive of the protected frame gives the frame back"});
    end
  end else begin
    check(jice_bytes::equal(ms.icv_rx, icv), {where, ": ICV taken from the frame"});
    check(ms.state.rx_next_pn == state_pn, {where, ": receive next PN after the frame"});
    check(!ms.pn_event && pn_event == 0, {where, ": no PN event on receive"});
  end
  return 1'b1;
endfunction
