// jice_test_il_stat_wrap: the inline statistics counters wrap ("Registers", "Inline
//                         statistics": all RC, 32 bits, wrapping).
// Function: 2^32 frames cannot be run, so with no frame in flight the bench presets every
//           counter close to 2^32 - 1 (jice_deposit: a force of the counter register in the
//           simulation only) and reads each back (the preset must show), then drives frames
//           that step every counter across the wrap: transmit frames below and at or above
//           the PN threshold (IL_TX_FRAMES, IL_PN_EXHAUST), good, forged and replayed receive
//           frames (IL_RX_FRAMES, IL_AUTH_FAIL, IL_REPLAY), bypass frames (IL_BYPASS) and
//           frames failing a check before the crypto (IL_DROP: PN 0, a context never
//           installed), each frame against jice_macsec_ref and with the status the test is
//           written for. Each counter must then read (preset + the model's increments) modulo
//           2^32, a value that has wrapped by construction; a second read the same value (the
//           project's RC: a read does not clear); a write clears it (reads 0 afterwards, no
//           frame in flight). Three rounds: random presets 2^32-1 .. 2^32-3, every counter at
//           2^32-1, and presets 2^32 - n .. for n up to the round's increments (one counter
//           wrapping to exactly 0).
class jice_test_il_stat_wrap extends jice_test_il_base;

  localparam int unsigned N_STATS = 7;

  int unsigned c0;
  int unsigned c_none;
  string names[N_STATS];

  function new(string n, jice_env e);
    super.new(n, e);
    foreach (names[k]) names[k] = jice_il_scoreboard::stat_name(k);
  endfunction

  // Frames of one round, every counter stepped n_each or more times, the kinds in a random
  // order (each frame is predicted from the context as the frames built before it leave it,
  // so they are sent in build order).
  function void round_frames(int unsigned n_each, ref jice_il_frame fs[$]);
    jice_il_frame f;
    ctx_state_t   a;
    int unsigned  kinds  [$];
    int unsigned  n_drop;
    for (int unsigned k = 0; k < 2 * n_each; k++) kinds.push_back(0);
    for (int unsigned r = 1; r <= 5; r++)
    for (int unsigned k = 0; k < n_each; k++) kinds.push_back(r);
    kinds.shuffle();
    fs     = {};
    n_drop = 0;
    foreach (kinds[i]) begin
      a = env.il_seq.attr(c0);
      case (kinds[i])
        // Transmit: the threshold is n_each + 1 above the last PN, so half of them count in
        // IL_PN_EXHAUST as well (and one crosses it).
        0: begin
          f = tx(
              c0,
              env.il_seq.next_tx_pn(
                  c0
              ),
              $urandom_range(
                  40, 0
              ),
              pick_mode(),
              $urandom_range(
                  20, 0
              ),
              rand_aad(),
              "transmit"
          );
          intend(f, ST_OK);
        end
        1: begin
          f = rx(
              c0,
              a.rx_next_pn,
              $urandom_range(
                  40, 0
              ),
              pick_mode(),
              $urandom_range(
                  20, 0
              ),
              rand_aad(),
              jice_il_gen::FORGE_NONE,
              "receive good"
          );
          intend(f, ST_OK);
        end
        2: begin
          f = rx(
              c0,
              a.rx_next_pn + 64'($urandom_range(
                  100, 1
              )),
              $urandom_range(
                  40, 0
              ),
              MS_CONF,
              0,
              20,
              jice_il_gen::FORGE_ICV,
              "receive forged"
          );
          intend(f, ST_AUTH_FAIL);
        end
        3: begin
          f = rx(
              c0,
              a.rx_next_pn - 64'(a.replay_win) - 64'($urandom_range(
                  20, 1
              )),
              $urandom_range(
                  40, 0
              ),
              MS_CONF,
              0,
              20,
              jice_il_gen::FORGE_NONE,
              "receive replayed"
          );
          intend(f, ST_REPLAY);
        end
        4: begin
          f = env.il_seq.frame(
              c0,
              dir_e'($urandom_range(
                  1, 0
              )),
              MS_BYPASS,
              0,
              20,
              $urandom_range(
                  40, 0
              ),
              64'($urandom),
              0,
              "bypass"
          );
          intend(f, ST_OK);
        end
        default: begin
          if (n_drop % 2 == 0) begin
            f = tx(c0, 64'd0, $urandom_range(40, 0), MS_CONF, 0, 28, "transmit PN 0");
            intend(f, ST_PN_INVALID);
          end else begin
            f = tx(c_none, 64'd5, $urandom_range(40, 0), MS_CONF, 0, 28, "context not installed");
            intend(f, ST_CTX_INVALID);
          end
          n_drop++;
        end
      endcase
      fs.push_back(f);
    end
  endfunction

  // check_attrs logs each mismatch as an error itself; its result flag is not needed here.
  bit ok_dummy;

  // One round: preset, frames, then every counter read twice, cleared and read again.
  task round(string what, logic [31:0] preset[N_STATS], int unsigned n_each);
    jice_il_frame           fs      [      $];
    logic            [31:0] v;
    logic            [31:0] v2;
    longint unsigned        inc     [N_STATS];
    logic            [32:0] sum;
    bit              [ 6:0] all_sel;
    env.phase_name = {"il_stat_wrap: ", what};
    // Transmit threshold n_each PNs ahead, so that the second half of the round's transmit
    // frames is at or above it.
    env.il_seq.set_attrs(c0, 64'h1215_3524_C089_5E81, env.il_seq.attr(c0).tx_pn, env.il_seq.attr(c0
                         ).tx_pn + 64'(n_each + 1), env.il_seq.attr(c0).rx_next_pn, 32'd4, 1'b1);
    wait_idle({what, ": before the preset"});
    all_sel = '1;
    jice_deposit::preset_stats(all_sel, preset);
    jice_deposit::wait_done(env.ctl);
    foreach (preset[k]) begin
      env.regs.rd(REG_IL_TX_FRAMES + 12'(4 * k), v);
      if (v !== preset[k]) begin
        jice_tb_log::error($sformatf(
                           "%s: %s reads %h after the bench preset %h (preset not applied)",
                           what,
                           names[k],
                           v,
                           preset[k]
                           ));
      end
    end
    round_frames(n_each, fs);
    submit_all(fs);
    env.il_seq.wait_done();
    wait_idle(what);
    repeat (20) @(posedge env.ctl.clk);
    foreach (inc[k]) inc[k] = env.il_sb.stat_exp[k];
    for (int unsigned k = 0; k < N_STATS; k++) begin
      sum = 33'(preset[k]) + 33'(inc[k]);
      if (!sum[32]) begin
        jice_tb_log::error($sformatf(
                           "test construction: %s preset %h plus %0d increments does not wrap",
                           names[k],
                           preset[k],
                           inc[k]
                           ));
      end
      env.regs.rd(REG_IL_TX_FRAMES + 12'(4 * k), v);
      env.regs.rd(REG_IL_TX_FRAMES + 12'(4 * k), v2);
      if (v !== sum[31:0]) begin
        jice_tb_log::error($sformatf(
                           "%s: %s reads %h, expected %h (preset %h + %0d frames, modulo 2^32)",
                           what,
                           names[k],
                           v,
                           sum[31:0],
                           preset[k],
                           inc[k]
                           ));
      end else begin
        jice_tb_log::info(
            $sformatf(
            "%s: %s preset %h + %0d = %h after the wrap", what, names[k], preset[k], inc[k], v));
      end
      if (v2 !== v) begin
        jice_tb_log::error(
            $sformatf("%s: %s reads %h, then %h (a read must not change it)", what, names[k], v, v2
            ));
      end
      env.regs.wr(REG_IL_TX_FRAMES + 12'(4 * k), $urandom);
      env.regs.rd(REG_IL_TX_FRAMES + 12'(4 * k), v);
      if (v !== 32'd0) begin
        jice_tb_log::error($sformatf(
                           "%s: %s reads %h after a write (RC: cleared)", what, names[k], v));
      end
      env.il_sb.stat_exp[k] = 0;
    end
    env.il_sb.check_pn_events(what);
    env.il_seq.check_attrs(c0, what, ok_dummy);
  endtask

  virtual task body();
    logic [31:0] pre[N_STATS];
    int unsigned n_each;
    env.phase_name = "il_stat_wrap: set-up";
    il_start();
    c0 = cfg.num_ctx - 1;
    c_none = cfg.num_ctx / 2;
    env.install(c0, cfg.rand_ks(), jice_ctx_table::rand_key());
    env.il_seq.set_attrs(c0, 64'h1215_3524_C089_5E81, 64'd100, '1, 64'd500, 32'd4, 1'b1);
    n_each = 4;
    foreach (pre[k]) pre[k] = 32'hFFFF_FFFF - 32'($urandom_range(2, 0));
    round("presets 2^32-1 .. 2^32-3", pre, n_each);
    foreach (pre[k]) pre[k] = 32'hFFFF_FFFF;
    round("every counter at 2^32-1", pre, n_each);
    // 2^32 - n: the counter lands on n' - n after n' increments; IL_TX_FRAMES (2 n_each per
    // round) and IL_PN_EXHAUST (n_each) exactly on 0.
    foreach (pre[k]) pre[k] = 32'(0) - 32'($urandom_range(n_each, 1));
    pre[0] = 32'(0) - 32'(2 * n_each);
    pre[6] = 32'(0) - 32'(n_each);
    round("presets 2^32 - n, two counters landing on 0", pre, n_each);
    il_expect(3 * 7 * n_each);
  endtask

endclass : jice_test_il_stat_wrap
