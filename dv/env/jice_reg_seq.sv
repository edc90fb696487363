// jice_reg_seq: register sequences of the top-level bench.
// Function: APB accesses by register name (jice_reg_pkg) with their PSLVERR checked: rd()
//           and wr() expect no error, rd_exp() and wr_exp() the error given. Helpers for the
//           per-queue registers, the engine enable, queue control (enable, stop, flush, weight,
//           AxPROT, AxCACHE), status reads and waits, coalescing, the context attribute
//           window, the check of the inline registers while the inline port is idle, and
//           the register map (access type of every address).
class jice_reg_seq;

  jice_apb_master        apb;
  jice_tb_cfg            cfg;
  virtual jice_tb_ctl_if ctl;

  function new(jice_tb_cfg c, jice_apb_master a, virtual jice_tb_ctl_if v);
    cfg = c;
    apb = a;
    ctl = v;
  endfunction

  // The register map of the specification ("Registers"): access type of a byte address
  // for this configuration (per-queue registers of missing queues and addresses with
  // PADDR[1:0] not zero are unmapped).
  localparam int unsigned ACC_NONE = 0;
  localparam int unsigned ACC_RO = 1;
  localparam int unsigned ACC_RW = 2;
  localparam int unsigned ACC_W1C = 3;
  localparam int unsigned ACC_WO = 4;
  localparam int unsigned ACC_RC = 5;

  function int unsigned access_of(int unsigned a);
    int unsigned q;
    int unsigned o;
    if (a[1:0] != 2'b00) return ACC_NONE;
    case (a)
      32'(REG_ID), 32'(REG_VERSION), 32'(REG_CFG0), 32'(REG_CFG1), 32'(REG_CFG2),
      32'(REG_STATUS), 32'(REG_PN_EVT), 32'(REG_PN_EVT_CNT), 32'(REG_CTX_STATUS):
      return ACC_RO;
      32'(REG_CTRL), 32'(REG_IRQ_ENABLE), 32'(REG_CTX_SEL), 32'(REG_CTX_WMASK),
      32'(REG_CTX_SCI_LO), 32'(REG_CTX_SCI_HI), 32'(REG_CTX_TX_PN), 32'(REG_CTX_PN_THR),
      32'(REG_CTX_RX_PN), 32'(REG_CTX_WINDOW), 32'(REG_CTX_REPLAY), 32'(REG_CTX_TX_PN_HI),
      32'(REG_CTX_PN_THR_HI), 32'(REG_CTX_RX_PN_HI):
      return ACC_RW;
      32'(REG_IRQ_STATUS): return ACC_W1C;
      32'(REG_CTX_CMD): return ACC_WO;
      default: ;
    endcase
    if (a >= 32'(REG_IL_TX_FRAMES) && a <= 32'(REG_IL_PN_EXHAUST)) return ACC_RC;
    if (a >= 32'(REG_Q_BASE) && a < 32'(REG_Q_BASE) + 8 * 32'(REG_Q_STRIDE)) begin
      q = (a - 32'(REG_Q_BASE)) / 32'(REG_Q_STRIDE);
      o = (a - 32'(REG_Q_BASE)) % 32'(REG_Q_STRIDE);
      if (q >= cfg.num_queues) return ACC_NONE;
      case (o)
        32'(Q_STATUS), 32'(Q_DR_CONS), 32'(Q_CR_PROD): return ACC_RO;
        32'(Q_JOBS): return ACC_RC;
        32'(Q_CTRL), 32'(Q_DR_BASE_LO), 32'(Q_DR_BASE_HI), 32'(Q_DR_SIZE), 32'(Q_DR_PROD),
        32'(Q_CR_BASE_LO), 32'(Q_CR_BASE_HI), 32'(Q_CR_SIZE), 32'(Q_CR_CONS),
        32'(Q_COAL_CNT), 32'(Q_COAL_TIMER):
        return ACC_RW;
        default: return ACC_NONE;
      endcase
    end
    return ACC_NONE;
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

  // Waits until Q_CTRL.FLUSH of queue q reads 0 (the flush done); error after max_cycles.
  task wait_flush_done(int unsigned q, longint unsigned max_cycles);
    logic [31:0] v;
    longint unsigned t0;
    t0 = ctl.cycle;
    forever begin
      rd(qaddr(q, Q_CTRL), v);
      if (!v[QCTRL_FLUSH_BIT]) break;
      if (ctl.cycle - t0 > max_cycles) begin
        jice_tb_log::error($sformatf("queue %0d: FLUSH still set after %0d cycles", q, max_cycles));
        break;
      end
      repeat (40) @(posedge ctl.clk);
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

  // With no frame on the inline port since reset ("Registers": PN_EVT, PN_EVT_CNT, inline
  // statistics, IRQ_STATUS[16]): the event FIFO is empty (count 0, no overflow) and stays so
  // over PN_EVT reads, each of which returns VALID = 0; IRQ_STATUS[16] is clear and a write
  // of 1 to it leaves it clear; every statistics counter reads 0, and 0 again after a write
  // (RC: the write clears and is not an error).
  task inline_idle_check(string what);
    logic [31:0] v;
    rd_check(REG_PN_EVT_CNT, 32'h0, 32'h0000_011F, {"PN_EVT_CNT ", what});
    for (int k = 0; k < 3; k++) begin
      rd(REG_PN_EVT, v);
      if (v[PN_EVT_VALID_BIT] || $isunknown(v)) begin
        jice_tb_log::error($sformatf("PN_EVT %s reads %h with no inline frame", what, v));
      end
    end
    rd_check(REG_PN_EVT_CNT, 32'h0, 32'h0000_011F, {"PN_EVT_CNT after PN_EVT reads ", what});
    rd_check(REG_IRQ_STATUS, 32'h0, 32'h1 << IRQ_PN_BIT, {"IRQ_STATUS[16] ", what});
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_PN_BIT);
    rd_check(REG_IRQ_STATUS, 32'h0, 32'h1 << IRQ_PN_BIT, {"IRQ_STATUS[16] after W1C ", what});
    for (int unsigned a = 32'(REG_IL_TX_FRAMES); a <= 32'(REG_IL_PN_EXHAUST); a += 4) begin
      rd_check(12'(a), 32'h0, '1, {"inline statistics counter ", what});
      wr(12'(a), $urandom);
      rd_check(12'(a), 32'h0, '1, {"inline statistics counter after a write ", what});
    end
  endtask

endclass : jice_reg_seq
