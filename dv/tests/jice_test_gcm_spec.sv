// jice_test_gcm_spec: the test cases of "The Galois/Counter Mode of Operation (GCM)", McGrew
//                     and Viega, appendix B (dv/tests/fixtures/gcm_spec_cases.txt, typed in), as
//                     look-aside jobs.
// Function: every case whose key size the configuration supports, on its own context:
//           encryption with the full tag, encryption with a truncated tag through SG lists,
//           and decryption of the published ciphertext and tag (status OK, the published
//           plaintext). Outputs are compared with the published values and with the reference
//           model. Cases of an unsupported key size are counted and reported as not run.
//           +spec_cases=<path> selects another file.
class jice_test_gcm_spec extends jice_test_base;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  virtual task body();
    jice_gcm_vectors v;
    string           path;
    jice_job_spec    s;
    jice_job         j;
    int unsigned     run_n;
    int unsigned     skip_n;
    int unsigned     c;
    key_size_e       ks;
    v = new();
    if (!$value$plusargs("spec_cases=%s", path)) path = "dv/tests/fixtures/gcm_spec_cases.txt";
    if (!v.read(path)) return;
    if (v.size() != 18) jice_tb_log::error($sformatf("%s: %0d cases, expected 18", path, v.size()));
    env.irq_on();
    env.setup_queues();
    run_n  = 0;
    skip_n = 0;
    foreach (v.ks_bits[i]) begin
      ks = jice_gcm_vectors::ks_of(v.ks_bits[i]);
      if (!cfg.ks_ok(ks)) begin
        skip_n++;
        continue;
      end
      c = i % cfg.num_ctx;
      env.install(c, ks, jice_bytes::to_key(v.key[i]));
      for (int unsigned variant = 0; variant < 3; variant++) begin
        s           = new();
        s.label     = $sformatf("GCM test case %0d/%0d", i + 1, variant);
        s.qid       = (i + variant) % cfg.num_queues;
        s.ctx       = c;
        s.iv        = v.iv[i];
        s.iv_inline = (v.iv[i].size() <= 16) && (variant != 1);
        s.aad       = v.aad[i];
        s.has_exp   = 1'b1;
        if (variant < 2) begin
          s.dir     = DIR_ENC;
          s.pld     = v.pt[i];
          s.tag_len = (variant == 0) ? 16 : jice_job_gen::rand_tag_len();
          s.exp_out = v.ct[i];
          s.exp_tag = jice_bytes::head(v.tag[i], s.tag_len);
          if (variant == 1) begin
            s.aad_sg_n = 3;
            s.src_sg_n = 2;
            s.dst_sg_n = 3;
          end
        end else begin
          s.dir     = DIR_DEC;
          s.pld     = v.ct[i];
          s.etag    = v.tag[i];
          s.tag_len = 16;
          s.exp_out = v.pt[i];
        end
        j = env.gen.build(s);
        if (j.refs[0].status != ST_OK) begin
          jice_tb_log::error($sformatf(
                             "%s: the reference model predicts %s (%s)",
                             s.label,
                             j.refs[0].status.name(),
                             j.refs[0].reason
                             ));
        end
        env.submit(j);
        run_n++;
      end
    end
    env.wait_all();
    jice_tb_log::info($sformatf(
                      {
                        "GCM specification cases: %0d jobs run, %0d cases not run (key size not ",
                        "in the configuration)"
                      },
                      run_n,
                      skip_n
                      ));
  endtask

endclass : jice_test_gcm_spec
