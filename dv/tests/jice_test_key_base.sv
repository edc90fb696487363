// jice_test_key_base: base of the tests in which key commands race with job traffic.
// Function: background traffic on a context pool; key commands (install, zeroize, zeroize
//           all) that give every job of the context not yet completed the command's result as
//           a second candidate context (the specification's ordering, "Memory and record
//           formats", key-load port: jobs already dispatched finish with the old key, jobs
//           held from the acceptance use the new one); and the checks over the tracked jobs:
//           a job rung after a command's acceptance never uses the key before it, a job
//           completed before the acceptance never uses the command's key, and per queue and
//           context the keys used follow the commands' order.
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
    return x;
  endfunction

  static function jice_ctx_info_t invalid_info();
    jice_ctx_info_t x;
    x.valid = 1'b0;
    x.key   = '0;
    x.state = '0;
    return x;
  endfunction

  // Random jobs on the generator's context pool until gen_stop.
  task traffic();
    jice_job j;
    while (!gen_stop) begin
      if (env.outstanding() < max_traffic) begin
        j = env.gen.build(env.gen.rand_spec());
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

  // The ordering rules over the tracked jobs.
  function void check_tracked();
    int          last_m[int unsigned];
    jice_job     j;
    int unsigned n_new;
    int unsigned n_old;
    bit          seen  [int unsigned];
    jice_job     uniq  [$];
    n_new = 0;
    n_old = 0;
    foreach (tracked[i]) begin
      if (!seen.exists(tracked[i].id)) uniq.push_back(tracked[i]);
      seen[tracked[i].id] = 1'b1;
    end
    tracked = uniq;
    tracked.sort() with (item.done_cycle);
    foreach (tracked[i]) begin
      j = tracked[i];
      if (!j.completed || j.matched < 0) continue;
      if (j.matched > 0) n_new++;
      else n_old++;
      for (int k = 1; k < j.cands.size(); k++) begin
        longint unsigned a;
        a = ev_accept[j.cand_tag[k]];
        if (j.doorbell_start > a && j.matched < k) begin
          jice_tb_log::error($sformatf(
                             {
                               "%s: rung at %0d after key event %0d was accepted at %0d, ",
                               "but used an older key"
                             },
                             j.describe(),
                             j.doorbell_start,
                             j.cand_tag[k],
                             a
                             ));
        end
        if (j.done_cycle < a && j.matched >= k) begin
          jice_tb_log::error($sformatf(
                             {
                               "%s: completed at %0d before key event %0d was accepted at %0d, ",
                               "but used its key"
                             },
                             j.describe(),
                             j.done_cycle,
                             j.cand_tag[k],
                             a
                             ));
        end
      end
    end
    // Per queue and context, in completion order (which is ring order within a queue).
    foreach (env.q[k]) begin
      last_m.delete();
      foreach (tracked[i]) begin
        j = tracked[i];
        if (j.spec.qid != k || !j.completed || j.matched < 0) continue;
        if (last_m.exists(j.spec.ctx) && j.cand_tag[j.matched] < last_m[j.spec.ctx]) begin
          jice_tb_log::error($sformatf(
                             {
                               "%s: used the key of event %0d after an earlier job of queue %0d ",
                               "used event %0d"
                             },
                             j.describe(),
                             j.cand_tag[j.matched],
                             k,
                             last_m[j.spec.ctx]
                             ));
        end
        last_m[j.spec.ctx] = j.cand_tag[j.matched];
      end
    end
    jice_tb_log::info($sformatf(
                      "%0d jobs raced a key command: %0d used the key before it, %0d the command's",
                      n_old + n_new,
                      n_old,
                      n_new
                      ));
  endfunction

endclass : jice_test_key_base
