// Vector-file test of tb_model: every line of the generated vector file (Python cryptography
// AESGCM and OpenSSL libcrypto) runs through jice_gcm_ref. Line format, fields separated by
// blanks, hex byte strings, "-" for an empty string:
//   key_size key iv aad pt ct tag
// key_size is 128, 192 or 256; the tag length is the length of the tag field. Lines starting
// with '#' and blank lines are skipped. A file that cannot be opened, a line that does not
// parse, or a file without vectors fails the test.
function automatic void test_vector_file(string path);
  int fd;
  string line;
  string f[$];
  int unsigned n_vec;
  int unsigned n_line;
  int code;
  fd = $fopen(path, "r");
  check(fd != 0, {"vector file opens: ", path});
  if (fd == 0) return;
  n_vec  = 0;
  n_line = 0;
  while (!$feof(
      fd
  )) begin
    line = "";
    code = $fgets(line, fd);
    if (code == 0) break;
    n_line++;
    if (n_line > MAX_LINES) begin
      check(1'b0, $sformatf("vector file: more than %0d lines", MAX_LINES));
      break;
    end
    split_fields(line, f);
    if (f.size() == 0 || f[0][0] == "#") continue;
    if (run_vector(f, n_line)) n_vec++;
  end
  $fclose(fd);
  $display("tb_model: %0d vectors from %s", n_vec, path);
  check(n_vec > 0, "vector file holds vectors");
endfunction

// Splits a line at blanks, tabs and line ends.
function automatic void split_fields(string line, ref string f[$]);
  string cur;
  f   = {};
  cur = "";
  for (int k = 0; k < line.len(); k++) begin
    if (line[k] == 8'd32 || line[k] == 8'd9 || line[k] == 8'd10 || line[k] == 8'd13) begin
      if (cur.len() > 0) f.push_back(cur);
      cur = "";
    end else begin
      cur = {cur, string'(line[k])};
    end
  end
  if (cur.len() > 0) f.push_back(cur);
endfunction

// Runs one vector; returns 1 when the line parsed (the checks count the result).
function automatic bit run_vector(string f[$], int unsigned n_line);
  key_size_e ks;
  bytes_t key_b;
  bytes_t iv;
  bytes_t aad;
  bytes_t pt;
  bytes_t ct;
  bytes_t tag;
  bytes_t got_ct;
  bytes_t got_tag;
  bytes_t got_pt;
  bit parsed;
  bit ok;
  string where;
  where  = $sformatf("vector file line %0d", n_line);
  parsed = (f.size() == 7);
  if (parsed) begin
    case (f[0])
      "128":   ks = KS_128;
      "192":   ks = KS_192;
      "256":   ks = KS_256;
      default: parsed = 1'b0;
    endcase
  end
  parsed = parsed && jice_bytes::from_hex(f[1], key_b) && jice_bytes::from_hex(f[2], iv) &&
      jice_bytes::from_hex(f[3], aad) && jice_bytes::from_hex(f[4], pt) &&
      jice_bytes::from_hex(f[5], ct) && jice_bytes::from_hex(f[6], tag);
  parsed = parsed && (key_b.size() == 4 * jice_aes_ref::nk(ks)) && (iv.size() > 0) &&
      (tag.size() >= 4) && (tag.size() <= 16) && (ct.size() == pt.size());
  check(parsed, {where, ": parses"});
  if (!parsed) return 1'b0;
  jice_gcm_ref::encrypt(jice_bytes::to_key(key_b), ks, iv, aad, pt, tag.size(), got_ct, got_tag);
  check(jice_bytes::equal(got_ct, ct), {where, ": ciphertext"});
  check(jice_bytes::equal(got_tag, tag), {where, ": tag"});
  ok = jice_gcm_ref::decrypt(jice_bytes::to_key(key_b), ks, iv, aad, ct, tag, got_pt);
  check(ok, {where, ": decryption tag match"});
  check(jice_bytes::equal(got_pt, pt), {where, ": decrypted plaintext"});
  return 1'b1;
endfunction
