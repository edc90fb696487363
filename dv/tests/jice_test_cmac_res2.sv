// jice_test_cmac_res2: two CMAC chain results handed on in consecutive cycles ("AES-CMAC in
//                      the chain unit", "Ends of a CMAC chain"; "Chain unit and return path",
//                      "Results of chain jobs"; "Memory and record formats", "CMAC descriptor").
// Function: the performance tests' exact memory timing with a read latency of SLOW_LAT
//           cycles (R beats in AR order, one per cycle). Per round, one CMAC context, one
//           queue, one doorbell: a lead job (generate or verify, 65 .. 200 bytes at an odd
//           address: its first 64-byte read spans one bus beat more than a descriptor) and a
//           tail generate (1 byte .. one bus word, one beat), whose read, issued at most a
//           descriptor's beats after the lead's, queues behind it: the reads end in
//           consecutive cycles. With both reads issued the context is zeroized: each chain,
//           killed while it waits for its read, drains at that read's last beat, so the two
//           results (CTX_INVALID) go to the write DMA in consecutive cycles. Both jobs must
//           end CTX_INVALID, phase NONE, BYTES 0, MAC destination untouched (killed before
//           any step). Then the context is installed again and the same pair, random jobs and
//           a failing verify run to their ends. Every job is checked against the model.
//           Fails without CMAC_EN, when a kill comes after the lead's first beat was due, or
//           when no round ended the two reads in consecutive cycles at the memory.
class jice_test_cmac_res2 extends jice_test_cmac_base;

  localparam int unsigned SLOW_LAT = 200;
  localparam int unsigned ROUNDS_PER_KS = 2;
  localparam int unsigned KILL_MARGIN = 32;  // the kill lands within a few cycles of the take
  localparam longint unsigned WAIT_MAX = 100_000;

  int unsigned n_rounds;
  int unsigned n_b2b;  // rounds whose two reads ended in consecutive cycles at the memory

  function new(string n, jice_env e);
    super.new(n, e);
    n_rounds = 0;
    n_b2b    = 0;
  endfunction

  // The lead (long message at an odd address) and the tail (one-beat generate) of a round on
  // queue q and context c, predicted OK under the current key.
  function void pair(int unsigned q, int unsigned c, string what, output jice_job lead,
                     output jice_job tail);
    jice_job_spec s;
    s = env.gen.cmac_spec(q, c, dir_e'($urandom_range(1, 0)), $urandom_range(200, 65),
                          $urandom_range(16, 4));
    s.align = 1;
    s.align_exact = 1'b1;
    lead = submit_cmac(s, ST_OK, {what, " lead"});
    s = env.gen.cmac_spec(q, c, DIR_ENC, $urandom_range(cfg.axi_bytes, 1), $urandom_range(16, 4));
    s.align = 16;
    tail = submit_cmac(s, ST_OK, {what, " tail"});
  endfunction

  // A watch over the first n message bytes of job j (its AR and its last R beat).
  function jice_axi_err_rule watch_msg(jice_job j, int unsigned n, string what);
    longint unsigned a;
    a = j.src_segs[0].addr;
    return env.axi.add_rule(
        $sformatf("job %0d %s (watch)", j.id, what), 1'b0, a, a + longint'(n) - 1, AXI_OKAY, 0
    );
  endfunction

  // Waits until the read of w has been issued; 0 with an error after WAIT_MAX cycles.
  task wait_issued(jice_axi_err_rule w, output bit ok);
    longint unsigned t0;
    t0 = env.ctl.cycle;
    while (w.hits == 0 && env.ctl.cycle - t0 < WAIT_MAX) @(posedge env.ctl.clk);
    ok = (w.hits != 0);
    if (!ok) jice_tb_log::error({"test construction: no read of ", w.describe()});
  endtask

  // Fails unless job j ended killed in flight with nothing written (w: watches over its
  // buffers).
  function void expect_killed(jice_job j, jice_axi_err_rule w[$]);
    if (!j.completed || j.cpl.status != ST_CTX_INVALID || j.cpl.err_phase != PH_NONE ||
        j.cpl.bytes_written != 0) begin
      jice_tb_log::error($sformatf(
                         "%s: zeroized while it waited for its message, but %s",
                         j.describe(),
                         j.completed ? $sformatf(
                             "completed %s phase %s bytes %0d",
                             j.cpl.status.name(),
                             j.cpl.err_phase.name(),
                             j.cpl.bytes_written
                         ) : "no completion"
                         ));
    end
    foreach (w[k]) begin
      if (w[k].write && w[k].hits != 0) begin
        jice_tb_log::error($sformatf("%s: killed, but written: %s", j.describe(), w[k].describe()));
      end
      env.axi.remove_rule(w[k]);
    end
  endfunction

  // One round: the pair killed by a zeroize while both reads wait at the memory, then the
  // context installed again and used.
  task round(int unsigned q, int unsigned c, key_size_e ks, int unsigned r);
    jice_job          lead;
    jice_job          tail;
    jice_axi_err_rule wl;
    jice_axi_err_rule wt;
    jice_axi_err_rule wbl    [$];
    jice_axi_err_rule wbt    [$];
    longint unsigned  due;
    longint unsigned  n0;
    bit               ok;
    bit               done_z;
    string            what;
    what = $sformatf("round %0d", r);
    env.q[q].hold_submit = 1'b1;
    pair(q, c, {what, " killed"}, lead, tail);
    wl = watch_msg(lead, 64, "lead's first request");
    wt = watch_msg(tail, tail.spec.pld.size(), "tail's message");
    env.watch(lead, wbl);
    env.watch(tail, wbt);
    foreach (lead.refs[k]) lead.refs[k].allow_kill();
    foreach (tail.refs[k]) tail.refs[k].allow_kill();
    env.q[q].hold_submit = 1'b0;
    wait_issued(wt, ok);
    if (ok && wl.hits == 0) begin
      jice_tb_log::error({"test construction: ", what, ": the tail's read before the lead's"});
    end
    // The zeroize, taken while both chains wait for their reads.
    n0 = env.key.n_started;
    done_z = 1'b0;
    fork
      begin
        env.zeroize(c);
        done_z = 1'b1;
      end
    join_none
    while (!(env.key.n_started > n0 && env.key.accepted) && !done_z) @(posedge env.ctl.clk);
    due = wl.first_hit_cycle + longint'(SLOW_LAT);
    if (env.axi.cyc + longint'(KILL_MARGIN) > due) begin
      jice_tb_log::error($sformatf(
                         "test construction: %s: zeroize taken at memory cycle %0d, %s %0d",
                         what,
                         env.axi.cyc,
                         "the lead's first beat due at",
                         due
                         ));
    end
    while (!done_z) @(posedge env.ctl.clk);
    wait_mine();
    expect_killed(lead, wbl);
    expect_killed(tail, wbt);
    jice_tb_log::info($sformatf(
                      {
                        "%s: queue %0d, lead %0d bytes at %h, reads issued at %0d and %0d, ",
                        "last beats at %0d and %0d"
                      },
                      what,
                      q,
                      lead.spec.pld.size(),
                      lead.src_segs[0].addr,
                      wl.first_hit_cycle,
                      wt.first_hit_cycle,
                      wl.rd_done_cycle,
                      wt.rd_done_cycle
                      ));
    if (wt.rd_done_cycle == wl.rd_done_cycle + 1) n_b2b++;
    n_rounds++;
    env.axi.remove_rule(wl);
    env.axi.remove_rule(wt);
    // The context again, with a new key: the same pair, random jobs and a failing verify,
    // each to its end.
    install_cmac(c, ks);
    env.q[q].hold_submit = 1'b1;
    pair(q, c, {what, " after the install"}, lead, tail);
    env.q[q].hold_submit = 1'b0;
    cmac_on(c, 4, {what, " random job"});
    void'(submit_cmac(
        env.gen.cmac_spec(
            rand_q(), c, DIR_DEC, $urandom_range(100, 1), $urandom_range(16, 4), 1
        ),
        ST_AUTH_FAIL,
        {
          what, " verify with a wrong MAC"
        }
    ));
    wait_mine();
  endtask

  virtual task body();
    key_size_e   ks[$];
    int unsigned c;
    int unsigned r;
    if (!require_cmac()) return;
    env.axi.set_exact_timing(SLOW_LAT, PERF_B_LAT);
    bringup(2);
    sizes(ks);
    foreach (env.q[k]) env.q[k].batch_all = 1'b1;
    env.regs.engine_enable(1'b1);
    r = 0;
    foreach (ks[i]) begin
      new_cmac(ks[i], c);
      for (int unsigned k = 0; k < ROUNDS_PER_KS; k++) begin
        env.phase_name = $sformatf("cmac res2: round %0d, AES-%s", r, ks_name(ks[i]));
        round(r % cfg.num_queues, c, ks[i], r);
        r++;
      end
    end
    env.wait_all(200_000);
    check_perf_memory("cmac_res2");
    expect_cmac_checked(n_cmac);
    jice_tb_log::info($sformatf(
                      "cmac_res2: %0d rounds, %0d with the two reads ending in consecutive cycles",
                      n_rounds,
                      n_b2b
                      ));
    if (n_b2b == 0) begin
      jice_tb_log::error("no round ended the lead's and the tail's reads in consecutive cycles");
    end
  endtask

endclass : jice_test_cmac_res2
