// jice_kw_vectors: reader of the key-wrap vector file dv/tests/cases/keywrap_vectors.txt.
// Function: reads lines "name mode kek_bits kek blob result plaintext" (mode KW or KWP,
//           kek_bits 128, 192 or 256, hexadecimal byte strings with "-" for the empty one,
//           result pass or fail; '#' starts a comment line) into arrays; find() gives the
//           index of a case by name. A missing file, an unparsed line, a KEK of the wrong
//           length or a file without a case is an error: the test that needs it fails.
class jice_kw_vectors;

  string             name  [$];
  alg_e              alg   [$];
  key_size_e         kek_ks[$];
  logic      [255:0] kek   [$];
  bytes_t            blob  [$];
  bit                pass  [$];
  bytes_t            pt    [$];

  function int unsigned size();
    return name.size();
  endfunction

  // Index of the case of a name, or -1.
  function int find(string n);
    foreach (name[k]) if (name[k] == n) return k;
    return -1;
  endfunction

  // Returns 1 when the file was read whole with at least one case.
  function bit read(string path);
    string       lines   [$];
    int unsigned nums    [$];
    int          n;
    int          line_no;
    string       line;
    string       f       [7];
    int unsigned bits;
    bytes_t      kb;
    bytes_t      bb;
    bytes_t      pb;
    bit          ok;
    if (!jice_vec_lines::read(path, "key-wrap vector file", lines, nums)) return 1'b0;
    ok = 1'b1;
    foreach (lines[i]) begin
      line    = lines[i];
      line_no = nums[i];
      n = $sscanf(line, "%s %s %d %s %s %s %s", f[0], f[1], bits, f[3], f[4], f[5], f[6]);
      if (n != 7 || !(bits inside {128, 192, 256}) || !(f[1] inside {"KW", "KWP"}) ||
          !(f[5] inside {"pass", "fail"}) || !jice_bytes::from_hex(
              f[3], kb
          ) || !jice_bytes::from_hex(
              f[4], bb
          ) || !jice_bytes::from_hex(
              f[6], pb
          ) || kb.size() != bits / 8) begin
        jice_tb_log::error($sformatf("%s:%0d: not a key-wrap vector line", path, line_no));
        ok = 1'b0;
        continue;
      end
      name.push_back(f[0]);
      alg.push_back((f[1] == "KW") ? ALG_KW_IMPORT : ALG_KWP_IMPORT);
      kek_ks.push_back((bits == 128) ? KS_128 : (bits == 192) ? KS_192 : KS_256);
      kek.push_back(jice_bytes::to_key(kb));
      blob.push_back(bb);
      pass.push_back(f[5] == "pass");
      pt.push_back(pb);
    end
    if (name.size() == 0) begin
      jice_tb_log::error({"key-wrap vector file without a case: ", path});
      ok = 1'b0;
    end
    return ok;
  endfunction

endclass : jice_kw_vectors
