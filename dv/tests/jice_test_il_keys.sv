// jice_test_il_keys: key commands under inline traffic ("Inline stream unit": admission
//                    waits on the hold flop, drain answer; "Memory and record formats",
//                    key-load port), with look-aside jobs and key rotation at the same time.
// Function: inline frames stream on two contexts (both directions, every mode) while
//           look-aside jobs run on the bring-up contexts; key commands race them:
//           - install of a new key on an inline context; install on a look-aside-only context
//             (rotation: the inline frames are not affected);
//           - zeroize of an inline context while its transmit frames stream (PN writes
//             pending): afterwards its attributes read zero (no PN write landed on the zeroed
//             word) and its frames end CTX_INVALID;
//           - zeroize-all; afterwards the attributes of both inline contexts read zero;
//           then keys again and frames on them.
//           A frame built before a command's answer carries two predictions of
//           jice_macsec_ref, under the context before the command and after it; its egress
//           must equal one of them entirely (never a mix of keys). Receive frames in the race
//           use PNs below the next PN with replay protection off, so either verdict leaves the
//           state unchanged and the later predictions hold. Over the frames of the racing
//           context, in arrival order: none taken in after the command's answer used the old
//           context, none out before the command's acceptance used the new one, and once one
//           used the new context no later one used the old. Look-aside jobs are checked by
//           jice_test_key_base (candidate keys per job, ordering rules).
class jice_test_il_keys extends jice_test_il_base;

  int unsigned               ca;
  int unsigned               cb;
  int unsigned               c_la;
  bit                        il_stop;
  // The race in progress: context (or every context), the context after the command.
  bit                        racing;
  bit                        race_every;
  int unsigned               race_ctx;
  jice_ctx_info_t            race_new;
  bit                        tx_only;
  logic           [PN_W-1:0] rx_pn[int unsigned];
  jice_il_frame              race_frames         [$];
  int unsigned               n_old_total;
  int unsigned               n_new_total;

  function new(string n, jice_env e);
    super.new(n, e);
    racing      = 1'b0;
    race_every  = 1'b0;
    tx_only     = 1'b0;
    n_old_total = 0;
    n_new_total = 0;
  endfunction

  // Context c as a frame built now meets it after the racing command: the command's key,
  // size and policy (install) or invalid (zeroize), the attributes as they are now.
  function jice_ctx_info_t after_cmd(jice_ctx_info_t now);
    jice_ctx_info_t x;
    x                = now;
    x.valid          = race_new.valid;
    x.key            = race_new.key;
    x.state.key_size = race_new.state.key_size;
    x.state.policy   = race_new.state.policy;
    return x;
  endfunction

  function jice_il_frame race_frame(int unsigned c);
    jice_ctx_info_t            cx_now;
    jice_il_frame              f;
    dir_e                      d;
    logic           [PN_W-1:0] pn;
    cx_now = env.il_seq.ctx_info(c);
    d      = (tx_only || $urandom_range(1, 0) == 1) ? DIR_ENC : DIR_DEC;
    if (d == DIR_ENC) pn = env.il_seq.next_tx_pn(c);
    else begin
      // Below the next PN (1000): with replay protection off, accepted or not, no update.
      rx_pn[c] = (rx_pn[c] >= 990) ? 1 : rx_pn[c] + 1;
      pn = rx_pn[c];
    end
    f = env.il_seq.frame(
        c,
        d,
        ms_mode_e'($urandom_range(
            3, 0
        )),
        $urandom_range(
            30, 0
        ),
        rand_aad(),
        tx_only ? $urandom_range(
            24, 0
        ) : env.il_seq.gen.rand_sec_len(
            300
        ),
        pn,
        0,
        "key race"
    );
    if (racing && (race_every || c == race_ctx)) begin
      void'(f.add_pred(after_cmd(cx_now), cfg.eng()));
      race_frames.push_back(f);
    end
    return f;
  endfunction

  task il_traffic();
    int unsigned c;
    while (!il_stop) begin
      if (env.il_seq.outstanding() < 4) begin
        c = tx_only ? ca : (($urandom_range(2, 0) == 0) ? cb : ca);
        env.il_seq.submit(race_frame(c));
      end else begin
        repeat (2) @(posedge env.ctl.clk);
      end
    end
  endtask

  task il_attrs(int unsigned c);
    env.il_seq.set_attrs(c, {$urandom, $urandom}, 64'd0, '1, 64'd1000, 32'd0, 1'b0);
    rx_pn[c] = 1;
  endtask

  // The ordering rules over the race frames of one command (accepted at t_acc and answered
  // at t_rsp, cycles of the stream links).
  function void check_race(string what, longint unsigned t_acc, longint unsigned t_rsp);
    bit           seen_new[int unsigned];
    int unsigned  n_old;
    int unsigned  n_new;
    int unsigned  n_amb;
    jice_il_frame f;
    int unsigned  c;
    n_old = 0;
    n_new = 0;
    n_amb = 0;
    foreach (race_frames[i]) begin
      f = race_frames[i];
      c = int'(f.sb.ctx);
      if (!f.checked || f.matched < 0) continue;
      if (jice_bytes::equal(
              f.pred[0].out, f.pred[1].out
          ) && f.pred[0].status == f.pred[1].status) begin
        n_amb++;
        continue;
      end
      if (f.matched == 0) n_old++;
      else n_new++;
      if (f.matched == 0 && f.t_in_first > t_rsp) begin
        jice_tb_log::error($sformatf(
                           "%s: %s taken in at %0d, after the answer at %0d, used the old context",
                           what,
                           f.describe(),
                           f.t_in_first,
                           t_rsp
                           ));
      end
      if (f.matched == 1 && f.egress.beat_hs[f.egress.beats()-1] < t_acc) begin
        jice_tb_log::error($sformatf(
                           {
                             "%s: %s out at %0d, before the command's acceptance at %0d, used ",
                             "the new context"
                           },
                           what,
                           f.describe(),
                           f.egress.beat_hs[f.egress.beats()-1],
                           t_acc
                           ));
      end
      if (f.matched == 0 && seen_new.exists(c)) begin
        jice_tb_log::error($sformatf(
                           "%s: %s used the old context after an earlier frame used the new one",
                           what,
                           f.describe()
                           ));
      end
      if (f.matched == 1) seen_new[c] = 1'b1;
    end
    jice_tb_log::info($sformatf(
                      {
                        "%s: %0d frames raced the command: %0d under the context before it, ",
                        "%0d after it, %0d the same under both"
                      },
                      what,
                      race_frames.size(),
                      n_old,
                      n_new,
                      n_amb
                      ));
    n_old_total += n_old;
    n_new_total += n_new;
    race_frames = {};
  endfunction

  // One key command racing inline frames (on c, or on every context) and look-aside jobs.
  task race(kcmd_e cmd, int unsigned c, key_size_e ks, logic [255:0] k, string what);
    longint unsigned t_acc;
    longint unsigned t_rsp;
    int              tag;
    env.phase_name = {"il_keys: ", what};
    race_ctx = c;
    race_every = (cmd == KCMD_ZEROIZE_ALL);
    race_new = (cmd == KCMD_INSTALL) ? info_of(ks, k, jice_ctx_table::allow_all()) : invalid_info();
    gen_stop = 1'b0;
    il_stop = 1'b0;
    racing = 1'b1;
    fork
      traffic();
      il_traffic();
    join_none
    repeat ($urandom_range(1200, 500)) @(posedge env.ctl.clk);
    key_event(cmd, c, ks, k, jice_ctx_table::allow_all());
    tag = ev_accept.size() - 1;
    t_rsp = env.axis_m.vif.cycle;
    t_acc = link_cycle(ev_accept[tag]);
    racing = 1'b0;
    case (cmd)
      KCMD_ZEROIZE: env.il_seq.zeroized(c);
      KCMD_ZEROIZE_ALL: env.il_seq.clear();
      default: ;
    endcase
    if (cmd == KCMD_ZEROIZE_ALL) gen_stop = 1'b1;
    repeat ($urandom_range(1200, 600)) @(posedge env.ctl.clk);
    gen_stop = 1'b1;
    il_stop  = 1'b1;
    env.wait_all();
    env.il_seq.wait_done();
    check_race(what, t_acc, t_rsp);
  endtask

  virtual task body();
    int unsigned vl [$];
    bit          ok;
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8);
    il_start(2);
    env.axis_s.ready_rate = 85;
    env.ctxs.valid_list(vl);
    ca   = vl[0];
    cb   = vl[1];
    c_la = vl[2];
    il_attrs(ca);
    il_attrs(cb);
    race(KCMD_INSTALL, ca, cfg.rand_ks(), jice_ctx_table::rand_key(), "install under traffic");
    phase_end("after the install", '{ca, cb});
    race(KCMD_INSTALL, c_la, cfg.rand_ks(), jice_ctx_table::rand_key(),
         "look-aside key rotation under inline traffic");
    race(KCMD_INSTALL, c_la, cfg.rand_ks(), jice_ctx_table::rand_key(),
         "second look-aside key rotation");
    phase_end("after the rotations", '{ca, cb});
    // Zeroize of ca with its transmit frames streaming: pending PN writes at the drain.
    tx_only = 1'b1;
    race(KCMD_ZEROIZE, ca, KS_128, '0, "zeroize under transmit traffic");
    tx_only = 1'b0;
    phase_end("after the zeroize", '{ca, cb});
    env.install(ca, cfg.rand_ks(), jice_ctx_table::rand_key());
    il_attrs(ca);
    race(KCMD_INSTALL, ca, cfg.rand_ks(), jice_ctx_table::rand_key(), "install after a zeroize");
    race(KCMD_ZEROIZE_ALL, 0, KS_128, '0, "zeroize-all under traffic");
    wait_idle("after the zeroize-all");
    env.il_seq.check_attrs(ca, "after the zeroize-all", ok);
    env.il_seq.check_attrs(cb, "after the zeroize-all", ok);
    check_tracked();
    // Keys again, frames on them.
    env.phase_name = "il_keys: keys again";
    env.install_random((cfg.num_ctx < 8) ? cfg.num_ctx : 8);
    env.ctxs.valid_list(vl);
    ca = vl[0];
    cb = vl[1];
    il_attrs(ca);
    il_attrs(cb);
    for (int k = 0; k < 16; k++) env.il_seq.submit(race_frame((k % 3 == 0) ? cb : ca));
    for (int k = 0; k < 8; k++) void'(env.build_submit(env.gen.rand_spec()));
    env.wait_all();
    phase_end("keys again", '{ca, cb});
    if (n_old_total == 0 || n_new_total == 0) begin
      jice_tb_log::error($sformatf(
                         "the races gave %0d frames under an old and %0d under a new context",
                         n_old_total,
                         n_new_total
                         ));
    end
    il_expect(100);
  endtask

endclass : jice_test_il_keys
