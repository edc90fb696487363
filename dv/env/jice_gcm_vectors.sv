// jice_gcm_vectors: reader of the GCM vector files of dv/tests/cases.
// Function: reads lines "key_size key iv aad pt ct tag" (hexadecimal byte strings, "-" for
//           the empty string; '#' starts a comment line) into arrays. A missing file, an
//           unparsed line, a key of the wrong length or an empty file is an error: the test
//           that needs the file fails.
class jice_gcm_vectors;

  int unsigned ks_bits[$];
  bytes_t      key    [$];
  bytes_t      iv     [$];
  bytes_t      aad    [$];
  bytes_t      pt     [$];
  bytes_t      ct     [$];
  bytes_t      tag    [$];

  function int unsigned size();
    return ks_bits.size();
  endfunction

  static function key_size_e ks_of(int unsigned bits);
    return (bits == 128) ? KS_128 : (bits == 192) ? KS_192 : KS_256;
  endfunction

  // Returns 1 when the file was read whole with at least one vector.
  function bit read(string path);
    string       lines   [$];
    int unsigned nums    [$];
    int          n;
    int          line_no;
    string       line;
    string       f       [7];
    int unsigned bits;
    bytes_t      b       [6];
    bit          ok;
    if (!jice_vec_lines::read(path, "vector file", lines, nums)) return 1'b0;
    ok = 1'b1;
    foreach (lines[i]) begin
      line    = lines[i];
      line_no = nums[i];
      n = $sscanf(line, "%d %s %s %s %s %s %s", bits, f[1], f[2], f[3], f[4], f[5], f[6]);
      if (n != 7 || !(bits inside {128, 192, 256})) begin
        jice_tb_log::error($sformatf("%s:%0d: not a vector line", path, line_no));
        ok = 1'b0;
        continue;
      end
      for (int k = 0; k < 6; k++) begin
        if (!jice_bytes::from_hex(f[k+1], b[k])) begin
          jice_tb_log::error($sformatf("%s:%0d: field %0d is not hexadecimal", path, line_no, k + 2
                             ));
          ok = 1'b0;
        end
      end
      if (b[0].size() * 8 != bits) begin
        jice_tb_log::error($sformatf(
                           "%s:%0d: %0d-byte key for AES-%0d", path, line_no, b[0].size(), bits));
        ok = 1'b0;
      end
      ks_bits.push_back(bits);
      key.push_back(b[0]);
      iv.push_back(b[1]);
      aad.push_back(b[2]);
      pt.push_back(b[3]);
      ct.push_back(b[4]);
      tag.push_back(b[5]);
    end
    if (ks_bits.size() == 0) begin
      jice_tb_log::error({"no vector in ", path});
      ok = 1'b0;
    end
    return ok;
  endfunction

endclass : jice_gcm_vectors
