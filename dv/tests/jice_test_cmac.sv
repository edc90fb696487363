// jice_test_cmac: AES-CMAC generate and verify against the published and the independent
//                 vectors and the reference model ("Memory and record formats", "CMAC
//                 descriptor (ALG 1)"; "AES-CMAC in the chain unit").
// Function: 1. the examples of NIST SP 800-38B, appendix D (dv/tests/fixtures/cmac_sp800_38b.txt)
//              of every key size of the configuration (a size it leaves out is named in the
//              log): generate with TAG_LEN 16, 4 and a random length, each MAC compared with
//              the example's leading bytes; verify with the example's MAC (OK) and with a bit
//              of it flipped (AUTH_FAIL);
//           2. every case of dv/tests/cases/cmac_vectors.txt (the Python cryptography package)
//              whose key size the configuration has: a pass case as a generate (the MAC
//              compared with the vector's) and a verify (OK), a fail case as a verify
//              (AUTH_FAIL); contexts installed in batches, a context never reinstalled while
//              a job of it is outstanding;
//           3. random messages of 0 .. 9 KiB: every residue of the length modulo 16 under
//              every key size of the configuration in both directions, every MAC length
//              4 .. 16 in turn, a tenth of the verifies with a wrong MAC, a third of the
//              sources as SG lists (with zero-length entries and junk address bits);
//           jobs on every queue in turn, random ring sizes and coalescing. Every job is
//           checked against the model (completion record, MAC bytes at DSTPTR on generate,
//           no byte written on verify) and the vectors. Fails when the configuration builds
//           no CMAC (CMAC_EN 0), when a queue got no CMAC job, or when fewer jobs were checked than
//           submitted.
class jice_test_cmac extends jice_test_cmac_base;

  int unsigned next_q;

  function new(string n, jice_env e);
    super.new(n, e);
    next_q = 0;
  endfunction

  function int unsigned turn_q();
    next_q = (next_q + 1) % cfg.num_queues;
    return next_q;
  endfunction

  // A spec of a given message, MAC length and expected MAC on context c.
  function jice_job_spec vec_spec(int unsigned c, dir_e d, bytes_t msg, bytes_t mac, status_e st);
    jice_job_spec s;
    s            = env.gen.cmac_spec(turn_q(), c, d, 0, mac.size());
    s.pld        = msg;
    s.tag_len    = mac.size();
    s.has_exp    = 1'b1;
    s.exp_status = st;
    if (d == DIR_DEC) s.etag = mac;
    else s.exp_tag = mac;
    if ($urandom_range(2, 0) == 0) s.src_sg_n = $urandom_range(4, 1);
    s.align = ($urandom_range(1, 0) == 1) ? 0 : 16;
    return s;
  endfunction

  task sp_examples();
    int unsigned c;
    bytes_t      t;
    int unsigned tl;
    int unsigned bi;
    int unsigned ctx_of[int unsigned];
    foreach (sp.name[k]) begin
      if (!cfg.ks_ok(sp.ks[k])) begin
        jice_tb_log::info(
            $sformatf(
            "SP 800-38B %s: AES-%s not in %s, not run", sp.name[k], ks_name(sp.ks[k]), cfg.name));
        continue;
      end
      // One context per key size: the examples of a size share their key.
      if (!ctx_of.exists(int'(sp.ks[k]))) begin
        new_cmac(sp.ks[k], c, sp.key[k]);
        ctx_of[int'(sp.ks[k])] = c;
      end
      c  = ctx_of[int'(sp.ks[k])];
      tl = $urandom_range(15, 5);
      void'(submit_cmac(
          vec_spec(
              c, DIR_ENC, sp.msg[k], sp.mac[k], ST_OK
          ),
          ST_OK,
          {
            "SP 800-38B generate ", sp.name[k]
          }
      ));
      void'(submit_cmac(
          vec_spec(
              c, DIR_ENC, sp.msg[k], jice_bytes::head(sp.mac[k], 4), ST_OK
          ),
          ST_OK,
          {
            "SP 800-38B generate, MAC of 4 bytes, ", sp.name[k]
          }
      ));
      void'(submit_cmac(
          vec_spec(
              c, DIR_ENC, sp.msg[k], jice_bytes::head(sp.mac[k], tl), ST_OK
          ),
          ST_OK,
          $sformatf(
              "SP 800-38B generate, MAC of %0d bytes, %s", tl, sp.name[k])
      ));
      void'(submit_cmac(
          vec_spec(
              c, DIR_DEC, sp.msg[k], sp.mac[k], ST_OK
          ),
          ST_OK,
          {
            "SP 800-38B verify ", sp.name[k]
          }
      ));
      t  = jice_bytes::head(sp.mac[k], tl);
      bi = $urandom_range(tl - 1, 0);
      t[bi] ^= 8'(1 << $urandom_range(7, 0));
      void'(submit_cmac(
          vec_spec(
              c, DIR_DEC, sp.msg[k], t, ST_AUTH_FAIL
          ),
          ST_AUTH_FAIL,
          {
            "SP 800-38B verify, MAC bit flipped, ", sp.name[k]
          }
      ));
    end
    env.wait_all();
  endtask

  task lib_vectors();
    int unsigned batch;
    int unsigned pool[$];
    int unsigned c;
    int unsigned k;
    int unsigned n_run;
    int unsigned n_skip;
    batch = (cfg.num_ctx > 24) ? 16 : cfg.num_ctx - 8;
    for (int unsigned i = 0; i < batch; i++) pool.push_back(take_ctx());
    k      = 0;
    n_run  = 0;
    n_skip = 0;
    while (k < lib.size()) begin
      for (int unsigned i = 0; i < batch && k < lib.size(); k++) begin
        if (!cfg.ks_ok(lib.ks[k])) begin
          n_skip++;
          continue;
        end
        c = pool[i++];
        install_cmac(c, lib.ks[k], lib.key[k]);
        if (lib.pass[k]) begin
          void'(submit_cmac(
              vec_spec(
                  c, DIR_ENC, lib.msg[k], lib.mac[k], ST_OK
              ),
              ST_OK,
              {
                "vector generate ", lib.name[k]
              }
          ));
          void'(submit_cmac(
              vec_spec(
                  c, DIR_DEC, lib.msg[k], lib.mac[k], ST_OK
              ),
              ST_OK,
              {
                "vector verify ", lib.name[k]
              }
          ));
        end else begin
          void'(submit_cmac(
              vec_spec(
                  c, DIR_DEC, lib.msg[k], lib.mac[k], ST_AUTH_FAIL
              ),
              ST_AUTH_FAIL,
              {
                "vector verify (fail) ", lib.name[k]
              }
          ));
        end
        n_run++;
      end
      env.wait_all();
    end
    jice_tb_log::info(
        $sformatf(
        "cryptography vectors: %0d run, %0d of a key size %s leaves out", n_run, n_skip, cfg.name));
    if (n_run == 0) jice_tb_log::error("no cryptography CMAC vector ran");
  endtask

  task random_jobs();
    key_size_e    ks_l[$];
    int unsigned  cl  [$];
    int unsigned  c;
    int unsigned  n;
    int unsigned  tl;
    dir_e         d;
    jice_job_spec s;
    sizes(ks_l);
    foreach (ks_l[i]) begin
      new_cmac(ks_l[i], c);
      cl.push_back(c);
    end
    tl = 4;
    for (int unsigned r = 0; r < 16; r++) begin
      foreach (ks_l[i]) begin
        for (int di = 0; di < 2; di++) begin
          // Short messages (0..8 blocks) for half of the jobs, long ones up to 9 KiB.
          if ($urandom_range(1, 0) == 0) n = 16 * $urandom_range(8, 0) + r;
          else n = 16 * $urandom_range(575, 0) + r;
          d = (di == 0) ? DIR_ENC : DIR_DEC;
          s = env.gen.cmac_spec(turn_q(), cl[i], d, n, tl,
                                (d == DIR_DEC && $urandom_range(9, 0) == 0) ? 1 : 0);
          if ($urandom_range(2, 0) == 0) begin
            s.src_sg_n  = $urandom_range(6, 1);
            s.junk_high = ($urandom_range(3, 0) == 0);
          end
          s.irq = 1'($urandom_range(1, 0));
          void'(submit_cmac(
              s,
              (s.dir == DIR_DEC && !jice_bytes::equal(
                  s.etag, jice_cmac_ref::mac(env.ctxs.get(cl[i]).key, ks_l[i], s.pld, tl)
              )) ? ST_AUTH_FAIL : ST_OK,
              $sformatf(
                  "random, residue %0d, AES-%s", r, ks_name(ks_l[i]))
          ));
          tl = (tl == 16) ? 4 : tl + 1;
        end
      end
      while (env.outstanding() > 24) repeat (64) @(posedge env.ctl.clk);
    end
    env.wait_all();
  endtask

  virtual task body();
    if (!require_cmac()) return;
    bringup(2);
    keep_valid();
    random_coalescing();
    read_cmac_vectors();
    env.phase_name = "cmac: SP 800-38B examples";
    sp_examples();
    env.phase_name = "cmac: cryptography vectors";
    lib_vectors();
    env.phase_name = "cmac: random messages";
    random_jobs();
    env.wait_all();
    expect_cmac_checked(n_cmac);
    for (int unsigned q = 0; q < cfg.num_queues; q++) begin
      if (!q_used.exists(q)) jice_tb_log::error($sformatf("queue %0d got no CMAC job", q));
    end
    jice_tb_log::info($sformatf("%0d CMAC jobs", n_cmac));
  endtask

endclass : jice_test_cmac
