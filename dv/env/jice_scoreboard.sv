// jice_scoreboard: checks of the top-level bench.
// Function: for every completed job, the completion record (cookie, status, error phase,
//           queue, context, bytes written, phase bit) and the destination memory (payload
//           and tag) against the job's reference-model predictions (jice_job_ref); a job
//           with several candidate contexts (key rotation or zeroize racing with it) must
//           match one of them entirely. Jobs with published vectors are also compared with
//           them. Every byte the engine writes must lie in the destination of a job not yet
//           checked or in a completion ring (a key import has no destination, so any write
//           of one is stray). A key import whose matching prediction installed its target
//           updates the context table with the target as the model gives it, when its
//           completion is checked (the engine writes the completion after the install), so
//           jobs built later are predicted with the imported key; imported counts them.
//           An AES-CMAC job is checked the same way against its predictions (the MAC bytes at
//           DSTPTR on generate; on verify no byte may be written, so any write is stray); a
//           CMAC job of an independent vector is also compared with the vector (the MAC on
//           generate, the status on verify) and counted in n_cmac; a matched CMAC job of
//           status OK or AUTH_FAIL is sampled into the CMAC covergroup (cg_cmac, key size of
//           the matching candidate), never into the GCM job covergroup.
//           Completions are taken per queue in ring order by the queue sequences; queues
//           complete in any order relative to each other. For the performance tests
//           (count_beats set) it records the cycle of every W beat of payload in a registered
//           range and of every W beat that carries byte 11 (the phase bit) of a completion
//           record.
class jice_scoreboard extends jice_axi_write_obs;

  jice_tb_cfg      cfg;
  jice_mem_model   mem;
  jice_coverage    cov;
  jice_ctx_table   ctxs;
  longint unsigned n_imported;
  longint unsigned n_cmac;
  longint unsigned n_xts;  // XTS jobs matched to a prediction
  int unsigned     allowed[longint unsigned];  // destination bytes of jobs not yet checked
  longint unsigned ring_lo                                                                 [$];
  longint unsigned ring_hi                                                                 [$];
  longint unsigned n_checked;
  longint unsigned n_bad;
  longint unsigned n_stray;
  longint unsigned n_status[int unsigned];
  longint unsigned n_cand_match[int unsigned];
  // Beat records of the performance tests: payload beats (a strobed byte in registered
  // range k: cycle and k) and completion record beats (cycle).
  longint unsigned pld_lo                                                                  [$];
  longint unsigned pld_hi                                                                  [$];
  longint unsigned pld_cyc                                                                 [$];
  int unsigned     pld_rng                                                                 [$];
  longint unsigned cpl_cyc                                                                 [$];
  bit              count_beats;

  function new(jice_tb_cfg c, jice_mem_model m, jice_coverage cv);
    cfg         = c;
    mem         = m;
    cov         = cv;
    n_checked   = 0;
    n_bad       = 0;
    n_stray     = 0;
    n_imported  = 0;
    n_cmac      = 0;
    n_xts       = 0;
    count_beats = 1'b0;
    ctxs        = null;
  endfunction

  function void add_ring(longint unsigned lo, longint unsigned hi);
    ring_lo.push_back(lo);
    ring_hi.push_back(hi);
  endfunction

  function void clear_rings();
    ring_lo = {};
    ring_hi = {};
  endfunction

  function bit in_ring(longint unsigned a);
    foreach (ring_lo[k]) if (a >= ring_lo[k] && a <= ring_hi[k]) return 1'b1;
    return 1'b0;
  endfunction

  // Destination bytes of a job may be written from its submission to its check.
  function void allow(jice_job j);
    foreach (j.refs[k]) begin
      foreach (j.refs[k].dst[a]) begin
        if (k == 0 || !allowed.exists(a)) begin
          if (allowed.exists(a)) allowed[a]++;
          else allowed[a] = 1;
        end
      end
    end
  endfunction

  function void disallow(jice_job j);
    foreach (j.refs[0].dst[a]) begin
      if (allowed.exists(a)) begin
        if (allowed[a] <= 1) allowed.delete(a);
        else allowed[a]--;
      end
    end
  endfunction

  function void clear_allowed();
    allowed.delete();
  endfunction

  virtual function void wrote(longint unsigned addr, byte unsigned value, logic [1:0] resp);
    if (allowed.exists(addr) || in_ring(addr)) return;
    n_stray++;
    if (n_stray <= 8) begin
      jice_tb_log::error(
          $sformatf(
          "engine wrote byte %h at %h, outside every destination and completion ring", value, addr
          ));
    end
  endfunction

  virtual function void w_beat(longint unsigned cyc, longint unsigned addr, logic [15:0] strb);
    longint unsigned a;
    if (!count_beats || strb == '0) return;
    for (int unsigned l = 0; l < cfg.axi_bytes; l++) begin
      if (!strb[l]) continue;
      a = addr + 64'(l);
      foreach (ring_lo[r]) begin
        if (a >= ring_lo[r] && a <= ring_hi[r] && ((a - ring_lo[r]) % 16) == 11) begin
          cpl_cyc.push_back(cyc);
          return;
        end
      end
    end
    foreach (pld_lo[k]) begin
      if (addr + 64'(cfg.axi_bytes) - 1 >= pld_lo[k] && addr <= pld_hi[k]) begin
        pld_cyc.push_back(cyc);
        pld_rng.push_back(k);
        return;
      end
    end
  endfunction

  // Registers the range of output payload bytes whose W beats are recorded.
  function void add_pld_range(longint unsigned lo, longint unsigned hi);
    pld_lo.push_back(lo);
    pld_hi.push_back(hi);
  endfunction

  // Output stream of a job as the published vector gives it: payload, and the tag on
  // encryption.
  function bit check_published(jice_job j, jice_job_ref r, ref string msg);
    bytes_t exp;
    longint unsigned a;
    byte unsigned got;
    exp = j.spec.exp_out;
    if (j.spec.dir == DIR_ENC) foreach (j.spec.exp_tag[k]) exp.push_back(j.spec.exp_tag[k]);
    foreach (exp[o]) begin
      if (!r.dst_addr(o, a)) begin
        msg = $sformatf("published output byte %0d has no destination address", o);
        return 1'b0;
      end
      got = mem.read_byte(a);
      if (got != exp[o]) begin
        msg = $sformatf("output byte %0d at %h is %02h, published %02h", o, a, got, exp[o]);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Checks a completed job. cpl_reliable = 0: the record itself is not compared (completion
  // write error); the destination still is.
  function bit check_job(jice_job j, cpl_t got, bit phase_bit, bit cpl_reliable = 1'b1);
    string why;
    string msgs[$];
    string first_why;
    string first_msgs[$];
    int unsigned n;
    bit ok_cpl;
    string pmsg;
    string not_cmp;
    string first_msg;
    n_checked++;
    j.matched = -1;
    first_why = "";
    foreach (j.refs[k]) begin
      msgs   = {};
      ok_cpl = cpl_reliable ? j.refs[k].check_cpl(got, phase_bit, why) : 1'b1;
      n      = j.refs[k].check_dst(mem, msgs);
      if (ok_cpl && n == 0) begin
        j.matched = k;
        break;
      end
      if (k == 0) begin
        first_why  = ok_cpl ? "" : why;
        first_msgs = msgs;
        if (n > msgs.size()) first_msgs.push_back($sformatf("(%0d bytes differ)", n));
      end
    end
    if (j.matched < 0) begin
      n_bad++;
      // String literals as operands of ?: are padded to one width in Verilator: assign them.
      not_cmp = "";
      if (!cpl_reliable) not_cmp = "(not compared) ";
      first_msg = "";
      if (first_msgs.size() > 0) first_msg = {" ", first_msgs[0]};
      jice_tb_log::error($sformatf(
                         {
                           "%s: completion %sstatus %s phase %s bytes %0d; %0d candidate(s), ",
                           "none matches:%s%s"
                         },
                         j.describe(),
                         not_cmp,
                         got.status.name(),
                         got.err_phase.name(),
                         got.bytes_written,
                         j.refs.size(),
                         first_why,
                         first_msg
                         ));
      foreach (first_msgs[k]) if (k > 0 && k < 4) jice_tb_log::info({"  ", first_msgs[k]});
      if (j.refs.size() > 0) begin
        jice_tb_log::info($sformatf(
                          "  expected status %s phase %s (%s), bytes %0d..%0d",
                          j.refs[0].status.name(),
                          j.refs[0].phase.name(),
                          j.refs[0].reason,
                          j.refs[0].bw_min,
                          j.refs[0].bw_max
                          ));
      end
    end else begin
      if (j.spec.has_exp && !j.spec.is_import() && j.refs[j.matched].status inside {ST_OK}) begin
        pmsg = "";
        if (!check_published(j, j.refs[j.matched], pmsg)) begin
          n_bad++;
          jice_tb_log::error($sformatf("%s: %s", j.describe(), pmsg));
        end
      end
      if (n_cand_match.exists(j.matched)) n_cand_match[j.matched]++;
      else n_cand_match[j.matched] = 1;
    end
    if (j.matched >= 0 && j.spec.is_xts()) begin
      n_xts++;
      if (cov != null && got.status == ST_OK) begin
        cov.sample_xts(j.cands[j.matched].state.key_size, j.spec.dir, int'(j.desc.ctrl.du_size),
                       j.spec.pld.size());
      end
    end
    if (j.matched >= 0 && j.spec.is_cmac()) begin
      n_cmac++;
      if (cov != null && got.status inside {ST_OK, ST_AUTH_FAIL}) begin
        cov.sample_cmac(j.desc, j.cands[j.matched].state.key_size, got.status);
      end
      // A verify of a vector: the status the vector gives (no error injected).
      if (j.spec.has_exp && j.spec.dir == DIR_DEC && !j.refs[j.matched].err_applied &&
          !(j.refs[j.matched].abort_ok && got.status == ST_ABORTED) &&
          got.status != j.spec.exp_status) begin
        n_bad++;
        jice_tb_log::error($sformatf(
                           "%s: verify status %s, the vector gives %s",
                           j.describe(),
                           got.status.name(),
                           j.spec.exp_status.name()
                           ));
      end
    end
    if (n_status.exists(int'(got.status))) n_status[int'(got.status)]++;
    else n_status[int'(got.status)] = 1;
    if (j.matched >= 0 && j.refs[j.matched].is_imp) begin
      // A vector's key and salt against the model's unwrap of its blob.
      if (j.spec.has_exp && j.refs[j.matched].imp_install &&
          (j.refs[j.matched].imp_key != j.spec.exp_key ||
           j.refs[j.matched].imp_salt.salt != j.spec.exp_salt)) begin
        n_bad++;
        jice_tb_log::error($sformatf(
                           "%s: the model unwraps key %h salt %h, the vector has %h %h",
                           j.describe(),
                           j.refs[j.matched].imp_key,
                           j.refs[j.matched].imp_salt.salt,
                           j.spec.exp_key,
                           j.spec.exp_salt
                           ));
      end
      if (j.refs[j.matched].imp_install && got.status == ST_OK) begin
        n_imported++;
        if (ctxs != null) begin
          ctxs.imported(j.refs[j.matched].target(), j.refs[j.matched].target_after(
                        ctxs.get(j.refs[j.matched].target())));
        end
      end
    end else if (cov != null && !jice_job_ref::is_import(
            j.desc
        ) && !jice_job_ref::is_xts_desc(
            j.desc
        ) && !j.spec.is_cmac()) begin
      // The GCM job covergroup; XTS and CMAC jobs have none of its fields (AAD, IV, tag).
      cov.sample_job(
          j.desc, (j.matched >= 0) ? j.cands[j.matched].state.key_size : j.cands[0].state.key_size,
          j.spec.qid, got.status, got.err_phase);
    end
    disallow(j);
    return j.matched >= 0;
  endfunction

  function string summary();
    string s;
    s = $sformatf("%0d jobs checked, %0d bad, %0d stray writes; status:", n_checked, n_bad,
                  n_stray);
    foreach (n_status[k]) s = {s, $sformatf(" %s=%0d", status_e'(k), n_status[k])};
    return s;
  endfunction

endclass : jice_scoreboard
