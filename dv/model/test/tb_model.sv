// tb_model: self-test of the reference model jice_model_pkg.
// Function: checks the model against published vectors and an independent implementation:
//           - FIPS-197, appendix C (C.1, C.2, C.3): AES-128, AES-192, AES-256 example vectors,
//             cipher and inverse cipher; appendix A: the last words of the key expansions as
//             inverse-cipher keys;
//           - AES key wrap (NIST SP 800-38F, KW and KWP): the published examples of RFC 3394
//             and RFC 5649 and every case of dv/tests/cases/keywrap_vectors.txt (Python
//             cryptography package, +keywrap_vectors=<path>), pass and fail;
//           - "The Galois/Counter Mode of Operation (GCM)", McGrew and Viega, appendix B:
//             test cases 1 to 18 (96-bit, 64-bit and 480-bit IVs, all three key sizes), with
//             H and GHASH(H, A, C) where that appendix lists them;
//           - the q-way modified Horner GHASH against the serial GHASH, q = 1..4;
//           - every vector of dv/tests/cases/gcm_vectors.txt (Python cryptography AESGCM and
//             OpenSSL libcrypto, +vectors=<path>) and every frame of dv/tests/cases/
//             macsec_vectors.txt and macsec_xpn_vectors.txt (scapy's MACsec layer,
//             +macsec_vectors=<path>, +macsec_xpn_vectors=<path>);
//           - IEEE Std 802.1AE-2018, annex C (MACsec test vectors) through jice_macsec_ref;
//           - extended packet numbers: IV, PN recovery, exhaustion and threshold cases whose
//             expected values are worked out beside them;
//           - the memory model, the look-aside job semantics and the inline frame checks
//             (directed cases, expected bytes from the published vectors above);
//           - AES-XTS (IEEE Std 1619-2018): the annex B vectors of dv/tests/fixtures/
//             xts_ieee1619.txt (+xts_ieee=<path>) and every vector of dv/tests/cases/
//             xts_vectors.txt (Python cryptography package, +xts_vectors=<path>), both
//             directions; alpha and tweak increments worked out by hand; the XTS job
//             semantics (checks at dispatch, usage and policy, errors, SG lists) and the
//             key-load port's refusal of XTS-AES-192 and of Key1 = Key2;
//           - AES-CMAC (NIST SP 800-38B): the examples of its appendix D (dv/tests/fixtures/
//             cmac_sp800_38b.txt, +cmac_sp800_38b=<path>), every case of dv/tests/cases/
//             cmac_vectors.txt (Python cryptography package, +cmac_vectors=<path>), and the
//             CMAC job semantics (checks at dispatch, usage and policy, SG lists, read and
//             write errors, generate and verify);
//           - key import (ALG 3 and 4): the published wraps and every case of the key-wrap
//             vector file as import blobs, every import check at dispatch, the KEK's usage
//             and policy, the blob read errors, the installed target, and the usage rule of
//             GCM jobs.
//           Prints TEST PASSED only when every check ran and passed; a missing or unparsed
//           vector file fails. Iteration watchdogs (checks, vector-file lines) and a time
//           watchdog end a run that hangs.
// Latency:  none (untimed checks in an initial block).
// Handshakes: none.
module tb_model;
  import jice_pkg::*;
  import jice_model_pkg::*;

  // Watchdogs: the checks run in zero simulated time, so a run that loops is caught by the
  // iteration limits (checks made, vector-file lines read); the time limit covers timed code.
  localparam time WATCHDOG = 1s;
  localparam int unsigned MAX_CHECKS = 1_000_000;
  localparam int unsigned MAX_LINES = 100_000;

  int unsigned n_checks = 0;
  int unsigned n_errors = 0;

  function automatic void check(bit ok, string what);
    n_checks++;
    if (!ok) begin
      n_errors++;
      $display("FAIL: %s", what);
    end
    if (n_checks > MAX_CHECKS) begin
      $display("FAIL: iteration watchdog: more than %0d checks", MAX_CHECKS);
      $display("TEST FAILED");
      $fatal(1, "iteration watchdog");
    end
  endfunction

  function automatic bytes_t hx(string s);
    bytes_t b;
    if (!jice_bytes::from_hex(s, b)) begin
      n_errors++;
      $display("FAIL: bad hex literal in the bench: %s", s);
    end
    return b;
  endfunction

  function automatic logic [127:0] hblk(string s);
    return jice_bytes::to_blk(hx(s), 0);
  endfunction

  `include "tb_model_aes.svh"
  `include "tb_model_keywrap.svh"
  `include "tb_model_gcm.svh"
  `include "tb_model_vectors.svh"
  `include "tb_model_mem.svh"
  `include "tb_model_macsec.svh"
  `include "tb_model_scapy.svh"
  `include "tb_model_xpn.svh"
  `include "tb_model_scapy_xpn.svh"
  `include "tb_model_job.svh"
  `include "tb_model_import.svh"
  `include "tb_model_xts.svh"
  `include "tb_model_cmac.svh"

  initial begin : watchdog
    #(WATCHDOG);
    $display("FAIL: watchdog expired after %0t", WATCHDOG);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  initial begin : main
    string vec_path;
    string ms_path;
    string xpn_path;
    string kw_path;
    string xts_ieee_path;
    string xts_vec_path;
    string cmac_path;
    string sp38b_path;
    if (!$value$plusargs("vectors=%s", vec_path)) vec_path = "dv/tests/cases/gcm_vectors.txt";
    if (!$value$plusargs("macsec_vectors=%s", ms_path)) begin
      ms_path = "dv/tests/cases/macsec_vectors.txt";
    end
    if (!$value$plusargs("macsec_xpn_vectors=%s", xpn_path)) begin
      xpn_path = "dv/tests/cases/macsec_xpn_vectors.txt";
    end
    if (!$value$plusargs("keywrap_vectors=%s", kw_path)) begin
      kw_path = "dv/tests/cases/keywrap_vectors.txt";
    end
    if (!$value$plusargs("xts_ieee=%s", xts_ieee_path)) begin
      xts_ieee_path = "dv/tests/fixtures/xts_ieee1619.txt";
    end
    if (!$value$plusargs("xts_vectors=%s", xts_vec_path)) begin
      xts_vec_path = "dv/tests/cases/xts_vectors.txt";
    end
    if (!$value$plusargs("cmac_vectors=%s", cmac_path)) begin
      cmac_path = "dv/tests/cases/cmac_vectors.txt";
    end
    if (!$value$plusargs("cmac_sp800_38b=%s", sp38b_path)) begin
      sp38b_path = "dv/tests/fixtures/cmac_sp800_38b.txt";
    end
    #1;
    test_aes_fips197();
    test_aes_inverse();
    test_keywrap_published();
    test_keywrap_file(kw_path);
    test_gcm_spec();
    test_ghash_qway();
    test_mem_model();
    test_job_ref();
    test_import_directed();
    test_import_file(kw_path);
    test_xts(xts_ieee_path, xts_vec_path);
    test_cmac_dbl();
    test_cmac_sp800_38b(sp38b_path);
    test_cmac_file(cmac_path);
    test_cmac_job();
    test_macsec_ref();
    test_xpn_ref();
    test_vector_file(vec_path);
    test_scapy_file(ms_path);
    test_scapy_xpn_file(xpn_path);
    $display("tb_model: %0d checks, %0d errors", n_checks, n_errors);
    if (n_errors == 0 && n_checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule : tb_model
