// jice_il_vectors: reader of the MACsec vector files dv/tests/cases/macsec_vectors.txt and
//                  macsec_xpn_vectors.txt (written by dv/tests/gen_macsec.py with scapy's
//                  MACsec layer).
// Function: read() parses every line into jice_il_vector objects: 20 blank-separated fields
//           ("name dir mode conf_ofs key_size key sci pn aad_len tx_pn pn_thr rx_next_pn
//           window replay_en ingress egress icv status state_pn pn_event") for a 32-bit PN
//           line, 24 ("name dir mode conf_ofs key_size key ssci salt sci pn sb_pn rec_pn
//           aad_len tx_pn pn_thr rx_next_pn window replay_en ingress egress icv status
//           state_pn pn_event", 64-bit PNs as 16 digits) for an XPN line; the file headers
//           explain each; '#' starts a comment line. read(path, 1) takes XPN lines only,
//           read(path) 32-bit PN lines only. A missing file, a line that does not parse
//           (field count, names, hexadecimal and its digit count, key length) or a file
//           without frames is an error, so the test that needs the file fails.
// Usage:    v = new(); if (v.read(path)) foreach (v.vec[k]) ...
class jice_il_vectors;

  localparam int unsigned N_FIELDS = 20;
  localparam int unsigned N_FIELDS_XPN = 24;
  // Field positions of an XPN line from aad_len on: four more than in a 32-bit PN line
  // (ssci, salt before sci; sb_pn, rec_pn after pn).
  localparam int unsigned XPN_SHIFT = 4;

  jice_il_vector vec[$];

  // Hexadecimal number of exactly 8 or 16 digits.
  static function bit hex_num(string s, output logic [63:0] v);
    bytes_t b;
    v = '0;
    if ((s.len() != 8 && s.len() != 16) || !jice_bytes::from_hex(s, b)) return 1'b0;
    foreach (b[k]) v = {v[55:0], b[k]};
    return 1'b1;
  endfunction

  // Hexadecimal number of exactly `digits` digits (even, at most 24).
  static function bit hex_fixed(string s, int unsigned digits, output logic [95:0] v);
    bytes_t b;
    v = '0;
    if (s.len() != digits || !jice_bytes::from_hex(s, b)) return 1'b0;
    foreach (b[k]) v = {v[87:0], b[k]};
    return 1'b1;
  endfunction

  static function bit dec_num(string s, output int unsigned v);
    v = 0;
    if (s.len() == 0 || s.len() > 5) return 1'b0;
    for (int k = 0; k < s.len(); k++) begin
      if (s[k] < "0" || s[k] > "9") return 1'b0;
      v = v * 10 + int'(s[k]) - int'(8'h30);
    end
    return 1'b1;
  endfunction

  static function void split(string line, ref string f[$]);
    string w;
    f = {};
    w = "";
    for (int k = 0; k < line.len(); k++) begin
      if (line[k] == " " || line[k] == "\t" || line[k] == "\n" || line[k] == "\r") begin
        if (w != "") f.push_back(w);
        w = "";
      end else begin
        w = {w, string'(line[k])};
      end
    end
    if (w != "") f.push_back(w);
  endfunction

  // Parses one line of xpn_file's format (XPN: 24 fields, else 20).
  function bit parse(string f[$], int unsigned line_no, bit xpn_file, output jice_il_vector v);
    logic [63:0] x;
    logic [95:0] w;
    int unsigned n;
    int unsigned o;  // shift of the fields after the PN
    bit ok;
    v         = new();
    v.line_no = line_no;
    v.xpn     = xpn_file;
    o         = xpn_file ? XPN_SHIFT : 0;
    if (f.size() != (xpn_file ? N_FIELDS_XPN : N_FIELDS)) return 1'b0;
    v.name = f[0];
    ok     = 1'b1;
    case (f[1])
      "tx":    v.dir = DIR_ENC;
      "rx":    v.dir = DIR_DEC;
      default: ok = 1'b0;
    endcase
    case (f[2])
      "integrity": v.mode = MS_INTEGRITY;
      "conf":      v.mode = MS_CONF;
      "conf_ofs":  v.mode = MS_CONF_OFS;
      default:     ok = 1'b0;
    endcase
    ok = ok && dec_num(f[3], v.conf_ofs) && (v.conf_ofs < 256);
    ok = ok && dec_num(f[4], n);
    if (ok) begin
      case (n)
        128:     v.ks = KS_128;
        192:     v.ks = KS_192;
        256:     v.ks = KS_256;
        default: ok = 1'b0;
      endcase
    end
    ok = ok && jice_bytes::from_hex(f[5], v.key) && (v.key.size() * 8 == n);
    if (xpn_file) begin
      ok       = ok && hex_fixed(f[6], 8, w);
      v.ssci   = w[31:0];
      ok       = ok && hex_fixed(f[7], 24, w);
      v.salt   = w;
      ok       = ok && hex_fixed(f[8], 16, w);
      v.sci    = w[63:0];
      ok       = ok && hex_fixed(f[9], 16, w);
      v.pn     = w[63:0];
      ok       = ok && hex_fixed(f[10], 16, w);
      v.sb_pn  = w[63:0];
      ok       = ok && hex_fixed(f[11], 16, w);
      v.rec_pn = w[63:0];
    end else begin
      ok = ok && hex_num(f[6], x);
      v.sci = x;
      ok = ok && hex_num(f[7], x);
      v.pn = x;
      v.sb_pn = x;
      v.rec_pn = x;
    end
    ok = ok && dec_num(f[8+o], v.aad_len) && (v.aad_len < 256);
    ok = ok && num_field(f[9+o], xpn_file, x);
    v.tx_pn = x;
    ok = ok && num_field(f[10+o], xpn_file, x);
    v.pn_thr = x;
    ok = ok && num_field(f[11+o], xpn_file, x);
    v.rx_next_pn = x;
    ok = ok && hex_fixed(f[12+o], 8, w);
    v.window = w[31:0];
    ok = ok && dec_num(f[13+o], n) && (n < 2);
    v.replay_en = n[0];
    ok = ok && jice_bytes::from_hex(f[14+o], v.ingress) && (v.ingress.size() > 0);
    ok = ok && jice_bytes::from_hex(f[15+o], v.egress);
    ok = ok && jice_bytes::from_hex(f[16+o], v.icv) && (v.icv.size() == 16);
    case (f[17+o])
      "OK":         v.status = ST_OK;
      "AUTH_FAIL":  v.status = ST_AUTH_FAIL;
      "REPLAY":     v.status = ST_REPLAY;
      "PN_INVALID": v.status = ST_PN_INVALID;
      default:      ok = 1'b0;
    endcase
    ok = ok && num_field(f[18+o], xpn_file, x);
    v.state_pn = x;
    ok = ok && dec_num(f[19+o], n) && (n < 2);
    v.pn_flag = n[0];
    return ok;
  endfunction

  // A PN or PN state field: 16 digits in the XPN file, 8 or 16 in the 32-bit PN file.
  static function bit num_field(string s, bit xpn_file, output logic [63:0] v);
    logic [95:0] w;
    bit ok;
    if (!xpn_file) return hex_num(s, v);
    ok = hex_fixed(s, 16, w);
    v  = w[63:0];
    return ok;
  endfunction

  // Reads the file at path; xpn_file: the file holds XPN lines (24 fields).
  function bit read(string path, bit xpn_file = 1'b0);
    string lines[$];
    int unsigned nums[$];
    string line;
    string f[$];
    int unsigned line_no;
    jice_il_vector v;
    bit ok;
    if (!jice_vec_lines::read(path, "MACsec vector file", lines, nums)) return 1'b0;
    ok = 1'b1;
    foreach (lines[i]) begin
      line    = lines[i];
      line_no = nums[i];
      split(line, f);
      if (f.size() == 0 || f[0][0] == "#") continue;
      if (!parse(f, line_no, xpn_file, v)) begin
        jice_tb_log::error($sformatf("%s:%0d: not a MACsec vector line", path, line_no));
        ok = 1'b0;
        continue;
      end
      vec.push_back(v);
    end
    if (vec.size() == 0) begin
      jice_tb_log::error({"no frame in ", path});
      ok = 1'b0;
    end
    return ok;
  endfunction

endclass : jice_il_vectors
