// jice_xts_vectors: reader of the AES-XTS vector files of dv/tests/cases.
// Function: reads the lines of xts_vectors.txt ("name key_bits key1 key2 tweak du_size pt
//           ct", the Python cryptography package) or of xts_ieee1619.txt ("name key_bits key1
//           key2 tweak pt ct", IEEE Std 1619-2018 annex B, one data unit) into arrays:
//           hexadecimal byte strings, the tweak as the 16-byte little-endian array of the
//           value ('#' starts a comment line). A missing file, an unparsed line, keys of the
//           wrong length or an empty file is an error: the test that needs the file fails.
class jice_xts_vectors;

  string             name   [$];
  key_size_e         ks     [$];
  logic      [255:0] key1   [$];
  logic      [255:0] key2   [$];
  logic      [127:0] tweak  [$];  // the value: array byte 0 in bits [7:0]
  du_size_e          du_size[$];
  bytes_t            pt     [$];
  bytes_t            ct     [$];

  function int unsigned size();
    return name.size();
  endfunction

  // Returns 1 when the file was read whole with at least one vector. annex: the annex
  // format (no du_size field; one data unit).
  function bit read(string path, bit annex);
    string               lines   [$];
    int unsigned         nums    [$];
    int                  n;
    int                  line_no;
    string               line;
    string               f       [8];
    string               nm;
    int unsigned         bits;
    int unsigned         nf;
    bytes_t              b       [5];
    bit                  ok;
    bit                  good;
    du_size_e            du;
    logic        [127:0] tw;
    if (!jice_vec_lines::read(path, "vector file", lines, nums)) return 1'b0;
    ok = 1'b1;
    nf = annex ? 7 : 8;
    foreach (lines[i]) begin
      line    = lines[i];
      line_no = nums[i];
      if (annex) n = $sscanf(line, "%s %d %s %s %s %s %s", nm, bits, f[2], f[3], f[4], f[6], f[7]);
      else
        n = $sscanf(line, "%s %d %s %s %s %s %s %s", nm, bits, f[2], f[3], f[4], f[5], f[6], f[7]);
      good = (n == int'(nf)) && (bits == 128 || bits == 256);
      du   = DU_WHOLE;
      if (good && !annex) begin
        case (f[5])
          "whole": du = DU_WHOLE;
          "512":   du = DU_512;
          "4096":  du = DU_4K;
          default: good = 1'b0;
        endcase
      end
      if (good) begin
        good = jice_bytes::from_hex(f[2], b[0]) && jice_bytes::from_hex(f[3], b[1]) &&
            jice_bytes::from_hex(f[4], b[2]) && jice_bytes::from_hex(f[6], b[3]) &&
            jice_bytes::from_hex(f[7], b[4]);
      end
      good = good && b[0].size() * 8 == bits && b[1].size() == b[0].size() && b[2].size() == 16 &&
          b[3].size() == b[4].size() && b[3].size() >= 16;
      if (!good) begin
        jice_tb_log::error($sformatf("%s:%0d: not an XTS vector line", path, line_no));
        ok = 1'b0;
        continue;
      end
      tw = '0;
      foreach (b[2][k]) tw[8*k+:8] = b[2][k];
      name.push_back(nm);
      ks.push_back((bits == 128) ? KS_128 : KS_256);
      key1.push_back(jice_bytes::to_key(b[0]));
      key2.push_back(jice_bytes::to_key(b[1]));
      tweak.push_back(tw);
      du_size.push_back(du);
      pt.push_back(b[3]);
      ct.push_back(b[4]);
    end
    if (name.size() == 0) begin
      jice_tb_log::error({"no vector in ", path});
      ok = 1'b0;
    end
    return ok;
  endfunction

endclass : jice_xts_vectors
