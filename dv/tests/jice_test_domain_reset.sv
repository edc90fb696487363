// jice_test_domain_reset: reset of one clock domain while the other runs ("APB4 register
//                         file", clock domains and the crossing; "Common cells",
//                         jice_hs_cdc reset rules).
// Function:
//   - APB reset under traffic: random look-aside jobs run on every queue; in each of
//     +RESETS=N trials (default 40) the test takes the APB, starts one access (a CTX_CMD
//     READ of a valid context, whose core-side service includes an attribute access; a read
//     of ID; a write of CTX_SEL; a read of an unmapped address) and pulses presetn_i at a
//     random time inside it, for 2..6 APB periods. The access either ends before the reset
//     with PREADY and the specified PSLVERR and data, or the master abandons it. After the
//     release the next accesses must answer within the timeout: ID and VERSION read their
//     values, CTX_SEL reads the value last written or the one of an abandoned write, an
//     unmapped address gives PSLVERR with zero data. The jobs keep running: every one must
//     match the model. The test fails unless some trial made the crossing drop the answer
//     of a request it was serving (the condition of the cover point jice_hs_cdc.dst_drop_c).
//   - Core reset during an APB access, twice: the queues and the interrupt handler are held,
//     a read of ID or VERSION is started and rst_ni is pulsed at a random time inside it;
//     the access must end with PREADY (it waits for the core), no PSLVERR and the register's
//     value. Then keys and queues are set up again and random jobs must match the model.
class jice_test_domain_reset extends jice_test_base;

  bit                 gen_stop;
  int unsigned        n_sub;
  logic        [31:0] ctx_sel;  // CTX_SEL as last written by a completed write

  function new(string n, jice_env e);
    super.new(n, e);
    n_sub   = 0;
    ctx_sel = '0;
  endfunction

  task traffic();
    while (!gen_stop) begin
      if (env.outstanding() < 32) begin
        void'(env.build_submit(env.gen.rand_spec()));
        n_sub++;
      end else begin
        repeat (8) @(posedge env.ctl.clk);
      end
    end
  endtask

  // An unmapped register address of this configuration.
  function logic [11:0] unmapped();
    int unsigned a;
    do a = 4 * $urandom_range(1023, 0); while (env.regs.access_of(a) != jice_reg_seq::ACC_NONE);
    return 12'(a);
  endfunction

  // presetn_i low after d tenths of a ns, for p APB periods (released at a random phase).
  task apb_reset_pulse(int unsigned d, int unsigned p);
    repeat (d) #(0.1);
    env.ctl.presetn = 1'b0;
    repeat (p) @(posedge env.ctl.pclk);
    repeat ($urandom_range(90, 5)) #(0.1);
    env.ctl.presetn = 1'b1;
  endtask

  // After an APB reset: the next accesses answer as specified.
  task check_after(string what, bit sel_written, logic [31:0] sel_val);
    logic [31:0] v;
    bit          err;
    env.apb.xfer_held(1'b0, REG_ID, 32'h0, 4'h0, v, err);
    if (env.apb.last_abandoned || err || v !== JICE_ID_VALUE) begin
      jice_tb_log::error($sformatf("%s: ID reads %h (PSLVERR %0d)", what, v, err));
    end
    env.apb.xfer_held(1'b0, REG_VERSION, 32'h0, 4'h0, v, err);
    if (err || v !== JICE_VERSION_VALUE) begin
      jice_tb_log::error($sformatf("%s: VERSION reads %h (PSLVERR %0d)", what, v, err));
    end
    env.apb.xfer_held(1'b0, REG_CTX_SEL, 32'h0, 4'h0, v, err);
    if (err || (v[7:0] !== ctx_sel[7:0] && !(sel_written && v[7:0] === sel_val[7:0]))) begin
      jice_tb_log::error($sformatf(
                         "%s: CTX_SEL reads %h, expected %h%s",
                         what,
                         v,
                         ctx_sel,
                         sel_written ? $sformatf(
                             " or %h", sel_val
                         ) : ""
                         ));
    end
    ctx_sel = v;
    env.apb.xfer_held(1'b0, unmapped(), 32'h0, 4'h0, v, err);
    if (!err || v !== 32'h0) begin
      jice_tb_log::error($sformatf("%s: unmapped read gives PSLVERR %0d, data %h", what, err, v));
    end
  endtask

  // One trial: an access of kind k with an APB reset pulse inside it.
  task apb_trial(int unsigned t, int unsigned k, int unsigned c);
    logic  [31:0] v;
    logic  [31:0] wv;
    logic  [11:0] a;
    bit           wr;
    bit           err;
    bit           exp_err;
    string        what;
    wr      = 1'b0;
    wv      = '0;
    exp_err = 1'b0;
    case (k)
      0: begin
        // Context window read: CTX_SEL first (a plain access), then CTX_CMD READ.
        env.apb.xfer_held(1'b1, REG_CTX_SEL, 32'(c), 4'hF, v, err);
        if (err) jice_tb_log::error("CTX_SEL write: PSLVERR");
        ctx_sel = 32'(c);
        a = REG_CTX_CMD;
        wr = 1'b1;
        wv = 32'h1 << CTXCMD_READ_BIT;
      end
      1: a = REG_ID;
      2: begin
        a  = REG_CTX_SEL;
        wr = 1'b1;
        wv = 32'($urandom_range(cfg.num_ctx - 1, 0));
      end
      default: begin
        a       = unmapped();
        exp_err = 1'b1;
      end
    endcase
    what = $sformatf("APB reset trial %0d (%s %h)", t, wr ? "write" : "read", a);
    fork
      env.apb.xfer_held(wr, a, wv, wr ? 4'hF : 4'h0, v, err);
      begin
        // From the setup phase on: the request crosses in about 2 APB periods and is served
        // in a few to about 20 core cycles.
        wait (env.apb.apb.psel === 1'b1);
        apb_reset_pulse($urandom_range(600, 0), $urandom_range(6, 2));
      end
    join
    if (!env.apb.last_abandoned) begin
      if (err != exp_err) begin
        jice_tb_log::error($sformatf("%s: PSLVERR %0d, expected %0d", what, err, exp_err));
      end
      if (k == 1 && v !== JICE_ID_VALUE) jice_tb_log::error($sformatf("%s: reads %h", what, v));
      if (exp_err && v !== 32'h0)
        jice_tb_log::error($sformatf("%s: data %h with PSLVERR", what, v));
      if (k == 2) ctx_sel = wv;
    end
    check_after(what, k == 2 && env.apb.last_abandoned, wv);
  endtask

  task apb_resets(int unsigned n);
    int unsigned vl[$];
    longint unsigned drops0;
    longint unsigned aband0;
    drops0 = jice_probe::n_cdc_drop;
    aband0 = env.apb.n_abandoned;
    for (int unsigned t = 0; t < n; t++) begin
      env.ctxs.valid_list(vl);
      repeat ($urandom_range(1500, 200)) @(posedge env.ctl.clk);
      env.apb.lock.get(1);
      env.apb.allow_abandon = 1'b1;
      apb_trial(t, (t % 2 == 0) ? 0 : 1 + ((t / 2) % 3), vl[$urandom_range(vl.size()-1, 0)]);
      env.apb.allow_abandon = 1'b0;
      env.apb.lock.put(1);
    end
    jice_tb_log::info($sformatf(
                      "%0d APB resets: %0d accesses abandoned, %0d answers dropped by the crossing",
                      n,
                      env.apb.n_abandoned - aband0,
                      jice_probe::n_cdc_drop - drops0
                      ));
    if (jice_probe::n_cdc_drop == drops0) begin
      jice_tb_log::error(
          "no APB reset fell while the crossing served a request (test precondition)");
    end
  endtask

  // A core reset inside a read of a constant register.
  task core_trial(int unsigned t);
    logic            [31:0] v;
    logic            [11:0] a;
    logic            [31:0] exp;
    bit                     err;
    longint unsigned        t0;
    longint unsigned        t1;
    a   = (t % 2 == 0) ? REG_ID : REG_VERSION;
    exp = (t % 2 == 0) ? JICE_ID_VALUE : JICE_VERSION_VALUE;
    foreach (env.q[k]) env.q[k].quiesce();
    env.irq.active = 1'b0;
    while (env.irq.busy) @(posedge env.ctl.clk);
    fork
      begin
        env.apb.xfer(1'b0, a, 32'h0, 4'h0, v, err);
        t1 = env.ctl.cycle;
      end
      begin
        wait (env.apb.apb.psel === 1'b1);
        repeat ($urandom_range(400, 0)) #(0.1);
        t0 = env.ctl.cycle;
        env.core_reset($urandom_range(40, 5), 1'b0);
      end
    join
    jice_tb_log::info(
        $sformatf(
        "core reset %0d at cycle %0d inside a read of %h, answered at cycle %0d", t, t0, a, t1));
    if (err || v !== exp) begin
      jice_tb_log::error(
          $sformatf("read of %h across a core reset: %h (PSLVERR %0d), expected %h", a, v, err, exp
          ));
    end
    ctx_sel = '0;
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8);
  endtask

  virtual task body();
    int unsigned n;
    if (!$value$plusargs("RESETS=%d", n)) n = 40;
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8);
    env.phase_name = "domain reset: APB resets under traffic";
    gen_stop = 1'b0;
    fork
      traffic();
    join_none
    apb_resets(n);
    gen_stop = 1'b1;
    env.wait_all();
    env.phase_name = "domain reset: core resets during an access";
    for (int unsigned t = 0; t < 2; t++) begin
      gen_stop = 1'b0;
      fork
        traffic();
      join_none
      repeat ($urandom_range(4000, 1500)) @(posedge env.ctl.clk);
      gen_stop = 1'b1;
      core_trial(t);
    end
    env.phase_name = "domain reset: clean run";
    run_random(40, 32);
    env.wait_all();
    expect_checked(40);
  endtask

endclass : jice_test_domain_reset
