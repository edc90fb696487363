// jice_test_iv_steal: IVs that are not 96 bits hashed on GHASH cycles left free by a streaming
//                     job.
// Function: rounds on one queue, rung together: a streaming job (1.5..4 KiB of payload, 96-bit
//           IV, both directions), then back-to-back short jobs whose IVs are not 96 bits
//           (every length 1..64 but 12 over the test, inline or by pointer; each J0 is a GHASH
//           of the IV that must use lane cycles between the streaming job's data groups), with
//           AAD and text of every residue modulo q in blocks ending in partial blocks, GMAC-only
//           and empty ones among them; jobs on the other queues around them. Every job must
//           match the reference model, and every job submitted must have been checked.
//           Precondition checks that fail the test: every short job of a round rung before its
//           streaming job completed, and every IV length used.
class jice_test_iv_steal extends jice_test_base;

  localparam int unsigned IV_MAX = 64;
  localparam int unsigned IV_96 = 12;

  int unsigned n_sub;

  function new(string n, jice_env e);
    super.new(n, e);
    n_sub = 0;
  endfunction

  function jice_job sub(jice_job_spec s);
    n_sub++;
    return env.build_submit(s);
  endfunction

  // A job on queue q with the given IV length, AAD and payload lengths and direction.
  function jice_job_spec spec(int unsigned q, int unsigned iv_n, int unsigned aad_n,
                              int unsigned pld_n, dir_e dir, string label);
    jice_job_spec s;
    bytes_t       pt;
    s           = env.gen.rand_spec(q);
    s.iv        = jice_job_gen::rand_bytes(iv_n);
    s.iv_inline = (iv_n <= 16) && ($urandom_range(1, 0) == 1);
    s.aad       = jice_job_gen::rand_bytes(aad_n);
    pt          = jice_job_gen::rand_bytes(pld_n);
    if (dir == DIR_DEC) env.gen.make_dec(s, pt);
    else begin
      s.dir  = DIR_ENC;
      s.pld  = pt;
      s.etag = {};
    end
    s.label = label;
    return s;
  endfunction

  // Lengths of r blocks, the last one partial (0 blocks: empty).
  function int unsigned part_len(int unsigned blocks);
    return (blocks == 0) ? 0 : 16 * (blocks - 1) + $urandom_range(15, 1);
  endfunction

  task round(int unsigned r, ref int unsigned iv_lens[$], ref bit used[IV_MAX+1]);
    jice_job     stream;
    jice_job     shorts [$];
    jice_job     j;
    int unsigned q;
    int unsigned iv_n;
    int unsigned a_b;
    int unsigned t_b;
    int unsigned aad_n;
    int unsigned pld_n;
    dir_e        dir;
    string       label;
    q = $urandom_range(cfg.num_queues - 1, 0);
    for (int unsigned k = 0; k < 2; k++) void'(sub(env.gen.rand_spec()));
    aad_n  = $urandom_range(48, 0);
    pld_n  = 1536 + $urandom_range(2560, 0);
    stream = sub(spec(q, IV_96, aad_n, pld_n, dir_e'(r % 2), "streaming job"));
    for (int unsigned k = 0; k < 8; k++) begin
      iv_n = (iv_lens.size() > 0) ? iv_lens.pop_front() : $urandom_range(IV_MAX, IV_96 + 1);
      used[iv_n] = 1'b1;
      // AAD and text residues modulo q in blocks: both partial, GMAC-only, empty.
      a_b = (k + r) % (cfg.lanes + 1);
      t_b = (k + 2 * r) % (cfg.lanes + 2);
      if (k == 6) t_b = 0;
      if (k == 7 && r % 2 == 1) begin
        a_b = 0;
        t_b = 0;
      end
      aad_n = part_len(a_b);
      pld_n = part_len(t_b);
      dir   = dir_e'($urandom_range(1, 0));
      label = $sformatf("IV %0d bytes behind a streaming job", iv_n);
      j     = sub(spec(q, iv_n, aad_n, pld_n, dir, label));
      shorts.push_back(j);
    end
    for (int unsigned k = 0; k < 2; k++) void'(sub(env.gen.rand_spec()));
    env.wait_all();
    foreach (shorts[k]) begin
      if (!shorts[k].submitted || shorts[k].doorbell_done > stream.done_cycle) begin
        jice_tb_log::error($sformatf(
                           "%s: rung at cycle %0d, after the streaming job completed at %0d",
                           shorts[k].describe(),
                           shorts[k].doorbell_done,
                           stream.done_cycle
                           ));
      end
    end
  endtask

  virtual task body();
    int unsigned iv_lens[       $];
    bit          used   [IV_MAX+1];
    int unsigned rounds;
    // Every IV length but 96 bits, in random order.
    for (int unsigned n = 1; n <= IV_MAX; n++) if (n != IV_96) iv_lens.push_back(n);
    iv_lens.shuffle();
    foreach (used[n]) used[n] = 1'b0;
    rounds = (iv_lens.size() + 7) / 8;
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8, 4, 6, 4, 6);
    for (int unsigned r = 0; r < rounds; r++) begin
      env.phase_name = $sformatf("IV hash behind a streaming job, round %0d", r);
      round(r, iv_lens, used);
    end
    for (int unsigned n = 1; n <= IV_MAX; n++) begin
      if (n != IV_96 && !used[n]) jice_tb_log::error($sformatf("IV length %0d never used", n));
    end
    expect_checked(n_sub);
    jice_tb_log::info($sformatf("%0d rounds of IVs behind a streaming job", rounds));
  endtask

endclass : jice_test_iv_steal
