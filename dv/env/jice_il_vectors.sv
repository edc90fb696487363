// jice_il_vectors: reader of the MACsec vector file dv/tests/cases/macsec_vectors.txt
//                  (written by dv/tests/gen_macsec.py with scapy's MACsec layer).
// Function: read() parses every line of 20 blank-separated fields ("name dir mode conf_ofs
//           key_size key sci pn aad_len tx_pn pn_thr rx_next_pn window replay_en ingress
//           egress icv status state_pn pn_event", the file header explains each; '#' starts
//           a comment line) into jice_il_vector objects. A missing file, a line that does not
//           parse (field count, names, hexadecimal, key length) or a file without frames is
//           an error, so the test that needs the file fails.
// Usage:    v = new(); if (v.read(path)) foreach (v.vec[k]) ...
class jice_il_vectors;

  localparam int unsigned N_FIELDS = 20;

  jice_il_vector vec[$];

  // Hexadecimal number of exactly 8 or 16 digits.
  static function bit hex_num(string s, output logic [63:0] v);
    bytes_t b;
    v = '0;
    if ((s.len() != 8 && s.len() != 16) || !jice_bytes::from_hex(s, b)) return 1'b0;
    foreach (b[k]) v = {v[55:0], b[k]};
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

  function bit parse(string f[$], int unsigned line_no, output jice_il_vector v);
    logic [63:0] x;
    int unsigned n;
    bit ok;
    v         = new();
    v.line_no = line_no;
    if (f.size() != N_FIELDS) return 1'b0;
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
    ok = ok && hex_num(f[6], x);
    v.sci = x;
    ok = ok && hex_num(f[7], x);
    v.pn = x;
    ok = ok && dec_num(f[8], v.aad_len) && (v.aad_len < 256);
    ok = ok && hex_num(f[9], x);
    v.tx_pn = x;
    ok = ok && hex_num(f[10], x);
    v.pn_thr = x;
    ok = ok && hex_num(f[11], x);
    v.rx_next_pn = x;
    ok = ok && hex_num(f[12], x) && (x[63:32] == 0);
    v.window = x[31:0];
    ok = ok && dec_num(f[13], n) && (n < 2);
    v.replay_en = n[0];
    ok = ok && jice_bytes::from_hex(f[14], v.ingress) && (v.ingress.size() > 0);
    ok = ok && jice_bytes::from_hex(f[15], v.egress);
    ok = ok && jice_bytes::from_hex(f[16], v.icv) && (v.icv.size() == 16);
    case (f[17])
      "OK":         v.status = ST_OK;
      "AUTH_FAIL":  v.status = ST_AUTH_FAIL;
      "REPLAY":     v.status = ST_REPLAY;
      "PN_INVALID": v.status = ST_PN_INVALID;
      default:      ok = 1'b0;
    endcase
    ok = ok && hex_num(f[18], x);
    v.state_pn = x;
    ok = ok && dec_num(f[19], n) && (n < 2);
    v.pn_flag = n[0];
    return ok;
  endfunction

  function bit read(string path);
    int fd;
    int code;
    string line;
    string f[$];
    int unsigned line_no;
    jice_il_vector v;
    bit ok;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      jice_tb_log::error({"cannot open MACsec vector file ", path});
      return 1'b0;
    end
    ok      = 1'b1;
    line_no = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      code = $fgets(line, fd);
      if (code == 0) break;
      line_no++;
      split(line, f);
      if (f.size() == 0 || f[0][0] == "#") continue;
      if (!parse(f, line_no, v)) begin
        jice_tb_log::error($sformatf("%s:%0d: not a MACsec vector line", path, line_no));
        ok = 1'b0;
        continue;
      end
      vec.push_back(v);
    end
    $fclose(fd);
    if (vec.size() == 0) begin
      jice_tb_log::error({"no frame in ", path});
      ok = 1'b0;
    end
    return ok;
  endfunction

endclass : jice_il_vectors
