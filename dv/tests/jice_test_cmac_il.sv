// jice_test_cmac_il: AES-CMAC jobs beside inline traffic, and inline frames on a CMAC context
//                    ("Memory and record formats", "CMAC descriptor (ALG 1)" and "Context
//                    usage"; "AES-CMAC in the chain unit"; "Inline stream unit", the usage
//                    check of the check stage).
// Function: 1. CMAC jobs on every queue in turn (both directions, the configuration's key
//              sizes, MAC lengths 4, 8, 16 and others, messages of every length class up to
//              4 KiB, a third with SG sources, a tenth of the verifies with a wrong MAC) while
//              inline frames of both directions and every protection mode run on two GCM
//              contexts; every job and frame checked against the model, and at least half of
//              the frames submitted while CMAC jobs were outstanding;
//           2. inline frames on a CMAC context whose policy allows inline frames, both
//              directions and every protection mode, while long CMAC jobs of that context run
//              on every queue: each frame ends POLICY_DENIED on its last beat, compared with
//              the model and with this test's own expectation written from the check rule
//              (header kept, every later byte zero, a zero ICV on transmit); the same frame
//              under usage GCM would pass (so the usage alone refuses it); bypass frames of
//              the context pass unchanged; good GCM frames in between; the CMAC jobs of the
//              context end OK (their MACs checked) and at least four refused frames left the
//              engine while they were outstanding.
//           Fails when the configuration builds no CMAC (CMAC_EN 0), when a queue got no CMAC
//           job, or when fewer jobs or frames were checked than submitted.
class jice_test_cmac_il extends jice_test_cmac_base;

  bit il_stop;
  int unsigned il_gcm[$];  // GCM contexts of the inline traffic
  int unsigned n_il;
  int unsigned n_il_busy;  // frames submitted while CMAC jobs of the test were outstanding
  int unsigned n_refused;
  int unsigned n_bypass;
  jice_il_frame refused[$];
  int unsigned turn;

  static int unsigned OTHER_TL[10] = '{5, 6, 7, 9, 10, 11, 12, 13, 14, 15};

  function new(string n, jice_env e);
    super.new(n, e);
    n_il      = 0;
    n_il_busy = 0;
    n_refused = 0;
    n_bypass  = 0;
    turn      = 0;
  endfunction

  // A frame on GCM context c that the model passes.
  function jice_il_frame good_frame(int unsigned c, dir_e d, string name);
    jice_il_frame f;
    f = env.il_seq.next_frame(c, d, 30, 300, name);
    intend(f, ST_OK);
    return f;
  endfunction

  function bit cmac_busy();
    foreach (mine[k]) if (!mine[k].completed) return 1'b1;
    return 1'b0;
  endfunction

  // Inline frames on the GCM contexts in turn until il_stop.
  task il_traffic();
    jice_il_frame f;
    int unsigned  k;
    k = 0;
    while (!il_stop) begin
      if (env.il_seq.outstanding() < 3) begin
        f = good_frame(il_gcm[k%il_gcm.size()], dir_e'(k % 2), "inline frame beside CMAC jobs");
        env.il_seq.submit(f);
        n_il++;
        if (cmac_busy()) n_il_busy++;
        k++;
      end else begin
        repeat (16) @(posedge env.ctl.clk);
      end
    end
  endtask

  // MAC lengths 4, 8, 16 and the others in turn; message lengths of every class.
  function int unsigned pick_tl(int unsigned k);
    case (k % 4)
      0: return 4;
      1: return 8;
      2: return 16;
      default: return OTHER_TL[$urandom_range(9, 0)];
    endcase
  endfunction

  function int unsigned pick_len(int unsigned k);
    case (k % 7)
      0: return 0;
      1: return $urandom_range(15, 1);
      2: return 16;
      3: return $urandom_range(63, 17);
      4: return 64;
      5: return 16 * $urandom_range(256, 17);
      default: return $urandom_range(255, 65);
    endcase
  endfunction

  // 1. CMAC jobs on every queue beside inline traffic on GCM contexts.
  task cmac_beside_inline(int unsigned cl[$], int unsigned n);
    jice_job_spec s;
    dir_e         d;
    int unsigned  c;
    bit           bad;
    for (int unsigned k = 0; k < n; k++) begin
      c = cl[k%cl.size()];
      d = dir_e'((k / cl.size()) % 2);
      bad = (d == DIR_DEC) && ($urandom_range(9, 0) == 0);
      s = env.gen.cmac_spec(turn % cfg.num_queues, c, d, pick_len(k), pick_tl(k / 2), bad ? 1 : 0);
      turn++;
      if ($urandom_range(2, 0) == 0) s.src_sg_n = $urandom_range(5, 1);
      s.irq = 1'($urandom_range(1, 0));
      void'(submit_cmac(s, bad ? ST_AUTH_FAIL : ST_OK, "CMAC job beside inline traffic"));
      while (env.outstanding() > 24) repeat (32) @(posedge env.ctl.clk);
    end
    wait_mine();
  endtask

  // A frame on CMAC context c that the usage refuses: the model gives POLICY_DENIED, the
  // model with the usage set to GCM gives OK, and the scoreboard also compares the egress with
  // jice_il_gen::zeroed_egress().
  function jice_il_frame deny(int unsigned c, dir_e d, ms_mode_e mode, string name);
    jice_il_frame              f;
    jice_ctx_info_t            cx;
    jice_macsec_ref            m;
    logic           [PN_W-1:0] pn;
    pn = (d == DIR_ENC) ? env.il_seq.next_tx_pn(c) : env.il_seq.attr(c).rx_next_pn;
    cx = env.il_seq.ctx_info(c);
    f = env.il_seq.frame(
        c,
        d,
        mode,
        $urandom_range(
            40, 0
        ),
        28,
        $urandom_range(
            200, 8
        ),
        pn,
        jice_il_gen::FORGE_NONE,
        name
    );
    intend(f, ST_POLICY_DENIED);
    f.has_exp      = 1'b1;
    f.exp_out      = jice_il_gen::zeroed_egress(f.ingress, f.sb);
    f.exp_status   = ST_POLICY_DENIED;
    cx.state.usage = USE_GCM;
    m              = new();
    m.process(f.ingress, f.sb, cx, cfg.eng());
    if (m.status != ST_OK) begin
      jice_tb_log::error($sformatf(
                         "test construction: %s under usage GCM gives %s (%s), not OK",
                         f.describe(),
                         m.status.name(),
                         m.reason
                         ));
    end
    return f;
  endfunction

  // 2. Frames on CMAC context cd while long CMAC jobs of cd run on every queue.
  task refuse_on_cmac(int unsigned cd);
    jice_job         jl        [$];
    jice_il_frame    f;
    longint unsigned first_db;
    longint unsigned last_done;
    int unsigned     n_in;
    int unsigned     k;
    for (int unsigned i = 0; i < 2 * cfg.num_queues && i < 12; i++) begin
      jl.push_back(submit_cmac(
                   env.gen.cmac_spec(
                       i % cfg.num_queues,
                       cd,
                       dir_e'(i % 2),
                       2048 + $urandom_range(
                           2048, 0
                       ),
                       pick_tl(
                           i)
                   ),
                   ST_OK,
                   "long CMAC job of the context that inline frames use"
                   ));
    end
    k = 0;
    while (cmac_busy() || k < 8) begin
      if (env.il_seq.outstanding() < 3) begin
        if (k % 3 == 2) begin
          f = good_frame(il_gcm[k%il_gcm.size()], dir_e'(k % 2), "GCM frame between refusals");
          n_il++;
        end else if (k % 11 == 7) begin
          // A bypass frame of the CMAC context: no check, passed unchanged.
          f = env.il_seq.frame(
              cd,
              dir_e'(k % 2),
              MS_BYPASS,
              0,
              28,
              $urandom_range(
                  100, 1
              ),
              '0,
              jice_il_gen::FORGE_NONE,
              "bypass frame on a CMAC context"
          );
          intend(f, ST_OK);
          n_bypass++;
        end else begin
          f = deny(cd, dir_e'(k % 2), ms_mode_e'(1 + (k % 3)), "inline frame on a CMAC context");
          refused.push_back(f);
          n_refused++;
        end
        env.il_seq.submit(f);
        k++;
      end else begin
        repeat (16) @(posedge env.ctl.clk);
      end
      if (k > 400) break;
    end
    wait_mine();
    env.il_seq.wait_done();
    // Overlap: refused frames that entered the engine after the first job's doorbell and
    // before the last job's completion.
    first_db  = jl[0].doorbell_start;
    last_done = 0;
    foreach (jl[i]) begin
      if (jl[i].doorbell_start < first_db) first_db = jl[i].doorbell_start;
      if (jl[i].done_cycle > last_done) last_done = jl[i].done_cycle;
      if (!jl[i].completed || jl[i].matched < 0 || jl[i].cpl.status != ST_OK) begin
        jice_tb_log::error($sformatf(
                           "%s: not completed OK beside the refused frames", jl[i].describe()));
      end
    end
    n_in = 0;
    foreach (refused[i]) begin
      if (refused[i].sent && refused[i].t_in_first > first_db && refused[i].t_in_last < last_done)
        n_in++;
    end
    jice_tb_log::info($sformatf(
                      {
                        "context %0d: %0d frames refused, %0d of them while its CMAC jobs ran; ",
                        "%0d bypass"
                      },
                      cd,
                      refused.size(),
                      n_in,
                      n_bypass
                      ));
    if (n_in < 4) begin
      jice_tb_log::error($sformatf(
                         "only %0d refused frames of the CMAC context while its jobs ran", n_in));
    end
  endtask

  virtual task body();
    key_size_e ks_l[$];
    int unsigned cl[$];
    int unsigned c;
    int unsigned cd;
    int unsigned vl[$];
    int unsigned n_sub;
    if (!require_cmac()) return;
    bringup(2);
    keep_valid();
    random_coalescing();
    env.ctxs.valid_list(vl);
    il_gcm = vl;
    env.il_seq.enable(1'b1);
    foreach (il_gcm[k]) begin
      env.il_seq.set_attrs(il_gcm[k], {$urandom, $urandom}, 64'd1, '1, 64'd1, 32'd64, 1'b1);
    end
    sizes(ks_l);
    foreach (ks_l[i]) begin
      new_cmac(ks_l[i], c);
      cl.push_back(c);
    end
    // 1.
    env.phase_name = "cmac il: CMAC jobs beside inline traffic";
    il_stop = 1'b0;
    fork
      il_traffic();
    join_none
    n_sub = 40 * cfg.num_queues;
    cmac_beside_inline(cl, n_sub);
    il_stop = 1'b1;
    env.il_seq.wait_done();
    if (2 * n_il_busy < n_il) begin
      jice_tb_log::error(
          $sformatf(
          "only %0d of %0d frames submitted while CMAC jobs were outstanding", n_il_busy, n_il));
    end
    for (int unsigned q = 0; q < cfg.num_queues; q++) begin
      if (!q_used.exists(q)) jice_tb_log::error($sformatf("queue %0d got no CMAC job", q));
    end
    // 2.
    env.phase_name = "cmac il: inline frames on a CMAC context";
    new_cmac(cfg.rand_ks(), cd);
    env.il_seq.set_attrs(cd, {$urandom, $urandom}, 64'd1, '1, 64'd1, 32'd64, 1'b1);
    refuse_on_cmac(cd);
    env.wait_all();
    expect_cmac_checked(n_cmac);
    env.il_expect_checked(n_il + n_refused + n_bypass);
    jice_tb_log::info($sformatf(
                      {
                        "%0d CMAC jobs, %0d GCM frames (%0d while CMAC jobs were outstanding), ",
                        "%0d refused"
                      },
                      n_cmac,
                      n_il,
                      n_il_busy,
                      n_refused
                      ));
  endtask

endclass : jice_test_cmac_il
