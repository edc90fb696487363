// jice_test_cmac_rekey: key rotation and zeroize of AES-CMAC contexts under traffic ("Context
//                       store, key-load port and H-power unit", "Install of context c",
//                       "Zeroize of context c" and "Key import install"; "Memory and record
//                       formats", "CMAC descriptor (ALG 1)", during the job).
// Function: GCM jobs and CMAC jobs of other contexts run on every queue throughout. Rounds:
//           1. install: CMAC jobs of context T (long and short messages, both directions, on
//              every queue) queued before a key-load INSTALL of a new CMAC key of a random
//              size, more rung while the install waits for their drain, more after its
//              response. Each job is predicted under both keys (a verify's expected MAC made
//              under one of them, so its status shows the key) and must match one entirely,
//              by these rules: a job completed before the install was accepted used the old
//              key; a job rung after the acceptance used the new key (held, then run with it);
//              per queue, in ring order, no job uses the old key after one used the new key;
//              the jobs rung after the response have the new key as their only candidate;
//           2. import: a key import (KW or KWP) of a new CMAC key into context U under a KEK:
//              on the import's queue, jobs of U queued before it in ring order have the old
//              key as their only candidate and jobs queued after it the imported key only
//              (the scheduler holds them until the import's slot is released); jobs of U on
//              the other queues while the import runs may use either key, in ring order per
//              queue; after the completion the context table holds the imported key;
//           3. zeroize: CMAC jobs of a context on every queue (long messages among them) and a
//              ZEROIZE once one of them is under way, more jobs rung while it runs and after
//              it: a job completed before the acceptance ends clean under the old key; a job
//              rung after the acceptance ends CTX_INVALID at dispatch (phase DISPATCH); every
//              other one ends clean, CTX_INVALID with phase NONE and no MAC written (its chain
//              killed), or CTX_INVALID at dispatch; the context is then installed again (by
//              key-load for T, by a key import for U) and its jobs use the new key.
//           Fails when the configuration builds no CMAC (CMAC_EN 0), when a rule is broken,
//           when no job was rung during an install's drain, no job of an install ran under
//           the new key after being queued behind it, no job was drained under the old key
//           after the acceptance, no zeroize ended a job CTX_INVALID, or when fewer jobs were
//           checked than submitted.
class jice_test_cmac_rekey extends jice_test_cmac_base;

  bit               bg_stop;
  int unsigned      bg_gcm                                                                [$];
  int unsigned      bg_cm;
  int unsigned      n_bg;
  // Totals over the rounds
  int unsigned      n_before_old;  // completed before the acceptance (old key)
  int unsigned      n_drained_old;  // completed after the acceptance with the old key
  int unsigned      n_rung_new;  // rung between the acceptance and the response (new key)
  int unsigned      n_after_new;  // rung after the response (new key only)
  int unsigned      n_imp_pre;
  int unsigned      n_imp_post;
  int unsigned      n_imp_either;
  int unsigned      n_zero_clean;
  int unsigned      n_zero_kill;
  int unsigned      n_zero_disp;
  int unsigned      n_read_old;  // message read before an install's acceptance (old key)
  int unsigned      n_queued_old;  // queued before it, read after it: old key
  int unsigned      n_queued_new;  // queued before it, read after it: new key
  // Per job of a round: a watch over the first byte of its source, whose first burst tells
  // when the job's reads began (after its context read and chain open).
  jice_axi_err_rule watch[int unsigned];

  function new(string n, jice_env e);
    super.new(n, e);
    n_bg          = 0;
    n_before_old  = 0;
    n_drained_old = 0;
    n_rung_new    = 0;
    n_after_new   = 0;
    n_imp_pre     = 0;
    n_imp_post    = 0;
    n_imp_either  = 0;
    n_zero_clean  = 0;
    n_zero_kill   = 0;
    n_zero_disp   = 0;
    n_read_old    = 0;
    n_queued_old  = 0;
    n_queued_new  = 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Background traffic: GCM jobs and CMAC jobs of other contexts
  // ---------------------------------------------------------------------------------------
  task background();
    jice_job_spec s;
    jice_job      j;
    int unsigned  k;
    k = 0;
    while (!bg_stop) begin
      if (env.outstanding() < 20) begin
        if (k % 2 == 0) begin
          s = gcm_spec(
              bg_gcm[$urandom_range(
                  bg_gcm.size()-1, 0
              )],
              dir_e'($urandom_range(
                  1, 0
              )),
              "background GCM job"
          );
        end else begin
          s = env.gen.cmac_spec(
              rand_q(),
              bg_cm,
              dir_e'($urandom_range(
                  1, 0
              )),
              $urandom_range(
                  300, 0
              ),
              $urandom_range(
                  16, 4)
          );
          s.label = "background CMAC job";
        end
        j = env.gen.build(s);
        if (j.refs[0].status != ST_OK) begin
          jice_tb_log::error(
              $sformatf("test construction: %s predicted %s", j.describe(), j.refs[0].status.name()
              ));
        end
        env.submit(j);
        n_bg++;
        k++;
      end else begin
        repeat (16) @(posedge env.ctl.clk);
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Jobs of a context being rekeyed
  // ---------------------------------------------------------------------------------------
  static function jice_ctx_info_t cmac_info(key_size_e ks, logic [255:0] k);
    jice_ctx_info_t x;
    x                = jice_ctx_table::none();
    x.valid          = 1'b1;
    x.key            = jice_ctx_table::mask_key(k, ks);
    x.state.key_size = ks;
    x.state.policy   = jice_ctx_table::allow_all();
    x.state.has_key  = 1'b1;
    x.state.usage    = USE_CMAC;
    return x;
  endfunction

  // A message length: a long one (1 .. 2 KiB) in a third of the jobs when long_ok, else
  // 0 .. 200 bytes.
  static function int unsigned msg_len(bit long_ok);
    if (long_ok && $urandom_range(2, 0) == 0) return 1024 + $urandom_range(1024, 0);
    return $urandom_range(200, 0);
  endfunction

  // A CMAC job of context c on queue q predicted under each of cands (in that order); a
  // verify's expected MAC is made under mk, so the candidates' predictions differ in the
  // status (verify) or in the MAC bytes (generate). kill_ok: the old candidate (index 0) may
  // end killed by a zeroize in flight. Each candidate's tag is its key: 0 the key before the
  // round's command, 1 the one after it; first_key is the first candidate's.
  function jice_job cm_job(int unsigned c, int unsigned q, dir_e d, int unsigned n,
                           jice_ctx_info_t mk, jice_ctx_info_t cands[$], string label,
                           bit kill_ok = 1'b0, int first_key = 0);
    jice_job_spec s;
    jice_job      j;
    s = env.gen.cmac_spec(q, c, d, n, $urandom_range(16, 4));
    if (d == DIR_DEC) s.etag = jice_cmac_ref::mac(mk.key, mk.state.key_size, s.pld, s.tag_len);
    s.label = label;
    j = env.gen.build(s);
    j.cands = cands;
    j.cand_tag = {};
    foreach (cands[k]) j.cand_tag.push_back(first_key + k);
    env.gen.predict(j);
    if (j.src_segs.size() > 0 && (s.pld.size() > 0 || d == DIR_DEC)) begin
      longint unsigned a;
      a = jice_env::seg_addr(j.src_segs, 0);
      watch[j.id] = env.axi.add_rule($sformatf("job %0d first source byte (watch)", j.id), 1'b0, a,
                                     a, AXI_OKAY, 0);
    end
    if (kill_ok) j.refs[0].allow_kill();
    if (cands.size() == 2 && cands[0].valid && cands[1].valid) begin
      if (d == DIR_DEC && j.refs[0].status == j.refs[1].status) begin
        jice_tb_log::error({"test construction: both keys give one verify status for ", j.describe()
                           });
      end
      if (d == DIR_ENC && jice_bytes::equal(
              jice_cmac_ref::mac(
                  cands[0].key, cands[0].state.key_size, s.pld, s.tag_len
              ),
              jice_cmac_ref::mac(
                  cands[1].key, cands[1].state.key_size, s.pld, s.tag_len)
          )) begin
        jice_tb_log::error({"test construction: both keys give one MAC for ", j.describe()});
      end
    end
    env.submit(j);
    mine.push_back(j);
    n_cmac++;
    return j;
  endfunction

  // The job's source reads began before cycle t: its context was read and its chain opened
  // before t (two cycles of margin between the agents' cycle counts).
  function bit read_before(jice_job j, longint unsigned t);
    return watch.exists(j.id) && watch[j.id].hits > 0 && watch[j.id].first_hit_cycle + 2 < t;
  endfunction

  // Waits until a job of l with a message of 1 KiB or more has begun its reads and is not
  // completed; error after 300,000 cycles.
  task wait_reading(jice_job l[$]);
    longint unsigned t0;
    bit              go;
    t0 = env.ctl.cycle;
    go = 1'b0;
    while (!go) begin
      foreach (l[k]) begin
        if (l[k].spec.pld.size() >= 1024 && !l[k].completed && watch.exists(
                l[k].id
            ) && watch[l[k].id].hits > 0)
          go = 1'b1;
      end
      if (env.ctl.cycle - t0 > 300_000) begin
        jice_tb_log::error("no long CMAC message of the round began its reads");
        break;
      end
      @(posedge env.ctl.clk);
    end
  endtask

  function void drop_watch();
    foreach (watch[k]) env.axi.remove_rule(watch[k]);
    watch.delete();
  endfunction

  function jice_ctx_info_t either(jice_ctx_info_t a, jice_ctx_info_t b);
    return ($urandom_range(1, 0) == 1) ? a : b;
  endfunction

  // The key a matched job used: 0 the one before the round's command, 1 the one after it.
  static function int key_of(jice_job j);
    return j.cand_tag[j.matched];
  endfunction

  // Per queue in ring order: once a job used the new key (1), none uses the old one (0).
  function void check_ring_order(jice_job l[$], string what);
    bit seen_new[int unsigned];
    l.sort() with (item.cr_seq);
    foreach (l[k]) begin
      if (!l[k].completed || l[k].matched < 0) continue;
      if (key_of(l[k]) == 1) seen_new[l[k].qid()] = 1'b1;
      else if (seen_new.exists(l[k].qid())) begin
        jice_tb_log::error($sformatf(
                           "%s: %s: the old key after a job of queue %0d used the new one",
                           what,
                           l[k].describe(),
                           l[k].qid()
                           ));
      end
    end
  endfunction

  // Every job of l completed and matched (the scoreboard reports the mismatches).
  function void expect_done(jice_job l[$], string what);
    foreach (l[k]) begin
      if (!l[k].completed)
        jice_tb_log::error($sformatf("%s: %s not completed", what, l[k].describe()));
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // 1. Install
  // ---------------------------------------------------------------------------------------
  task install_round(int unsigned r, int unsigned t);
    jice_ctx_info_t          old;
    jice_ctx_info_t          nw;
    jice_job                 jl     [$];
    jice_job                 j;
    key_size_e               ks;
    logic            [255:0] key;
    krsp_e                   st;
    longint unsigned         acc;
    bit                      done_i;
    string                   what;
    what = $sformatf("install round %0d", r);
    old  = env.ctxs.get(t);
    ks   = cfg.rand_ks();
    key  = jice_ctx_table::rand_key();
    nw   = cmac_info(ks, key);
    // Two short jobs that complete before the install, then jobs on every queue.
    for (int k = 0; k < 2; k++) begin
      jl.push_back(cm_job(
                   t,
                   rand_q(),
                   dir_e'(k),
                   msg_len(
                       0
                   ),
                   either(
                       old, nw
                   ),
                   '{old, nw},
                   "CMAC job of T long before the install"
                   ));
    end
    foreach (jl[k]) while (!jl[k].completed) @(posedge env.ctl.clk);
    for (int unsigned k = 0; k < 3 * cfg.num_queues && k < 16; k++) begin
      jl.push_back(cm_job(
                   t,
                   k % cfg.num_queues,
                   dir_e'(k % 2),
                   (k < 2) ? 1024 + $urandom_range(
                       1024, 0
                   ) : msg_len(
                       1
                   ),
                   either(
                       old, nw
                   ),
                   '{old, nw},
                   "CMAC job of T queued before the install"
                   ));
    end
    // The install while a long message of T is being read (its chain open).
    wait_reading(jl);
    repeat ($urandom_range(300, 0)) @(posedge env.ctl.clk);
    done_i = 1'b0;
    fork
      begin
        env.key.run_cmd(KCMD_INSTALL, t, ks, key, jice_ctx_table::allow_all(), st, acc, 1'b0, '0,
                        USE_CMAC);
        env.cov.sample_key(KCMD_INSTALL, st);
        done_i = 1'b1;
      end
    join_none
    // Jobs rung while the install is in progress (from its drain on).
    for (int k = 0; k < 10 && !done_i; k++) begin
      repeat ($urandom_range(300, 60)) @(posedge env.ctl.clk);
      if (done_i) break;
      jl.push_back(cm_job(
                   t,
                   rand_q(),
                   dir_e'(k % 2),
                   msg_len(
                       0
                   ),
                   either(
                       old, nw
                   ),
                   '{old, nw},
                   "CMAC job of T rung during the install"
                   ));
    end
    while (!done_i) @(posedge env.ctl.clk);
    if (st != KRSP_DONE) begin
      jice_tb_log::error($sformatf("%s: install answered %s", what, st.name()));
      return;
    end
    env.ctxs.installed(t, ks, key, jice_ctx_table::allow_all(), 1'b0, '0, USE_CMAC);
    for (int k = 0; k < 4; k++) begin
      jl.push_back(cm_job(
                   t,
                   rand_q(),
                   dir_e'(k % 2),
                   msg_len(
                       0
                   ),
                   either(
                       old, nw
                   ),
                   '{nw},
                   "CMAC job of T after the install",
                   1'b0,
                   1
                   ));
    end
    wait_mine();
    expect_done(jl, what);
    foreach (jl[k]) begin
      j = jl[k];
      if (!j.completed || j.matched < 0) continue;
      if (read_before(j, acc)) begin
        n_read_old++;
        if (j.done_cycle > acc && key_of(j) == 0) n_drained_old++;
        if (key_of(j) != 0) begin
          jice_tb_log::error($sformatf(
                             {
                               "%s: %s read its message from %0d, before the install was ",
                               "accepted at %0d, with the new key"
                             },
                             what,
                             j.describe(),
                             watch[j.id].first_hit_cycle,
                             acc
                             ));
        end
      end
      if (j.cands.size() == 1) begin
        n_after_new++;
      end else if (j.done_cycle < acc) begin
        n_before_old++;
        if (key_of(j) != 0) begin
          jice_tb_log::error($sformatf(
                             {
                               "%s: %s completed at %0d before the install was accepted at %0d, ",
                               "with the new key"
                             },
                             what,
                             j.describe(),
                             j.done_cycle,
                             acc
                             ));
        end
      end else if (j.doorbell_start > acc) begin
        n_rung_new++;
        if (key_of(j) != 1) begin
          jice_tb_log::error($sformatf(
                             {
                               "%s: %s rung at %0d after the install was accepted at %0d, ",
                               "with the old key"
                             },
                             what,
                             j.describe(),
                             j.doorbell_start,
                             acc
                             ));
        end
      end else if (!read_before(j, acc)) begin
        // Queued before the acceptance, read after it: dispatched before the hold (old key)
        // or held (new key).
        if (key_of(j) == 0) n_queued_old++;
        else n_queued_new++;
      end
    end
    check_ring_order(jl, what);
    drop_watch();
    jice_tb_log::info(
        $sformatf("%s: %0d jobs of context %0d, install accepted at %0d", what, jl.size(), t, acc));
  endtask

  // ---------------------------------------------------------------------------------------
  // 2. Key import
  // ---------------------------------------------------------------------------------------
  task import_round(int unsigned r, int unsigned u, int unsigned kek);
    jice_ctx_info_t old;
    jice_ctx_info_t nw;
    jice_job_spec   s;
    jice_job        imp;
    jice_job        pre  [$];
    jice_job        post [$];
    jice_job        oth  [$];
    int unsigned    q;
    int unsigned    oq;
    key_size_e      ks;
    string          what;
    what = $sformatf("import round %0d", r);
    q = rand_q();
    old = env.ctxs.get(u);
    ks = cfg.rand_ks();
    s = env.gen.import_spec(
        q,
        kek,
        ($urandom_range(
            1, 0
        ) == 1) ? ALG_KWP_IMPORT : ALG_KW_IMPORT,
        attr(
            u, ks, USE_CMAC
        ),
        jice_ctx_table::rand_key()
    );
    s.label = $sformatf("%s: import of a CMAC key into context %0d", what, u);
    imp = env.gen.build(s);
    if (imp.refs[0].status != ST_OK) begin
      jice_tb_log::error(
          $sformatf("test construction: %s predicted %s", imp.describe(), imp.refs[0].status.name()
          ));
    end
    nw = imp.refs[0].target_after(old);
    if (nw.state.usage != USE_CMAC || !nw.valid) begin
      jice_tb_log::error("test construction: the model's import target is not a CMAC context");
    end
    for (int k = 0; k < 3; k++) begin
      pre.push_back(cm_job(
                    u,
                    q,
                    dir_e'(k % 2),
                    msg_len(
                        1
                    ),
                    either(
                        old, nw
                    ),
                    '{old},
                    "CMAC job of U before the import in ring order"
                    ));
    end
    env.submit(imp);
    n_imports++;
    for (int k = 0; k < 3; k++) begin
      post.push_back(cm_job(
                     u,
                     q,
                     dir_e'(k % 2),
                     msg_len(
                         0
                     ),
                     either(
                         old, nw
                     ),
                     '{nw},
                     "CMAC job of U after the import in ring order",
                     1'b0,
                     1
                     ));
    end
    for (int k = 0; k < 8 && !imp.completed; k++) begin
      oq = rand_q();
      if (oq == q && cfg.num_queues > 1) oq = (q + 1) % cfg.num_queues;
      oth.push_back(cm_job(
                    u,
                    oq,
                    dir_e'(k % 2),
                    msg_len(
                        0
                    ),
                    either(
                        old, nw
                    ),
                    '{old, nw},
                    "CMAC job of U on another queue during the import"
                    ));
      repeat ($urandom_range(300, 50)) @(posedge env.ctl.clk);
    end
    while (!imp.completed) @(posedge env.ctl.clk);
    wait_mine();
    expect_done(pre, what);
    expect_done(post, what);
    expect_done(oth, what);
    if (imp.cpl.status != ST_OK)
      jice_tb_log::error($sformatf("%s: import ended %s", what, imp.cpl.status.name()));
    else expect_learnt(imp);
    check_ring_order(oth, what);
    drop_watch();
    n_imp_pre += pre.size();
    n_imp_post += post.size();
    n_imp_either += oth.size();
    // U with its key as the table holds it now.
    cmac_on(u, 4, "CMAC job of U after the import round");
    wait_mine();
  endtask

  // ---------------------------------------------------------------------------------------
  // 3. Zeroize
  // ---------------------------------------------------------------------------------------
  task zeroize_round(int unsigned r, int unsigned z);
    jice_ctx_info_t  old;
    jice_ctx_info_t  gone;
    jice_job         jl     [$];
    jice_job         j;
    krsp_e           st;
    longint unsigned acc;
    bit              done_z;
    string           what;
    what = $sformatf("zeroize round %0d", r);
    old  = env.ctxs.get(z);
    gone = jice_ctx_table::none();
    for (int unsigned k = 0; k < 3 * cfg.num_queues && k < 16; k++) begin
      jl.push_back(cm_job(
                   z,
                   k % cfg.num_queues,
                   dir_e'(k % 2),
                   (k < cfg.num_queues) ? 1536 + $urandom_range(
                       1024, 0
                   ) : msg_len(
                       0
                   ),
                   old,
                   '{old, gone},
                   "CMAC job of a context queued before its zeroize",
                   1'b1
                   ));
    end
    // The zeroize while a long message of the context is being read (its chain open).
    wait_reading(jl);
    repeat ($urandom_range(300, 0)) @(posedge env.ctl.clk);
    done_z = 1'b0;
    fork
      begin
        env.key.run_cmd(KCMD_ZEROIZE, z, KS_128, '0, '0, st, acc);
        env.cov.sample_key(KCMD_ZEROIZE, st);
        done_z = 1'b1;
      end
    join_none
    for (int k = 0; k < 6 && !done_z; k++) begin
      repeat ($urandom_range(200, 40)) @(posedge env.ctl.clk);
      if (done_z) break;
      jl.push_back(cm_job(
                   z,
                   rand_q(),
                   dir_e'(k % 2),
                   msg_len(
                       0
                   ),
                   old,
                   '{old, gone},
                   "CMAC job of a context rung during its zeroize",
                   1'b1
                   ));
    end
    while (!done_z) @(posedge env.ctl.clk);
    if (st != KRSP_DONE) begin
      jice_tb_log::error($sformatf("%s: zeroize answered %s", what, st.name()));
      return;
    end
    env.ctxs.zeroized(z);
    for (int k = 0; k < 3; k++) begin
      jl.push_back(cm_job(
                   z,
                   rand_q(),
                   dir_e'(k % 2),
                   msg_len(
                       0
                   ),
                   old,
                   '{gone},
                   "CMAC job of a context after its zeroize",
                   1'b0,
                   1
                   ));
    end
    wait_mine();
    expect_done(jl, what);
    foreach (jl[k]) begin
      j = jl[k];
      if (!j.completed || j.matched < 0) continue;
      if (j.cpl.status == ST_CTX_INVALID && j.cpl.err_phase == PH_NONE) n_zero_kill++;
      else if (j.cpl.status == ST_CTX_INVALID) n_zero_disp++;
      else n_zero_clean++;
      if (j.done_cycle < acc && j.cpl.status == ST_CTX_INVALID) begin
        jice_tb_log::error($sformatf(
                           {
                             "%s: %s completed at %0d CTX_INVALID before the zeroize was accepted ",
                             "at %0d"
                           },
                           what,
                           j.describe(),
                           j.done_cycle,
                           acc
                           ));
      end
      if (read_before(
              j, acc
          ) && j.cpl.status == ST_CTX_INVALID && j.cpl.err_phase == PH_DISPATCH) begin
        jice_tb_log::error($sformatf(
                           "%s: %s read its message before the zeroize was accepted at %0d, %s",
                           what,
                           j.describe(),
                           acc,
                           "but ended CTX_INVALID at dispatch"
                           ));
      end
      if (j.doorbell_start > acc &&
          !(j.cpl.status == ST_CTX_INVALID && j.cpl.err_phase == PH_DISPATCH)) begin
        jice_tb_log::error($sformatf(
                           {
                             "%s: %s rung at %0d after the zeroize was accepted at %0d ended %s ",
                             "phase %s"
                           },
                           what,
                           j.describe(),
                           j.doorbell_start,
                           acc,
                           j.cpl.status.name(),
                           j.cpl.err_phase.name()
                           ));
      end
    end
    drop_watch();
    jice_tb_log::info(
        $sformatf("%s: %0d jobs of context %0d, zeroize accepted at %0d", what, jl.size(), z, acc));
  endtask

  virtual task body();
    int unsigned t;
    int unsigned u;
    int unsigned kek;
    int unsigned n_rounds;
    jice_job     imp;
    if (!require_cmac()) return;
    bringup(2);
    keep_valid();
    random_coalescing();
    env.ctxs.valid_list(bg_gcm);
    new_cmac(cfg.rand_ks(), bg_cm);
    new_kek(cfg.rand_ks(), kek);
    new_cmac(cfg.rand_ks(), t);
    new_cmac(cfg.rand_ks(), u);
    bg_stop = 1'b0;
    fork
      background();
    join_none
    n_rounds = 3;
    for (int unsigned r = 0; r < n_rounds; r++) begin
      env.phase_name = $sformatf("cmac rekey: install round %0d", r);
      install_round(r, t);
      env.phase_name = $sformatf("cmac rekey: import round %0d", r);
      import_round(r, u, kek);
    end
    env.phase_name = "cmac rekey: zeroize of the install target";
    zeroize_round(0, t);
    install_cmac(t, cfg.rand_ks());
    cmac_on(t, 4, "CMAC job after the reinstall of a zeroized context");
    wait_mine();
    env.phase_name = "cmac rekey: zeroize of the import target";
    zeroize_round(1, u);
    imp = import_key(
        rand_q(),
        kek,
        ALG_KW_IMPORT,
        attr(
            u, cfg.rand_ks(), USE_CMAC
        ),
        jice_ctx_table::rand_key(),
        '0,
        "import into a zeroized CMAC context"
    );
    while (!imp.completed) @(posedge env.ctl.clk);
    expect_learnt(imp);
    cmac_on(u, 4, "CMAC job after the import into a zeroized context");
    wait_mine();
    bg_stop = 1'b1;
    env.wait_all();
    expect_cmac_checked(n_cmac);
    jice_tb_log::info($sformatf(
                      {
                        "installs: %0d jobs read before the acceptance (old key), %0d completed ",
                        "before it, %0d of those read before it completed after it, %0d queued ",
                        "before it and read after it with the old key, %0d with the new one, ",
                        "%0d rung during the install (new key), %0d after; ",
                        "imports: %0d before, %0d after in ring order, %0d on other queues; ",
                        "zeroize: %0d clean, %0d killed in flight, %0d refused at dispatch; ",
                        "%0d background jobs"
                      },
                      n_read_old,
                      n_before_old,
                      n_drained_old,
                      n_queued_old,
                      n_queued_new,
                      n_rung_new,
                      n_after_new,
                      n_imp_pre,
                      n_imp_post,
                      n_imp_either,
                      n_zero_clean,
                      n_zero_kill,
                      n_zero_disp,
                      n_bg
                      ));
    if (n_rung_new == 0) jice_tb_log::error("no CMAC job was rung during an install");
    if (n_read_old == 0) jice_tb_log::error("no CMAC job read its message before an install");
    if (n_drained_old == 0) begin
      jice_tb_log::error("no CMAC job completed with the old key after an install's acceptance");
    end
    if (n_zero_kill + n_zero_disp == 0) jice_tb_log::error("no zeroize ended a CMAC job");
    if (n_zero_kill == 0) jice_tb_log::error("no CMAC chain was killed in flight by a zeroize");
  endtask

endclass : jice_test_cmac_rekey
