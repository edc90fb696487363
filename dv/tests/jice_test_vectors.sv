// jice_test_vectors: every vector of dv/tests/cases/gcm_vectors.txt (Python cryptography
//                    AESGCM and OpenSSL) whose key size the configuration supports, as
//                    look-aside jobs.
// Function: per vector an encryption (output and tag compared with the vector) and a
//           decryption of the vector's ciphertext and tag (status OK, the vector's plaintext),
//           both also against the reference model; IVs of up to 16 bytes inline or by pointer,
//           longer ones by pointer; some jobs through SG lists. Vectors run in batches of at
//           most NUM_CTX (16 at most), one context per vector, so a context is re-keyed only
//           when its jobs are done. Vectors of an unsupported key size are counted and
//           reported as not run. +vectors=<path> selects another file.
class jice_test_vectors extends jice_test_base;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  virtual task body();
    jice_gcm_vectors v;
    string           path;
    jice_job_spec    s;
    int unsigned     batch;
    int unsigned     slot;
    int unsigned     run_n;
    int unsigned     skip_n;
    key_size_e       ks;
    v = new();
    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/gcm_vectors.txt";
    if (!v.read(path)) return;
    env.irq_on();
    env.setup_queues(4, 6, 3, 6);
    batch  = (cfg.num_ctx < 16) ? cfg.num_ctx : 16;
    slot   = 0;
    run_n  = 0;
    skip_n = 0;
    foreach (v.ks_bits[i]) begin
      ks = jice_gcm_vectors::ks_of(v.ks_bits[i]);
      if (!cfg.ks_ok(ks)) begin
        skip_n++;
        continue;
      end
      if (slot == batch) begin
        env.wait_all();
        slot = 0;
      end
      env.install(slot, ks, jice_bytes::to_key(v.key[i]));
      for (int unsigned dir = 0; dir < 2; dir++) begin
        s           = new();
        s.label     = $sformatf("vector %0d %s", i + 1, (dir == 0) ? "enc" : "dec");
        s.qid       = $urandom_range(cfg.num_queues - 1, 0);
        s.ctx       = slot;
        s.iv        = v.iv[i];
        s.iv_inline = (v.iv[i].size() <= 16) && ($urandom_range(1, 0) == 1);
        s.aad       = v.aad[i];
        s.tag_len   = v.tag[i].size();
        s.has_exp   = 1'b1;
        if ($urandom_range(3, 0) == 0) begin
          s.aad_sg_n = $urandom_range(4, 1);
          s.src_sg_n = $urandom_range(4, 1);
          s.dst_sg_n = $urandom_range(4, 1);
        end
        if (dir == 0) begin
          s.dir     = DIR_ENC;
          s.pld     = v.pt[i];
          s.exp_out = v.ct[i];
          s.exp_tag = v.tag[i];
        end else begin
          s.dir     = DIR_DEC;
          s.pld     = v.ct[i];
          s.etag    = v.tag[i];
          s.exp_out = v.pt[i];
        end
        begin
          jice_job j;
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
        end
        run_n++;
      end
      slot++;
    end
    env.wait_all();
    jice_tb_log::info($sformatf(
                      {
                        "vectors: %0d jobs run from %0d vectors, %0d vectors not run (key size ",
                        "not in the configuration)"
                      },
                      run_n,
                      v.size(),
                      skip_n
                      ));
  endtask

endclass : jice_test_vectors
