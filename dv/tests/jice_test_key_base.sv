// jice_test_key_base: base of the tests in which key commands race with job traffic.
// Function: background traffic on a context pool; key commands (install, zeroize, zeroize
//           all) that give every job of the context not yet completed the command's result as
//           a second candidate context (the specification's ordering, "Memory and record
//           formats", key-load port: jobs already dispatched finish with the old key, jobs
//           held from the acceptance use the new one); and the checks over the tracked jobs:
//           a job rung after a command's acceptance never uses the key before it, a job
//           completed before the acceptance never uses the command's key, and per queue and
//           context the keys used follow the commands' order; a job whose result several
//           candidates explain (no output, AUTH_FAIL) is checked over all of them.
class jice_test_key_base extends jice_test_base;

  longint unsigned ev_accept   [$];  // acceptance cycle of each key event, by tag
  jice_job         tracked     [$];  // jobs with a candidate from a key event
  bit              gen_stop;
  int unsigned     max_traffic;

  function new(string n, jice_env e);
    super.new(n, e);
    max_traffic = 40;
  endfunction

  static function jice_ctx_info_t info_of(key_size_e ks, logic [255:0] k, policy_t p);
    jice_ctx_info_t x;
    x.valid          = 1'b1;
    x.key            = jice_ctx_table::mask_key(k, ks);
    x.state          = '0;
    x.state.key_size = ks;
    x.state.policy   = p;
    x.state.has_key  = 1'b1;
    x.salt           = '0;
    return x;
  endfunction

  static function jice_ctx_info_t invalid_info();
    jice_ctx_info_t x;
    x.valid = 1'b0;
    x.key   = '0;
    x.state = '0;
    x.salt  = '0;
    return x;
  endfunction

  // Jobs of context c not yet completed: pending or in flight on any queue.
  function int unsigned jobs_of(int unsigned c);
    int unsigned n;
    n = 0;
    foreach (env.q[k]) begin
      foreach (env.q[k].pending[i]) if (env.q[k].pending[i].spec.ctx == c) n++;
      foreach (env.q[k].inflight[i]) if (env.q[k].inflight[i].spec.ctx == c) n++;
    end
    return n;
  endfunction

  // A random job on context c with up to aad_max AAD bytes and up to pld_max payload bytes.
  function jice_job_spec spec_on(int unsigned c, string label, int unsigned aad_max,
                                 int unsigned pld_max);
    return env.gen.short_spec(-1, aad_max, pld_max, label, 0, c);
  endfunction

  // Random jobs on the generator's context pool (xts: XTS jobs on its XTS pool) until
  // gen_stop.
  task traffic(bit xts = 1'b0);
    jice_job j;
    while (!gen_stop) begin
      if (env.outstanding() < max_traffic) begin
        j = env.gen.build(xts ? env.gen.rand_xts_spec() : env.gen.rand_spec());
        if (j.cands.size() > 1) tracked.push_back(j);
        env.submit(j);
      end else begin
        repeat (8) @(posedge env.ctl.clk);
      end
    end
  endtask

  // Every job of context c not yet completed gets the candidate c_new with tag; jobs built
  // from now until the command ends get it too.
  function void race_all(int unsigned c, jice_ctx_info_t c_new, int tag);
    foreach (env.q[k]) begin
      foreach (env.q[k].pending[i]) begin
        if (env.q[k].pending[i].spec.ctx == c) begin
          env.gen.add_cand(env.q[k].pending[i], c_new, tag);
          tracked.push_back(env.q[k].pending[i]);
        end
      end
      foreach (env.q[k].inflight[i]) begin
        if (env.q[k].inflight[i].spec.ctx == c) begin
          env.gen.add_cand(env.q[k].inflight[i], c_new, tag);
          tracked.push_back(env.q[k].inflight[i]);
        end
      end
    end
    env.gen.extra_cand[c] = c_new;
    env.gen.extra_tag[c]  = tag;
  endfunction

  // Acceptance cycle of the key event of a tag (0 for the keys of the bring-up, tag -1).
  function longint unsigned accept_of(int tag);
    return (tag < 0) ? 0 : ev_accept[tag];
  endfunction

  // A new event tag.
  function int new_tag();
    ev_accept.push_back(0);
    return ev_accept.size() - 1;
  endfunction

  // A key command on context c racing with the traffic (key and size used by an install).
  task key_event(kcmd_e cmd, int unsigned c, key_size_e ks, logic [255:0] k,
                 policy_t p = jice_ctx_table::allow_all());
    jice_ctx_info_t  nw;
    krsp_e           st;
    longint unsigned acc;
    int              tag;
    int unsigned     vl  [$];
    tag = new_tag();
    nw  = (cmd == KCMD_INSTALL) ? info_of(ks, k, p) : invalid_info();
    if (cmd == KCMD_ZEROIZE_ALL) begin
      env.ctxs.valid_list(vl);
      foreach (vl[i]) race_all(vl[i], nw, tag);
    end else begin
      race_all(c, nw, tag);
    end
    env.key.run_cmd(cmd, c, ks, k, p, st, acc);
    env.cov.sample_key(cmd, st);
    ev_accept[tag] = acc;
    if (st == KRSP_DONE) begin
      case (cmd)
        KCMD_INSTALL: env.ctxs.installed(c, ks, k, p);
        KCMD_ZEROIZE: env.ctxs.zeroized(c);
        default: env.ctxs.clear();
      endcase
      if (cmd == KCMD_ZEROIZE_ALL) foreach (vl[i]) env.gen.ctx_tag[vl[i]] = tag;
      else env.gen.ctx_tag[c] = tag;
    end
    env.gen.extra_cand.delete();
    env.gen.extra_tag.delete();
  endtask

  // Candidates of a completed job that explain its result: the scoreboard keeps the first
  // match, but a job can leave the same trace under several keys (a decryption with no
  // payload ends AUTH_FAIL, with nothing written, under every key but the one its tag was
  // made with), so every candidate is compared with the completion record and the
  // destination again (destination buffers are never reused within a test).
  function void match_set(jice_job j, ref int unsigned m[$]);
    string why;
    string msgs[$];
    m = {};
    foreach (j.refs[k]) begin
      msgs = {};
      if (k == j.matched || (j.refs[k].check_cpl(
              j.cpl, j.cpl.phase, why
          ) && j.refs[k].check_dst(
              env.mem, msgs, 0
          ) == 0))
        m.push_back(k);
    end
  endfunction

  // Tags of the candidates in m, for the messages.
  static function string tags_of(jice_job j, int unsigned m[$]);
    string s;
    s = "";
    foreach (m[i]) s = {s, (i > 0) ? "," : "", $sformatf("%0d", j.cand_tag[m[i]])};
    return {"{", s, "}"};
  endfunction

  // Jobs whose result only the key of a command (not the key before it) explains.
  int unsigned n_sure_new;
  int unsigned n_ambiguous;

  // The ordering rules over the tracked jobs, with every candidate that explains a job's
  // result taken into account (candidates are in the order of their commands):
  //   - a job rung after command k was accepted used the key of k or of a later command;
  //   - a job completed before command k was accepted used a key from before k;
  //   - per queue and context, in completion order (ring order), the commands whose keys
  //     the jobs used never go back: there is a non-decreasing choice of one explaining,
  //     allowed candidate per job (the smallest tag not below the previous choice is taken,
  //     which finds one whenever one exists).
  // A job none of whose explaining candidates satisfies a rule is an error.
  function void check_tracked();
    int              last_m[int unsigned];
    jice_job         last_j[int unsigned];
    jice_job         j;
    int unsigned     n_new;
    int unsigned     n_old;
    bit              seen  [int unsigned];
    jice_job         uniq  [$];
    int unsigned     m     [$];
    int unsigned     f     [$];
    int unsigned     lo;
    int unsigned     hi;
    int unsigned     feas  [int unsigned] [$];  // by job id: allowed explaining candidates
    longint unsigned a;
    int              pick;
    n_new       = 0;
    n_old       = 0;
    n_sure_new  = 0;
    n_ambiguous = 0;
    foreach (tracked[i]) begin
      if (!seen.exists(tracked[i].id)) uniq.push_back(tracked[i]);
      seen[tracked[i].id] = 1'b1;
    end
    tracked = uniq;
    tracked.sort() with (item.done_cycle);
    foreach (tracked[i]) begin
      j = tracked[i];
      if (!j.completed || j.matched < 0) continue;
      match_set(j, m);
      if (m.size() > 1) n_ambiguous++;
      if (m[0] > 0) n_sure_new++;
      if (j.matched > 0) n_new++;
      else n_old++;
      // Allowed window [lo, hi) of candidate indices from the acceptance cycles.
      lo = 0;
      hi = j.cands.size();
      for (int k = 1; k < j.cands.size(); k++) begin
        a = ev_accept[j.cand_tag[k]];
        if (j.doorbell_start > a) lo = k;
        if (j.done_cycle < a && hi == j.cands.size()) hi = k;
      end
      f = m.find(x) with (x >= lo && x < hi);
      if (m.find(x) with (x >= lo).size() == 0) begin
        jice_tb_log::error($sformatf(
                           {
                             "%s: rung at %0d after key event %0d was accepted at %0d, but only ",
                             "older keys (events %s) explain its result"
                           },
                           j.describe(),
                           j.doorbell_start,
                           j.cand_tag[lo],
                           ev_accept[j.cand_tag[lo]],
                           tags_of(
                               j, m
                           )
                           ));
      end else if (f.size() == 0) begin
        jice_tb_log::error($sformatf(
                           {
                             "%s: completed at %0d before key event %0d was accepted at %0d, ",
                             "but only its key or later ones (events %s) explain its result"
                           },
                           j.describe(),
                           j.done_cycle,
                           j.cand_tag[hi],
                           ev_accept[j.cand_tag[hi]],
                           tags_of(
                               j, m
                           )
                           ));
      end
      feas[j.id] = f;
    end
    // Per queue and context, in completion order (which is ring order within a queue): the
    // queue's completion sequence number, since several records can be seen in one cycle.
    foreach (env.q[k]) begin
      jice_job in_q[$];
      last_m.delete();
      last_j.delete();
      in_q = tracked.find(x) with (x.spec.qid == k && x.completed);
      in_q.sort() with (item.cr_seq);
      foreach (in_q[i]) begin
        j = in_q[i];
        if (j.spec.qid != k || !j.completed || j.matched < 0) continue;
        if (feas[j.id].size() == 0) continue;  // reported above
        pick = -1;
        foreach (feas[j.id][n]) begin
          if (!last_m.exists(j.spec.ctx) || j.cand_tag[feas[j.id][n]] >= last_m[j.spec.ctx]) begin
            pick = feas[j.id][n];
            break;
          end
        end
        if (pick < 0) begin
          jice_tb_log::error($sformatf(
                             {
                               "%s: its result is explained only by the keys of events %s, ",
                               "older than event %0d used by an earlier job of queue %0d"
                             },
                             j.describe(),
                             tags_of(
                                 j, feas[j.id]
                             ),
                             last_m[j.spec.ctx],
                             k
                             ));
          jice_tb_log::info($sformatf(
                            {
                              "  job %0d: ring entry %0d, rung %0d, completed %0d; earlier job ",
                              "%0d: ring entry %0d, rung %0d, completed %0d; event %0d accepted ",
                              "%0d, event %0d accepted %0d"
                            },
                            j.id,
                            j.dr_idx,
                            j.doorbell_start,
                            j.done_cycle,
                            last_j[j.spec.ctx].id,
                            last_j[j.spec.ctx].dr_idx,
                            last_j[j.spec.ctx].doorbell_start,
                            last_j[j.spec.ctx].done_cycle,
                            j.cand_tag[feas[j.id][0]],
                            accept_of(
                                j.cand_tag[feas[j.id][0]]
                            ),
                            last_m[j.spec.ctx],
                            accept_of(
                                last_m[j.spec.ctx]
                            )
                            ));
          pick = feas[j.id][feas[j.id].size()-1];
        end
        last_m[j.spec.ctx] = j.cand_tag[pick];
        last_j[j.spec.ctx] = j;
      end
    end
    jice_tb_log::info($sformatf(
                      {
                        "%0d jobs raced a key command: %0d matched the key before it first, %0d ",
                        "a command's key; %0d explained only by a command's key, %0d by ",
                        "several keys"
                      },
                      n_old + n_new,
                      n_old,
                      n_new,
                      n_sure_new,
                      n_ambiguous
                      ));
  endfunction

endclass : jice_test_key_base
