// jice_queue_seq: one descriptor queue as software drives it: ring setup, job submission,
//                 doorbells, completion polling.
// Function: setup() places the descriptor ring (2^dr_log2 entries, 64-byte aligned) and the
//           completion ring (2^cr_log2 entries) in memory and programs the queue's registers
//           (bases, sizes, Q_CTRL with enable, WRR weight, AxPROT, AxCACHE) as the shipped
//           driver's ring setup does: ring registers written, DR_CONS and CR_PROD read, the
//           completion ring prepared (every entry zero, PHASE 1 in the entries below
//           CR_PROD, where the first lap starts: "Formats", completion record), DR_PROD set to
//           DR_CONS and CR_CONS to CR_PROD, ENABLE. The submitter writes pending jobs into
//           free descriptor entries (DR_CONS is read back when the ring looks full) and rings
//           the doorbell (Q_DR_PROD) once per batch. The poller watches the completion entry
//           at its consumer index until its phase bit equals the expected one (1 on the
//           first lap, flipping on each wrap), hands the record with the job at the head of
//           the ring order to the scoreboard, and writes Q_CR_CONS in batches; now and then it
//           reads Q_CR_PROD and checks that every entry it counts is already in memory.
//           Errors injected in the descriptor read or the completion write are placed here,
//           where the ring addresses are known, and so are the AXI agent's regions of the
//           rings and job buffers with the queue's AxCACHE and AxPROT. ring_setup() moves or
//           resizes the rings of a running queue by the same steps, after ENABLE cleared and
//           IDLE; abandon() gives up the jobs left in the old descriptor ring.
class jice_queue_seq;

  int unsigned qid;
  jice_tb_cfg cfg;
  jice_mem_model mem;
  jice_reg_seq regs;
  jice_scoreboard sb;
  jice_addr_alloc alloc;
  jice_axi_mem_agent axi;
  virtual jice_tb_ctl_if ctl;

  longint unsigned dr_base;
  longint unsigned cr_base;
  int unsigned dr_log2;
  int unsigned cr_log2;
  int unsigned weight;
  logic [2:0] axprot;
  logic [3:0] axcache;
  bit configured;
  bit enabled;

  int unsigned prod;  // next descriptor entry to fill
  int unsigned cons_seen;  // DR_CONS as last read
  int unsigned cr_idx;  // next completion entry to poll
  bit cr_phase;  // phase bit expected at cr_idx
  int unsigned cr_cons_written;  // last Q_CR_CONS written
  int unsigned cr_seq_next;  // completion order number of the next submitted job
  int unsigned cr_seq_done;  // completion order number at cr_idx
  jice_job pending[$];
  jice_job inflight[$];  // submitted, in ring order, completion not yet seen
  longint unsigned n_submitted;
  longint unsigned n_doorbells;  // Q_DR_PROD writes of the submitter
  longint unsigned n_completed;
  longint unsigned n_irq_cpl;  // completions of descriptors with the IRQ bit
  longint unsigned last_cpl_cycle;
  int unsigned n_cons_writes;
  bit hold_submit;
  bit hold_poll;
  bit poll_busy;
  bit submit_busy;
  int unsigned batch_max;
  bit batch_all;  // one doorbell for every pending job that fits (else 1..batch_max)
  int unsigned coal_cnt;
  int unsigned coal_timer;
  longint unsigned n_irq;  // coalesced interrupts seen for this queue
  longint unsigned n_halt_irq;

  function new(int unsigned q, jice_tb_cfg c, jice_mem_model m, jice_reg_seq r, jice_scoreboard s,
               jice_addr_alloc a, jice_axi_mem_agent x, virtual jice_tb_ctl_if v);
    qid        = q;
    cfg        = c;
    mem        = m;
    regs       = r;
    sb         = s;
    alloc      = a;
    axi        = x;
    ctl        = v;
    configured = 1'b0;
    enabled    = 1'b0;
    batch_max  = 8;
    batch_all  = 1'b0;
    coal_cnt   = 1;
    coal_timer = 0;
    reset_state();
  endfunction

  // Software indices as they are after a core reset.
  function void reset_state();
    prod            = 0;
    cons_seen       = 0;
    cr_idx          = 0;
    cr_phase        = 1'b1;
    cr_cons_written = 0;
    cr_seq_next     = 0;
    cr_seq_done     = 0;
    pending         = {};
    inflight        = {};
    n_submitted     = 0;
    n_doorbells     = 0;
    n_completed     = 0;
    n_irq_cpl       = 0;
    last_cpl_cycle  = 0;
    n_cons_writes   = 0;
    hold_submit     = 1'b0;
    hold_poll       = 1'b0;
    poll_busy       = 1'b0;
    submit_busy     = 1'b0;
    n_irq           = 0;
    n_halt_irq      = 0;
  endfunction

  function int unsigned dr_mask();
    return (1 << dr_log2) - 1;
  endfunction

  function int unsigned cr_mask();
    return (1 << cr_log2) - 1;
  endfunction

  function longint unsigned cr_addr(int unsigned idx);
    return cr_base + 64'(16 * int'(idx & cr_mask()));
  endfunction

  function longint unsigned dr_addr(int unsigned idx);
    return dr_base + 64'(64 * int'(idx & dr_mask()));
  endfunction

  function logic [31:0] qctrl(bit en, bit stop, bit flush);
    return jice_reg_seq::qctrl_word(en, stop, flush, weight, axprot, axcache);
  endfunction

  function int unsigned outstanding();
    return pending.size() + inflight.size();
  endfunction

  // Places the rings (at dr_base_i and cr_base_i when not zero: memory the caller placed) and
  // programs the queue; the queue is enabled at the end when en is set.
  task setup(int unsigned dr_log2_i, int unsigned cr_log2_i, int unsigned weight_i,
             logic [2:0] axprot_i, logic [3:0] axcache_i, bit en = 1'b1,
             longint unsigned dr_base_i = 0, longint unsigned cr_base_i = 0);
    dr_log2 = dr_log2_i;
    cr_log2 = cr_log2_i;
    weight  = weight_i;
    axprot  = axprot_i;
    axcache = axcache_i;
    dr_base = (dr_base_i != 0) ? dr_base_i : alloc.get(64 << dr_log2, 64, 0);
    cr_base = (cr_base_i != 0) ? cr_base_i : alloc.get(16 << cr_log2, 16, 0);
    sb.add_ring(cr_base, cr_base + 64'(16 << cr_log2) - 1);
    ring_attr();
    regs.wr(regs.qaddr(qid, Q_CTRL), qctrl(1'b0, 1'b0, 1'b0));
    program_rings(1'b1, 1'b1);
    regs.set_coalescing(qid, coal_cnt, coal_timer);
    configured = 1'b1;
    if (en) enable(1'b1);
  endtask

  // The AXI agent's regions of the rings, with the queue's AxCACHE and AxPROT.
  function void ring_attr();
    axi.drop_attr(-1 - int'(qid));
    axi.add_attr(-1 - int'(qid), dr_base, dr_base + 64'(64 << dr_log2) - 1, axcache, axprot);
    axi.add_attr(-1 - int'(qid), cr_base, cr_base + 64'(16 << cr_log2) - 1, axcache, axprot);
  endfunction

  // The ring setup of a disabled, idle queue after the ring registers: the registers of the
  // descriptor ring (wr_dr) and of the completion ring (wr_cr) written from dr_base, dr_log2,
  // cr_base and cr_log2; DR_CONS and CR_PROD read, which the writes have made entries of the
  // new rings ("Registers", per-queue registers); a completion ring that was written is
  // prepared for its first lap, which starts at CR_PROD: every entry zero, PHASE 1 in the
  // entries below CR_PROD, which are first written on the second lap with PHASE 0
  // ("Formats", completion record); then DR_PROD set to DR_CONS and CR_CONS to CR_PROD.
  // A completion ring that was not written goes on in its lap.
  task program_rings(bit wr_dr, bit wr_cr);
    bytes_t             ring;
    logic        [31:0] v;
    int unsigned        dr_cons;
    int unsigned        cr_prod;
    if (wr_dr) write_ring(Q_DR_BASE_LO, Q_DR_BASE_HI, Q_DR_SIZE, dr_base, dr_log2);
    if (wr_cr) write_ring(Q_CR_BASE_LO, Q_CR_BASE_HI, Q_CR_SIZE, cr_base, cr_log2);
    regs.rd(regs.qaddr(qid, Q_DR_CONS), v);
    dr_cons = int'(v[15:0]);
    regs.rd(regs.qaddr(qid, Q_CR_PROD), v);
    cr_prod   = int'(v[15:0]);
    prod      = dr_cons & dr_mask();
    cons_seen = prod;
    cr_idx    = cr_prod & cr_mask();
    if (wr_cr) begin
      for (int unsigned k = 0; k < (16 << cr_log2); k++) ring.push_back(8'h00);
      for (int unsigned k = 0; k < cr_idx; k++) ring[16*k+11] = 8'h80;
      mem.write_bytes(cr_base, ring);
      cr_phase = 1'b1;
    end
    regs.wr(regs.qaddr(qid, Q_DR_PROD), 32'(dr_cons));
    regs.wr(regs.qaddr(qid, Q_CR_CONS), 32'(cr_prod));
    cr_cons_written = cr_idx;
    // Completion order numbers stay increasing and congruent to the entry index.
    cr_seq_next += (cr_idx - cr_seq_next) & cr_mask();
    cr_seq_done = cr_seq_next;
  endtask

  // The registers of one ring (offsets of its BASE_LO, BASE_HI and SIZE): base, log2 entries.
  task write_ring(logic [11:0] base_lo, logic [11:0] base_hi, logic [11:0] size,
                  longint unsigned base, int unsigned log2);
    regs.wr(regs.qaddr(qid, base_lo), base[31:0]);
    regs.wr(regs.qaddr(qid, base_hi), base[63:32]);
    regs.wr(regs.qaddr(qid, size), 32'(log2));
  endtask

  task enable(bit en);
    regs.wr(regs.qaddr(qid, Q_CTRL), qctrl(en, 1'b0, 1'b0));
    enabled = en;
  endtask

  // Moves or resizes the rings of a set-up queue by the procedure of the specification
  // ("Registers", per-queue registers) as the shipped driver's ring setup does it: ENABLE
  // cleared, IDLE waited for, then program_rings() for the rings that are written, ENABLE
  // set. Software then fills the descriptor entry DR_CONS and polls the completion entry
  // CR_PROD, both modulo the new ring sizes, a written completion ring from its first lap
  // (PHASE 1). new_dr, new_cr: that ring's registers are written with the base and log2
  // given (also the values they hold: the ring starts anew all the same); the caller places
  // its memory. Every job of the queue must have completed or been given up (abandon()).
  // ok: the queue went idle.
  task ring_setup(bit new_dr, longint unsigned dr_base_i, int unsigned dr_log2_i, bit new_cr,
                  longint unsigned cr_base_i, int unsigned cr_log2_i, output bit ok);
    quiesce();
    if (outstanding() != 0) begin
      jice_tb_log::error($sformatf(
                         "queue %0d ring setup with %0d jobs outstanding", qid, outstanding()));
    end
    enable(1'b0);
    regs.wait_q_idle(qid, 400_000, ok);
    if (new_dr) begin
      dr_base = dr_base_i;
      dr_log2 = dr_log2_i;
    end
    if (new_cr) begin
      cr_base = cr_base_i;
      cr_log2 = cr_log2_i;
      sb.add_ring(cr_base, cr_base + 64'(16 << cr_log2) - 1);
    end
    program_rings(new_dr, new_cr);
    ring_attr();
    enable(1'b1);
    resume();
  endtask

  // Gives up the jobs submitted and not completed (descriptors left in a ring that is about
  // to be moved, fetched or not): they leave the ring order, their destination bytes are no
  // longer allowed to be written (the scoreboard reports any write of them), and their agent
  // rules and regions are removed. Call with the queue quiesced. Returns them.
  function void abandon(output jice_job js[$]);
    jice_job j;
    js = {};
    while (inflight.size() > 0) begin
      j = inflight.pop_front();
      sb.disallow(j);
      if (j.rule != null) axi.remove_rule(j.rule);
      axi.drop_attr(j.id);
      js.push_back(j);
    end
  endfunction

  // Places the agent rules of the errors injected in the descriptor read or the completion
  // write of a job about to be submitted.
  function void place_ring_error(jice_job j);
    longint unsigned a;
    if (j.inj.phase == PH_DESC) begin
      a = dr_addr(j.dr_idx);
      j.rule = axi.add_rule($sformatf("job %0d descriptor", j.id), 1'b0, a, a + 63, j.inj.resp, 1);
    end else if (j.inj.phase == PH_CPL_WR) begin
      a = cr_addr(j.cr_seq);
      j.rule = axi.add_rule($sformatf("job %0d completion", j.id), 1'b1, a, a + 15, j.inj.resp, 1);
    end
  endfunction

  task submitter();
    int unsigned            space;
    int unsigned            n;
    logic            [31:0] v;
    longint unsigned        t0;
    jice_job                batch [$];
    jice_job                j;
    forever begin
      submit_busy = 1'b0;
      if (hold_submit || pending.size() == 0 || !configured) begin
        @(posedge ctl.clk);
        continue;
      end
      submit_busy = 1'b1;
      space = dr_mask() - ((prod - cons_seen) & dr_mask());
      if (space == 0) begin
        regs.rd(regs.qaddr(qid, Q_DR_CONS), v);
        cons_seen = int'(v[15:0]) & dr_mask();
        space     = dr_mask() - ((prod - cons_seen) & dr_mask());
        if (space == 0) begin
          repeat (40) @(posedge ctl.clk);
          continue;
        end
      end
      n = batch_all ? pending.size() : $urandom_range(batch_max, 1);
      if (n > space) n = space;
      if (n > pending.size()) n = pending.size();
      t0    = ctl.cycle;
      batch = {};
      for (int unsigned k = 0; k < n; k++) begin
        j                = pending.pop_front();
        j.dr_idx         = prod;
        j.cr_seq         = cr_seq_next++;
        j.doorbell_start = t0;
        place_ring_error(j);
        foreach (j.alloc_lo[i]) axi.add_attr(j.id, j.alloc_lo[i], j.alloc_hi[i], axcache, axprot);
        mem.write_desc(dr_addr(prod), j.desc);
        prod = (prod + 1) & dr_mask();
        j.submitted = 1'b1;
        inflight.push_back(j);
        batch.push_back(j);
      end
      regs.wr(regs.qaddr(qid, Q_DR_PROD), 32'(prod));
      n_doorbells++;
      foreach (batch[k]) batch[k].doorbell_done = ctl.cycle;
      n_submitted += longint'(n);
    end
  endtask

  // Takes one completion record at cr_idx if it is there; returns 1 when it did.
  function bit take_one();
    longint unsigned a;
    byte unsigned    b11;
    cpl_t            rec;
    jice_job         j;
    if (inflight.size() == 0) return 1'b0;
    a   = cr_addr(cr_idx);
    b11 = mem.read_byte(a + 11);
    if (b11[7] != cr_phase) return 1'b0;
    rec          = mem.read_cpl(a);
    j            = inflight.pop_front();
    j.cpl        = rec;
    j.completed  = 1'b1;
    j.done_cycle = ctl.cycle;
    void'(sb.check_job(j, rec, cr_phase));
    if (j.desc.ctrl.irq) n_irq_cpl++;
    if (j.rule != null) axi.remove_rule(j.rule);
    axi.drop_attr(j.id);
    if (j.spec.keep_out) keep_output(j);
    release_job(j);
    advance_cr();
    n_completed++;
    last_cpl_cycle = ctl.cycle;
    return 1'b1;
  endfunction

  function void advance_cr();
    cr_idx = (cr_idx + 1) & cr_mask();
    if (cr_idx == 0) cr_phase = ~cr_phase;
    cr_seq_done++;
  endfunction

  // Reads the job's output bytes (payload length, along its destination) into out_got.
  function void keep_output(jice_job j);
    longint unsigned a;
    j.out_got = {};
    if (j.refs.size() == 0) return;
    for (int unsigned o = 0; o < j.spec.pld.size(); o++) begin
      if (!j.refs[0].dst_addr(o, a)) break;
      j.out_got.push_back(mem.read_byte(a));
    end
  endfunction

  // Frees the job's buffers in the sparse memory.
  function void release_job(jice_job j);
    foreach (j.alloc_lo[k]) begin
      for (longint unsigned a = j.alloc_lo[k]; a <= j.alloc_hi[k]; a++) mem.mem.delete(a);
    end
  endfunction

  task poller();
    int unsigned got;
    forever begin
      @(posedge ctl.clk);
      if (hold_poll || !configured) continue;
      poll_busy = 1'b1;
      got = 0;
      while (got < 8 && take_one()) got++;
      if (cr_idx != cr_cons_written) begin
        if ((got > 0 && (((cr_idx - cr_cons_written) & cr_mask()) >= ((cr_mask() + 1) / 2)
                         || inflight.size() == 0))
            || (got == 0 && ctl.cycle - last_cpl_cycle > 64)) begin
          update_cr_cons();
        end
      end
      poll_busy = 1'b0;
    end
  endtask

  // Completion record writes of this queue whose B response the memory has not yet sent.
  function int unsigned cpl_b_pending();
    int unsigned n;
    n = 0;
    foreach (axi.b_q[k]) begin
      if (axi.b_q[k].addr >= cr_base && axi.b_q[k].addr < cr_base + 64'(16 << cr_log2)) n++;
    end
    return n;
  endfunction

  // Writes Q_CR_CONS; every fourth time first reads Q_CR_PROD and checks that the entries it
  // counts beyond the consumer index are already written.
  task update_cr_cons();
    logic        [31:0] v;
    int unsigned        p;
    int unsigned        d;
    bit                 ph;
    n_cons_writes++;
    if ((n_cons_writes % 4) == 0) begin
      regs.rd(regs.qaddr(qid, Q_CR_PROD), v);
      p = int'(v[15:0]);
      if ((p & ~cr_mask()) != 0) begin
        jice_tb_log::error(
            $sformatf("queue %0d: Q_CR_PROD %h beyond the ring size %0d", qid, p, cr_mask() + 1));
      end
      d  = (p - cr_idx) & cr_mask();
      ph = cr_phase;
      // Q_CR_PROD follows each record's B response, so it may lag behind the records already
      // seen in memory by as many as have their B outstanding at the memory (plus two for a
      // B taken while the read was crossing): that is not a count beyond cr_idx.
      if (((cr_idx - p) & cr_mask()) <= cpl_b_pending() + 2) d = 0;
      if (d <= inflight.size()) begin
        for (int unsigned k = 0; k < d; k++) begin
          int unsigned i;
          i = (cr_idx + k) & cr_mask();
          if (k > 0 && i == 0) ph = ~ph;
          if (mem.read_byte(cr_addr(i) + 11) >> 7 != 8'(ph)) begin
            jice_tb_log::error(
                $sformatf("queue %0d: Q_CR_PROD %0d counts entry %0d, not yet written", qid, p, i));
            break;
          end
        end
      end
    end
    regs.wr(regs.qaddr(qid, Q_CR_CONS), 32'(cr_idx));
    cr_cons_written = cr_idx;
  endtask

  // Stops the submitter and the poller at their next safe point and waits for it.
  task quiesce();
    hold_submit = 1'b1;
    hold_poll   = 1'b1;
    while (submit_busy || poll_busy) @(posedge ctl.clk);
  endtask

  task resume();
    hold_submit = 1'b0;
    hold_poll   = 1'b0;
  endtask

  task run();
    fork
      submitter();
      poller();
    join_none
  endtask

  // Final checks of the queue: nothing outstanding, indices as software counted them.
  task check_final();
    logic [31:0] v;
    if (!configured) return;
    regs.rd_check(regs.qaddr(qid, Q_DR_CONS), 32'(prod), 32'hFFFF, $sformatf(
                  "queue %0d Q_DR_CONS", qid));
    regs.rd_check(regs.qaddr(qid, Q_CR_PROD), 32'(cr_idx), 32'hFFFF, $sformatf(
                  "queue %0d Q_CR_PROD", qid));
    regs.q_status(qid, v);
    if (!v[QSTAT_IDLE_BIT] || v[QSTAT_INFLIGHT_LSB+:6] != 0 || v[QSTAT_HALTED_BIT]) begin
      jice_tb_log::error($sformatf(
                         "queue %0d at the end: Q_STATUS %h (idle %0d, halted %0d, %0d in flight)",
                         qid,
                         v,
                         v[QSTAT_IDLE_BIT],
                         v[QSTAT_HALTED_BIT],
                         v[QSTAT_INFLIGHT_LSB+:6]
                         ));
    end
    // The entry after the last completion must not look like a new one.
    if ((mem.read_byte(cr_addr(cr_idx) + 11) >> 7) == 8'(cr_phase)) begin
      jice_tb_log::error(
          $sformatf("queue %0d: completion entry %0d written with no job for it", qid, cr_idx));
    end
  endtask

endclass : jice_queue_seq
