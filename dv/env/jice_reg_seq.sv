// jice_reg_seq: register sequences of the top-level bench.
// Function: APB accesses by register name (jice_reg_pkg) with their PSLVERR checked: rd()
//           and wr() expect no error, rd_exp() and wr_exp() the error given. Helpers for the
//           per-queue registers, the engine enable, queue control (enable, stop, flush, weight,
//           AxPROT, AxCACHE), status reads and waits, coalescing, and the context attribute
//           window.
class jice_reg_seq;

  jice_apb_master        apb;
  jice_tb_cfg            cfg;
  virtual jice_tb_ctl_if ctl;

  function new(jice_tb_cfg c, jice_apb_master a, virtual jice_tb_ctl_if v);
    cfg = c;
    apb = a;
    ctl = v;
  endfunction

  static function logic [11:0] qaddr(int unsigned q, logic [11:0] off);
    return REG_Q_BASE + 12'(q) * REG_Q_STRIDE + off;
  endfunction

  task rd(logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb.read(addr, data, err);
    if (err) jice_tb_log::error($sformatf("APB read of %h: unexpected PSLVERR", addr));
  endtask

  task wr(logic [11:0] addr, logic [31:0] data);
    bit err;
    apb.write(addr, data, err);
    if (err) jice_tb_log::error($sformatf("APB write of %h <= %h: unexpected PSLVERR", addr, data));
  endtask

  task rd_exp(logic [11:0] addr, bit exp_err, output logic [31:0] data);
    bit err;
    apb.read(addr, data, err);
    if (err != exp_err) begin
      jice_tb_log::error($sformatf("APB read of %h: PSLVERR %0d, expected %0d", addr, err, exp_err
                         ));
    end
    if (err && data !== 32'h0) begin
      jice_tb_log::error($sformatf("APB read of %h with PSLVERR returned %h, not 0", addr, data));
    end
  endtask

  task wr_exp(logic [11:0] addr, logic [31:0] data, bit exp_err, input logic [3:0] strb = 4'b1111);
    bit err;
    apb.write(addr, data, err, strb);
    if (err != exp_err) begin
      jice_tb_log::error(
          $sformatf(
          "APB write of %h (strobes %b): PSLVERR %0d, expected %0d", addr, strb, err, exp_err));
    end
  endtask

  // Reads addr and compares with exp under mask.
  task rd_check(logic [11:0] addr, logic [31:0] exp, logic [31:0] mask, string what);
    logic [31:0] v;
    rd(addr, v);
    if ((v & mask) !== (exp & mask)) begin
      jice_tb_log::error($sformatf(
                         "%s (%h) reads %h, expected %h (mask %h)", what, addr, v, exp, mask));
    end
  endtask

  task engine_enable(bit en);
    logic [31:0] v;
    rd(REG_CTRL, v);
    v[CTRL_ENABLE_BIT] = en;
    wr(REG_CTRL, v);
  endtask

  static function logic [31:0] qctrl_word(bit enable, bit stop, bit flush, int unsigned weight,
                                          logic [2:0] axprot, logic [3:0] axcache);
    logic [31:0] v;
    v = '0;
    v[QCTRL_ENABLE_BIT] = enable;
    v[QCTRL_STOP_BIT] = stop;
    v[QCTRL_FLUSH_BIT] = flush;
    v[QCTRL_WEIGHT_LSB+:4] = 4'(weight);
    v[QCTRL_AXPROT_LSB+:3] = axprot;
    v[QCTRL_AXCACHE_LSB+:4] = axcache;
    return v;
  endfunction

  task q_status(int unsigned q, output logic [31:0] v);
    rd(qaddr(q, Q_STATUS), v);
  endtask

  // Waits until the queue reports IDLE with no job in flight; error after max_cycles.
  task wait_q_idle(int unsigned q, longint unsigned max_cycles, output bit ok);
    logic [31:0] v;
    longint unsigned t0;
    t0 = ctl.cycle;
    ok = 1'b0;
    forever begin
      q_status(q, v);
      if (v[QSTAT_IDLE_BIT] && v[QSTAT_INFLIGHT_LSB+:6] == 0) begin
        ok = 1'b1;
        return;
      end
      if (ctl.cycle - t0 > max_cycles) begin
        jice_tb_log::error($sformatf(
                           "queue %0d not idle after %0d cycles: Q_STATUS %h", q, max_cycles, v));
        return;
      end
      repeat (50) @(posedge ctl.clk);
    end
  endtask

  // Waits until STATUS.KEY_BUSY is low (reset initialization or a key command done).
  task wait_key_idle(longint unsigned max_cycles);
    logic [31:0] v;
    longint unsigned t0;
    t0 = ctl.cycle;
    forever begin
      rd(REG_STATUS, v);
      if (!v[STATUS_KEY_BUSY_BIT]) return;
      if (ctl.cycle - t0 > max_cycles) begin
        jice_tb_log::error($sformatf("STATUS.KEY_BUSY still set after %0d cycles", max_cycles));
        return;
      end
      repeat (50) @(posedge ctl.clk);
    end
  endtask

  task set_coalescing(int unsigned q, int unsigned cnt, int unsigned timer);
    wr(qaddr(q, Q_COAL_CNT), 32'(cnt & 8'hFF));
    wr(qaddr(q, Q_COAL_TIMER), 32'(timer & 24'hFF_FFFF));
  endtask

  // Context attribute window: READ command, then CTX_STATUS.
  task ctx_status(int unsigned c, output logic [31:0] st);
    wr(REG_CTX_SEL, 32'(c));
    wr(REG_CTX_CMD, 32'h1 << CTXCMD_READ_BIT);
    rd(REG_CTX_STATUS, st);
  endtask

endclass : jice_reg_seq
