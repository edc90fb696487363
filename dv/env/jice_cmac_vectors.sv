// jice_cmac_vectors: reader of the AES-CMAC vector files of dv/tests/cases.
// Function: read_lib() reads cmac_vectors.txt (the Python cryptography package), lines
//           "name key_bits key msg mac result" (result pass or fail); read_sp() reads
//           cmac_sp800_38b.txt (the examples of NIST SP 800-38B, appendix D), lines "name
//           key_bits key k1 k2 msg mac", each a pass case with its 16-byte MAC. Hexadecimal
//           byte strings, "-" the empty one; '#' starts a comment line. Both append to the
//           same arrays: name, key size, key field, message, MAC (4 to 16 bytes), pass. A
//           missing file, an unparsed line, a key of the wrong length or a file without a case
//           is an error: the test that needs it fails.
class jice_cmac_vectors;

  string             name[$];
  key_size_e         ks  [$];
  logic      [255:0] key [$];
  bytes_t            msg [$];
  bytes_t            mac [$];
  bit                pass[$];

  function int unsigned size();
    return name.size();
  endfunction

  static function key_size_e ks_of(int unsigned bits);
    return (bits == 128) ? KS_128 : (bits == 192) ? KS_192 : KS_256;
  endfunction

  function bit read_lib(string path);
    return read(path, 1'b0);
  endfunction

  function bit read_sp(string path);
    return read(path, 1'b1);
  endfunction

  // sp: the SP 800-38B format (with K1 and K2, every line a pass case).
  function bit read(string path, bit sp);
    string       lines   [$];
    int unsigned nums    [$];
    int          n;
    int          line_no;
    int unsigned n0;
    string       line;
    string       f       [7];
    int unsigned bits;
    bytes_t      kb;
    bytes_t      mb;
    bytes_t      tb;
    bytes_t      x;
    bit          ok;
    bit          lok;
    if (!jice_vec_lines::read(path, "CMAC vector file", lines, nums)) return 1'b0;
    n0 = name.size();
    ok = 1'b1;
    foreach (lines[i]) begin
      line    = lines[i];
      line_no = nums[i];
      if (sp) begin
        n = $sscanf(line, "%s %d %s %s %s %s %s", f[0], bits, f[2], f[3], f[4], f[5], f[6]);
        lok = (n == 7) && jice_bytes::from_hex(f[2], kb) && jice_bytes::from_hex(f[3], x) &&
            jice_bytes::from_hex(f[4], x) && jice_bytes::from_hex(f[5], mb) &&
            jice_bytes::from_hex(f[6], tb) && tb.size() == 16;
        f[5] = "pass";
      end else begin
        n = $sscanf(line, "%s %d %s %s %s %s", f[0], bits, f[2], f[3], f[4], f[5]);
        lok = (n == 6) && jice_bytes::from_hex(f[2], kb) && jice_bytes::from_hex(f[3], mb) &&
            jice_bytes::from_hex(f[4], tb) && (f[5] inside {"pass", "fail"});
      end
      lok = lok && (bits inside {128, 192, 256}) && kb.size() == bits / 8 && tb.size() >= 4 &&
          tb.size() <= 16;
      if (!lok) begin
        jice_tb_log::error($sformatf("%s:%0d: not a CMAC vector line", path, line_no));
        ok = 1'b0;
        continue;
      end
      name.push_back(f[0]);
      ks.push_back(ks_of(bits));
      key.push_back(jice_bytes::to_key(kb));
      msg.push_back(mb);
      mac.push_back(tb);
      pass.push_back(f[5] == "pass");
    end
    if (name.size() == n0) begin
      jice_tb_log::error({"CMAC vector file without a case: ", path});
      ok = 1'b0;
    end
    return ok;
  endfunction

endclass : jice_cmac_vectors
