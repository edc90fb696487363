// jice_test_cmac_base: base of the AES-CMAC tests ("Memory and record formats", "CMAC
//                      descriptor (ALG 1)"; "AES-CMAC in the chain unit").
// Function: require_cmac(): a CMAC test where the configuration has CMAC_EN = 0 fails
//           (it does not skip); CMAC contexts installed over the key-load port with usage
//           CMAC, handed out one by one as jice_test_import_base does; CMAC job specs built
//           by the job generator and each checked at its construction to be predicted with
//           the status the test intends (so a test cannot pass on a case it did not make);
//           an error injected at a given byte address (a rule over that byte's beat); the
//           CMAC vector files (+cmac_vectors=<path>, +cmac_sp800_38b=<path>).
class jice_test_cmac_base extends jice_test_import_base;

  jice_cmac_vectors lib;
  jice_cmac_vectors sp;
  int unsigned      n_cmac;
  int unsigned      q_used[int unsigned];
  jice_job          mine                 [$];  // the jobs submit_cmac() submitted

  function new(string n, jice_env e);
    super.new(n, e);
    n_cmac = 0;
  endfunction

  // 0, with an error, when the configuration builds no AES-CMAC.
  function bit require_cmac();
    if (!cfg.cmac_en) begin
      jice_tb_log::error(
          $sformatf("%s: CMAC_EN = 0 (%s builds no AES-CMAC): a CMAC test fails", name, cfg.name));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // A new context with a CMAC key of size ks (random when key is zero) and policy p.
  task new_cmac(key_size_e ks, output int unsigned c, input logic [255:0] key = '0,
                input policy_t p = jice_ctx_table::allow_all());
    c = take_ctx();
    install_cmac(c, ks, key, p);
  endtask

  // (Re)installs context c with a CMAC key; error unless DONE.
  task install_cmac(int unsigned c, key_size_e ks, logic [255:0] key = '0,
                    policy_t p = jice_ctx_table::allow_all());
    if (key == '0) key = jice_ctx_table::rand_key();
    env.install_pol(c, ks, key, p, 1'b0, '0, USE_CMAC);
    if (!env.ctxs.get(c).valid || env.ctxs.get(c).state.usage != USE_CMAC) begin
      jice_tb_log::error($sformatf("CMAC install on context %0d not answered DONE", c));
    end
  endtask

  // Builds a job, checks that the model predicts the intended status and submits it.
  function jice_job submit_cmac(jice_job_spec s, status_e intended, string label);
    jice_job j;
    s.label = label;
    j = env.gen.build(s);
    expect_pred(j, intended);
    env.submit(j);
    mine.push_back(j);
    n_cmac++;
    q_used[s.qid] = 1;
    return j;
  endfunction

  // n random CMAC jobs on context c (both directions, up to max_len bytes, random MAC
  // lengths and queues), each predicted OK.
  function void cmac_on(int unsigned c, int unsigned n, string label, int unsigned max_len = 200);
    jice_job_spec s;
    for (int unsigned k = 0; k < n; k++) begin
      s = env.gen.cmac_spec(
          rand_q(),
          c,
          (k % 2 == 0) ? DIR_ENC : DIR_DEC,
          $urandom_range(
              max_len, 0
          ),
          $urandom_range(
              16, 4)
      );
      void'(submit_cmac(s, ST_OK, label));
    end
  endfunction

  // A job still in a queue sequence (pending or in flight).
  function bit queued(jice_job j);
    foreach (env.q[k]) begin
      foreach (env.q[k].pending[i]) if (env.q[k].pending[i] == j) return 1'b1;
      foreach (env.q[k].inflight[i]) if (env.q[k].inflight[i] == j) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Waits until every job submit_cmac() submitted has completed or left its queue (a job a
  // flush dropped), while other jobs may keep running; error after max_cycles.
  task wait_mine(longint unsigned max_cycles = 2_000_000);
    longint unsigned t0;
    int unsigned     open;
    t0 = env.ctl.cycle;
    forever begin
      open = 0;
      foreach (mine[k]) if (!mine[k].completed && queued(mine[k])) open++;
      if (open == 0) break;
      if (env.ctl.cycle - t0 > max_cycles) begin
        jice_tb_log::error($sformatf(
                           "%0d CMAC jobs not completed after %0d cycles", open, max_cycles));
        break;
      end
      repeat (64) @(posedge env.ctl.clk);
    end
    mine = {};
  endtask

  // An injected read error on the beat of byte address a (a rule over that byte), then the
  // job predicted again.
  function void inject_at(jice_job j, phase_e ph, logic [1:0] resp, longint unsigned a,
                          string what);
    j.inj  = '{ph, resp};
    j.rule = env.axi.add_rule($sformatf("job %0d %s", j.id, what), 1'b0, a, a, resp, 1);
    env.gen.predict(j);
  endfunction

  // Fails unless every injected error of the jobs was answered by the memory.
  function void expect_answered(jice_job jobs[$]);
    foreach (jobs[k]) begin
      if (jobs[k].rule == null || jobs[k].rule.beat_hits == 0) begin
        jice_tb_log::error($sformatf("%s: the injected error was never answered", jobs[k].describe()
                           ));
      end
    end
  endfunction

  // The vector files.
  function void read_cmac_vectors();
    string path;
    lib = new();
    sp  = new();
    if (!$value$plusargs("cmac_vectors=%s", path)) path = "dv/tests/cases/cmac_vectors.txt";
    void'(lib.read_lib(path));
    if (!$value$plusargs("cmac_sp800_38b=%s", path)) path = "dv/tests/fixtures/cmac_sp800_38b.txt";
    void'(sp.read_sp(path));
  endfunction

  // Fails unless the scoreboard checked at least n CMAC jobs.
  function void expect_cmac_checked(int unsigned n);
    if (env.sb.n_cmac < longint'(n)) begin
      jice_tb_log::error($sformatf("%0d CMAC jobs checked, %0d expected", env.sb.n_cmac, n));
    end
  endfunction

endclass : jice_test_cmac_base
