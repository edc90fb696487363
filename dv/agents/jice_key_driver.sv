// jice_key_driver: key-load port driver of the top-level bench (in place of the HSM).
// Function: one command at a time (a semaphore orders the callers): the request is held
//           valid until accepted, then the response is taken with random backpressure on its
//           ready (rsp_rate percent of the cycles high). command() returns the response and
//           the cycle the request was accepted; accepted is set in that cycle so that a test
//           can act while the command is in progress. The response is checked: one response
//           per request, the request's context index, and the status the specification
//           gives ("Memory and record formats", key-load port): BAD_CMD for the reserved
//           command, BAD_INDEX for a context at or above NUM_CTX (install, zeroize),
//           BAD_KEY_SIZE for a key size outside AES_KS_MASK (install), else DONE.
class jice_key_driver;

  virtual jice_tb_key_if vif;
  jice_tb_cfg            cfg;
  semaphore              lock;
  int unsigned           rsp_rate;
  int unsigned           timeout;
  bit                    busy;
  bit                    accepted;
  longint unsigned       accept_cycle;
  longint unsigned       n_cmds;
  longint unsigned       n_started;
  longint unsigned       last_activity;
  longint unsigned       cyc;

  function new(jice_tb_cfg c, virtual jice_tb_key_if v);
    cfg            = c;
    vif            = v;
    lock           = new(1);
    rsp_rate       = 70;
    timeout        = 200_000;
    busy           = 1'b0;
    accepted       = 1'b0;
    n_cmds         = 0;
    n_started      = 0;
    last_activity  = 0;
    cyc            = 0;
    vif.req_valid  = 1'b0;
    vif.req_cmd    = '0;
    vif.req_ctx    = '0;
    vif.req_size   = '0;
    vif.req_key    = '0;
    vif.req_policy = '0;
    vif.rsp_ready  = 1'b0;
  endfunction

  // Response expected from the specification for a command.
  function krsp_e expected(kcmd_e cmd, int unsigned ctx, key_size_e ks);
    if (cmd == KCMD_RSVD) return KRSP_BAD_CMD;
    if (cmd == KCMD_ZEROIZE_ALL) return KRSP_DONE;
    if (ctx >= cfg.num_ctx) return KRSP_BAD_INDEX;
    if (cmd == KCMD_INSTALL && !cfg.ks_ok(ks)) return KRSP_BAD_KEY_SIZE;
    return KRSP_DONE;
  endfunction

  // Watches the response channel outside commands: a response without a request is an
  // error. Also keeps rsp_ready random while idle.
  task monitor();
    forever begin
      @(posedge vif.clk);
      cyc++;
      if (!vif.rst_n) continue;
      if (!busy && vif.rsp_valid === 1'b1) begin
        jice_tb_log::error("key-load port: response valid with no command in progress");
      end
    end
  endtask

  task command(kcmd_e cmd, int unsigned ctx, key_size_e ks, logic [255:0] key, policy_t pol,
               output krsp_t rsp, output longint unsigned acc_cycle);
    int unsigned n;
    lock.get(1);
    busy     = 1'b1;
    accepted = 1'b0;
    n_started++;
    @(posedge vif.clk);
    vif.req_valid  <= 1'b1;
    vif.req_cmd    <= 2'(cmd);
    vif.req_ctx    <= 8'(ctx);
    vif.req_size   <= 2'(ks);
    vif.req_key    <= key;
    vif.req_policy <= 16'(pol);
    n = 0;
    do begin
      @(posedge vif.clk);
      n++;
    end while (vif.req_ready !== 1'b1 && n < timeout);
    if (vif.req_ready !== 1'b1) begin
      jice_tb_log::error(
          $sformatf("key-load port: command %s not accepted in %0d cycles", cmd.name(), timeout));
    end
    accept_cycle  = cyc;
    acc_cycle     = cyc;
    accepted      = 1'b1;
    last_activity = cyc;
    vif.req_valid <= 1'b0;
    vif.req_key   <= '0;
    n = 0;
    forever begin
      vif.rsp_ready <= ($urandom_range(99, 0) < rsp_rate);
      @(posedge vif.clk);
      n++;
      if (vif.rsp_valid === 1'b1 && vif.rsp_ready === 1'b1) break;
      if (n >= timeout) break;
    end
    vif.rsp_ready <= 1'b0;
    if (n >= timeout) begin
      jice_tb_log::error(
          $sformatf(
          "key-load port: no response to %s ctx %0d in %0d cycles", cmd.name(), ctx, timeout));
      rsp = '0;
    end else begin
      rsp.status = krsp_e'(vif.rsp_status);
      rsp.ctx    = vif.rsp_ctx;
    end
    last_activity = cyc;
    n_cmds++;
    busy = 1'b0;
    lock.put(1);
  endtask

  // A command whose response is checked against the specification. Returns the status.
  task run_cmd(kcmd_e cmd, int unsigned ctx, key_size_e ks, logic [255:0] key, policy_t pol,
               output krsp_e st, output longint unsigned acc_cycle);
    krsp_t rsp;
    krsp_e exp;
    command(cmd, ctx, ks, key, pol, rsp, acc_cycle);
    exp = expected(cmd, ctx, ks);
    st  = rsp.status;
    if (rsp.status != exp) begin
      jice_tb_log::error($sformatf(
                         "key-load port: %s ctx %0d size %0d answered %s, expected %s",
                         cmd.name(),
                         ctx,
                         ks,
                         rsp.status.name(),
                         exp.name()
                         ));
    end
    if (cmd != KCMD_ZEROIZE_ALL && rsp.ctx != 8'(ctx)) begin
      jice_tb_log::error(
          $sformatf(
          "key-load port: %s response context %0d, expected %0d", cmd.name(), rsp.ctx, 8'(ctx)));
    end
  endtask

endclass : jice_key_driver
