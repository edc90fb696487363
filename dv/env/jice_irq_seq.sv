// jice_irq_seq: interrupt handling of the top-level bench.
// Function: with the handler active, every time irq_o is high: read IRQ_STATUS, check that a
//           bit enabled in IRQ_ENABLE is set (irq_o is their OR; only this handler clears
//           them), clear the bits read (RW1C) and count them per source: per-queue coalesced
//           completion interrupts and halts, PN events, flush done, key-command done.
class jice_irq_seq;

  jice_tb_cfg                   cfg;
  jice_reg_seq                  regs;
  virtual jice_tb_ctl_if        ctl;
  jice_queue_seq                queues      [$];
  logic                  [31:0] enable_mask;
  bit                           active;
  bit                           busy;
  longint unsigned              n_irq;
  longint unsigned              n_key;
  longint unsigned              n_flush;
  longint unsigned              n_pn;
  longint unsigned              n_spurious;

  function new(jice_tb_cfg c, jice_reg_seq r, virtual jice_tb_ctl_if v);
    cfg         = c;
    regs        = r;
    ctl         = v;
    enable_mask = '0;
    active      = 1'b0;
    busy        = 1'b0;
    n_irq       = 0;
    n_key       = 0;
    n_flush     = 0;
    n_pn        = 0;
    n_spurious  = 0;
  endfunction

  // Every source of the configuration: completion and halt bits of each queue, flush, key.
  function logic [31:0] all_sources();
    logic [31:0] m;
    m = '0;
    for (int unsigned q = 0; q < cfg.num_queues; q++) begin
      m[IRQ_CPL_LSB+q]  = 1'b1;
      m[IRQ_HALT_LSB+q] = 1'b1;
    end
    m[IRQ_FLUSH_BIT] = 1'b1;
    m[IRQ_KEY_BIT]   = 1'b1;
    return m;
  endfunction

  task set_enable(logic [31:0] m);
    enable_mask = m;
    regs.wr(REG_IRQ_ENABLE, m);
  endtask

  // Reads IRQ_STATUS, counts and clears the bits read.
  task service(output logic [31:0] st);
    regs.rd(REG_IRQ_STATUS, st);
    if (st != 0) regs.wr(REG_IRQ_STATUS, st);
    n_irq++;
    foreach (queues[k]) begin
      if (st[IRQ_CPL_LSB+queues[k].qid]) queues[k].n_irq++;
      if (st[IRQ_HALT_LSB+queues[k].qid]) queues[k].n_halt_irq++;
    end
    if (st[IRQ_KEY_BIT]) n_key++;
    if (st[IRQ_FLUSH_BIT]) n_flush++;
    if (st[IRQ_PN_BIT]) n_pn++;
  endtask

  task run();
    logic [31:0] st;
    forever begin
      @(posedge ctl.clk);
      if (!active || !ctl.rst_n) continue;
      if (ctl.irq !== 1'b1) continue;
      busy = 1'b1;
      service(st);
      if ((st & enable_mask) == 0) begin
        n_spurious++;
        jice_tb_log::error($sformatf(
                           "irq_o high with IRQ_STATUS %h and IRQ_ENABLE %h", st, enable_mask));
      end
      // irq_o is registered: give the clear time to reach it.
      repeat (4) @(posedge ctl.clk);
      busy = 1'b0;
    end
  endtask

endclass : jice_irq_seq
