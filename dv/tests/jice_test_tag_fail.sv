// jice_test_tag_fail: decryptions with a corrupted tag, ciphertext or AAD end with AUTH_FAIL
//                     and the plaintext written; good decryptions among them end OK.
// Function: random decryption jobs made by encrypting with the reference model first, one in
//           four left good and the others corrupted (a tag bit, a ciphertext bit, an AAD bit),
//           every tag length, with and without payload; the count of AUTH_FAIL completions
//           must equal the count of corrupted jobs.
class jice_test_tag_fail extends jice_test_base;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  virtual task body();
    jice_job_spec s;
    jice_job      j;
    int unsigned  n;
    int unsigned  bad;
    int unsigned  corrupt;
    bytes_t       pt;
    n = cfg.jobs_given ? cfg.jobs : 120;
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8);
    bad = 0;
    for (int unsigned k = 0; k < n; k++) begin
      s  = env.gen.rand_spec();
      pt = jice_job_gen::rand_bytes(jice_job_gen::rand_len(cfg.max_len));
      if (k % 10 == 0) pt = {};
      corrupt = (k % 4 == 0) ? 0 : 1 + (k % 3);
      env.gen.make_dec(s, pt, corrupt);
      s.label = $sformatf("decrypt, corruption %0d", corrupt);
      j = env.gen.build(s);
      if (j.refs[0].status != ((corrupt == 0) ? ST_OK : ST_AUTH_FAIL)) begin
        jice_tb_log::error(
            $sformatf("%s: the reference model predicts %s", j.describe(), j.refs[0].status.name()
            ));
      end
      if (corrupt != 0) bad++;
      while (env.outstanding() >= 48) repeat (16) @(posedge env.ctl.clk);
      env.submit(j);
    end
    env.wait_all();
    if (!env.sb.n_status.exists(
            int'(ST_AUTH_FAIL)
        ) || env.sb.n_status[int'(ST_AUTH_FAIL)] != longint'(bad)) begin
      jice_tb_log::error($sformatf(
                         "%0d AUTH_FAIL completions for %0d corrupted jobs",
                         env.sb.n_status.exists(
                             int'(ST_AUTH_FAIL)
                         ) ? env.sb.n_status[int'(ST_AUTH_FAIL)] : 0,
                         bad
                         ));
    end
  endtask

endclass : jice_test_tag_fail
