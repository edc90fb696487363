// jice_test_il_scapy: the inline acceptance of the requirement's frame-protection use case:
//                     every frame of dv/tests/cases/macsec_vectors.txt (built and protected
//                     with scapy's MACsec layer by dv/tests/gen_macsec.py) through the port.
// Function: vectors in batches of up to 32 contexts (NUM_CTX at body-controller), one context
//           per vector: its key installed over the key-load port, its attributes (SCI, last
//           transmitted PN, PN threshold, receive next PN, window, replay enable) written
//           through the context attribute window; then the batch's frames driven with random
//           ingress gaps and egress backpressure. Each egress frame is compared byte for
//           byte, with its TUSER status and context, against the reference model and against
//           the file's egress and status; a transmit frame that passes is received back
//           through the port on its context (the clear frame must come out, status OK).
//           After each batch: every context's attributes read back against the model and the
//           file's PN after the frame, the seven statistics counters and the PN event FIFO.
//           A vector of a key size the configuration lacks (AES-192 at body-controller): the
//           model, given the vector's context, must predict POLICY_DENIED with the payload
//           zeroed; through the port the install is refused (BAD_KEY_SIZE) and the frame meets
//           an invalid context (CTX_INVALID, as the model predicts). Fails unless forged
//           frames were flagged AUTH_FAIL, replayed ones REPLAY and transmit PN errors
//           PN_INVALID, and unless every frame was checked. +macsec_vectors=<path> selects
//           another file.
class jice_test_il_scapy extends jice_test_base;

  localparam int unsigned MAX_BATCH = 32;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  // Interrupts on, the inline port enabled, frames with 0..6 idle cycles between them,
  // ingress TVALID at 85 percent, egress TREADY at 80 percent.
  task vector_port();
    env.irq_on();
    env.il_seq.enable(1'b1);
    env.il_seq.gap_min    = 0;
    env.il_seq.gap_max    = 6;
    env.axis_m.valid_rate = 85;
    env.axis_s.ready_rate = 80;
  endtask

  virtual task body();
    jice_il_vectors v;
    string          path;
    int unsigned    batch;
    int unsigned    first;
    int unsigned    n_frames;
    int unsigned    n_back;
    int unsigned    n_unsup;
    int unsigned    n_file   [int];
    v = new();
    if (!$value$plusargs("macsec_vectors=%s", path)) path = "dv/tests/cases/macsec_vectors.txt";
    if (!v.read(path)) return;
    vector_port();
    batch    = (cfg.num_ctx < MAX_BATCH) ? cfg.num_ctx : MAX_BATCH;
    n_frames = 0;
    n_back   = 0;
    n_unsup  = 0;
    first    = 0;
    foreach (v.vec[k]) begin
      int st;
      st = int'(v.vec[k].status);
      if (n_file.exists(st)) n_file[st]++;
      else n_file[st] = 1;
    end
    while (first < v.vec.size()) begin
      int unsigned last;
      last = (first + batch < v.vec.size()) ? first + batch : v.vec.size();
      env.phase_name = $sformatf("il_scapy: vectors %0d..%0d", first + 1, last);
      run_batch(v, first, last, n_frames, n_back, n_unsup);
      first = last;
    end
    jice_tb_log::info($sformatf(
                      {
                        "il_scapy: %0d vector frames and %0d round trips through the port ",
                        "(%0d of a key size the configuration lacks); %s"
                      },
                      n_frames,
                      n_back,
                      n_unsup,
                      env.il_sb.summary()
                      ));
    env.il_expect_checked(n_frames + n_back);
    // Forged, replayed and PN-invalid frames of the file must have been flagged as such.
    foreach (n_file[st]) begin
      status_e     e;
      int unsigned want;
      e    = status_e'(st);
      want = (n_file[st] > n_unsup) ? n_file[st] - n_unsup : 0;
      if (e == ST_OK) continue;
      if (!env.il_sb.n_status.exists(st) || env.il_sb.n_status[st] < longint'(want)) begin
        jice_tb_log::error($sformatf(
                           "il_scapy: %0d frames of the file are %s, %0d flagged so",
                           n_file[st],
                           e.name(),
                           env.il_sb.n_status.exists(
                               st
                           ) ? env.il_sb.n_status[st] : 0
                           ));
      end
    end
    if (!n_file.exists(int'(ST_AUTH_FAIL)) || !n_file.exists(int'(ST_REPLAY))) begin
      jice_tb_log::error("il_scapy: the vector file has no forged or no replayed frame");
    end
  endtask

  // Context of batch slot k, spread over the configuration's contexts.
  // The context's PN field after a vector's frame, read back over APB, against the file:
  // the last transmitted PN (transmit) or the receive next PN (receive).
  function void check_state_pn(jice_il_vector x, ctx_state_t got);
    if (x.dir == DIR_ENC && got.tx_pn !== x.state_pn) begin
      jice_tb_log::error(
          $sformatf("%s: last transmitted PN %h, file %h", x.describe(), got.tx_pn, x.state_pn));
    end
    if (x.dir == DIR_DEC && got.rx_next_pn !== x.state_pn) begin
      jice_tb_log::error(
          $sformatf("%s: receive next PN %h, file %h", x.describe(), got.rx_next_pn, x.state_pn));
    end
  endfunction

  function int unsigned slot_ctx(int unsigned k, int unsigned batch);
    return k * (cfg.num_ctx / batch);
  endfunction

  task run_batch(jice_il_vectors v, int unsigned first, int unsigned last,
                 inout int unsigned n_frames, inout int unsigned n_back,
                 inout int unsigned n_unsup);
    int unsigned           batch;
    int unsigned           c;
    jice_il_vector         x;
    jice_il_frame          f;
    jice_il_frame          b;
    il_sideband_t          s;
    jice_ctx_info_t        vc;
    jice_macsec_ref        m;
    ctx_state_t            got;
    logic           [31:0] cst;
    bit                    ok;
    batch = (cfg.num_ctx < MAX_BATCH) ? cfg.num_ctx : MAX_BATCH;
    // Contexts: key and attributes of each vector.
    for (int unsigned k = first; k < last; k++) begin
      x = v.vec[k];
      c = slot_ctx(k - first, batch);
      if (cfg.ks_ok(x.ks)) begin
        env.install(c, x.ks, jice_bytes::to_key(x.key));
      end else begin
        env.zeroize(c);
        env.il_seq.zeroized(c);
        env.install(c, x.ks, jice_bytes::to_key(x.key));  // refused: BAD_KEY_SIZE
      end
      env.il_seq.write_attrs(c, x.ctx_state());
    end
    // Frames, in vector order.
    for (int unsigned k = first; k < last; k++) begin
      x = v.vec[k];
      c = slot_ctx(k - first, batch);
      s = x.sideband(c);
      f = env.il_seq.build(x.ingress, s, x.name);
      if (cfg.ks_ok(x.ks)) begin
        f.has_exp    = 1'b1;
        f.exp_out    = x.egress;
        f.exp_status = x.status;
        if (x.dir == DIR_ENC && f.pred[0].pn_event != x.pn_flag) begin
          jice_tb_log::error($sformatf(
                             "%s: model PN threshold flag %0d, file %0d",
                             x.describe(),
                             f.pred[0].pn_event,
                             x.pn_flag
                             ));
        end
      end else begin
        // The model with the vector's own context: refused for its key size.
        vc.valid = 1'b1;
        vc.key = jice_bytes::to_key(x.key);
        vc.state = x.ctx_state();
        vc.state.key_size = x.ks;
        vc.state.policy = jice_ctx_table::allow_all();
        vc.state.has_key = 1'b1;
        m = new();
        m.process(x.ingress, s, vc, cfg.eng());
        if (m.status != ST_POLICY_DENIED || m.stat_inc != 7'b010_0000 || m.state_changed) begin
          jice_tb_log::error(
              $sformatf(
              "%s: model gives %s for a key size outside AES_KS_MASK", x.describe(), m.status.name()
              ));
        end
        if (f.pred[0].status != ST_CTX_INVALID) begin
          jice_tb_log::error(
              $sformatf(
              "%s: model gives %s on the refused context", x.describe(), f.pred[0].status.name()));
        end
        n_unsup++;
      end
      env.il_seq.submit(f);
      n_frames++;
      // Round trip: the protected frame received back on the same context.
      if (cfg.ks_ok(x.ks) && x.dir == DIR_ENC && x.status == ST_OK) begin
        s.dir        = DIR_DEC;
        b            = env.il_seq.build(x.egress, s, {x.name, "-back"});
        b.has_exp    = 1'b1;
        b.exp_out    = x.ingress;
        b.exp_status = ST_OK;
        env.il_seq.submit(b);
        n_back++;
      end
    end
    env.il_seq.wait_done();
    // State read back: the model's and the file's PN after the frame.
    for (int unsigned k = first; k < last; k++) begin
      x = v.vec[k];
      c = slot_ctx(k - first, batch);
      env.il_seq.read_attrs(c, got, cst);
      ok = env.il_seq.attrs_equal(c, got, {"after ", x.describe()});
      if (!cfg.ks_ok(x.ks)) continue;
      if (!cst[CTXST_VALID_BIT]) jice_tb_log::error({x.describe(), ": context not valid"});
      check_state_pn(x, got);
    end
    env.il_sb.check_stats($sformatf("after vectors %0d..%0d", first + 1, last));
    env.il_sb.check_pn_events($sformatf("after vectors %0d..%0d", first + 1, last));
  endtask

endclass : jice_test_il_scapy
