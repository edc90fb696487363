// jice_sched_jtab: job table of the queue scheduler.
// Function: free list of job slots (jice_fifo of slot numbers, filled by a counter after
//           reset); per slot, in flops: busy, abort, key use, queue and context (written at
//           the take), cookie, IRQ bit and status (written when the job is parsed), and
//           the consumers that have not yet received the job. A slot is allocated only when
//           every consumer has received its previous job. A flush sets abort for the busy
//           slots of its queue; release clears the slot. Drain compare over all slots.
// Latency:  allocation in the cycle of the take; lookup combinational; drain_busy_o
//           registered (covers the slots and the take of the previous cycle).
// Handshakes: none; alloc_i only with alloc_avail_o.
module jice_sched_jtab
  import jice_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 8,
    parameter int unsigned JOB_SLOTS = 16,
    localparam int unsigned QIDX_W = $clog2(NUM_QUEUES),
    localparam int unsigned SIDX_W = $clog2(JOB_SLOTS),
    localparam int unsigned NUM_OUTS = 3  // consumers: read DMA, formatter, write DMA
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // allocation at the take
    input  logic                                 alloc_i,
    input  logic    [    QIDX_W-1:0]             alloc_qid_i,
    input  logic    [     CTX_W-1:0]             alloc_ctx_i,
    input  logic                                 alloc_key_use_i,  // context valid at the take
    output logic                                 alloc_avail_o,
    output logic    [    SIDX_W-1:0]             alloc_slot_o,
    // parsed job
    input  logic                                 info_valid_i,
    input  logic    [    SIDX_W-1:0]             info_slot_i,
    input  logic    [          63:0]             info_cookie_i,
    input  logic                                 info_irq_i,
    input  status_e                              info_status_i,
    // job handed to a consumer
    input  logic    [  NUM_OUTS-1:0]             hand_i,
    input  logic    [  NUM_OUTS-1:0][SIDX_W-1:0] hand_slot_i,
    // release after the completion's B response
    input  logic                                 free_i,
    input  logic    [    SIDX_W-1:0]             free_slot_i,
    // flush of a stopped queue
    input  logic    [NUM_QUEUES-1:0]             flush_i,
    // lookup for the completion record
    input  logic    [    SIDX_W-1:0]             lk_slot_i,
    output logic    [          63:0]             lk_cookie_o,
    output logic    [     CTX_W-1:0]             lk_ctx_o,
    output logic                                 lk_irq_o,
    output status_e                              lk_status_o,
    // abort vector and drain query
    output logic    [ MAX_SLOTS-1:0]             abort_slot_o,
    input  logic    [     CTX_W-1:0]             drain_ctx_i,
    output logic                                 drain_busy_o,
    output logic    [ JOB_SLOTS-1:0]             busy_o
);

  `include "jice_assert.svh"

  localparam int unsigned CNT_W = $clog2(JOB_SLOTS + 1);

  `JICE_STATIC_ASSERT(g_chk_slots, JOB_SLOTS >= 2 && JOB_SLOTS <= MAX_SLOTS,
                      "jice_sched_jtab: JOB_SLOTS must be 2..MAX_SLOTS")

  // free list and its fill after reset
  logic                                  init_q;  // filling the free list
  logic    [   SIDX_W-1:0]               init_cnt_q;
  logic                                  fl_in_valid;
  logic                                  fl_in_ready;
  logic    [   SIDX_W-1:0]               fl_in_data;
  logic                                  fl_out_valid;
  logic    [   SIDX_W-1:0]               fl_out_data;
  logic    [    CNT_W-1:0]               fl_count;
  // per-slot state
  logic    [JOB_SLOTS-1:0]               busy_q;
  logic    [JOB_SLOTS-1:0]               busy_d;
  logic    [JOB_SLOTS-1:0]               abort_q;
  logic    [JOB_SLOTS-1:0]               abort_d;
  logic    [JOB_SLOTS-1:0]               key_use_q;
  logic    [JOB_SLOTS-1:0]               key_use_d;
  logic    [JOB_SLOTS-1:0][NUM_OUTS-1:0] pend_q;  // consumers still to receive the job
  logic    [JOB_SLOTS-1:0][NUM_OUTS-1:0] pend_d;
  logic    [JOB_SLOTS-1:0][  QIDX_W-1:0] qid_q;
  logic    [JOB_SLOTS-1:0][   CTX_W-1:0] ctx_q;
  logic    [JOB_SLOTS-1:0][        63:0] cookie_q;
  logic    [JOB_SLOTS-1:0]               irq_q;
  status_e [JOB_SLOTS-1:0]               status_q;
  // decoded events
  logic    [JOB_SLOTS-1:0]               alloc_vec;
  logic    [JOB_SLOTS-1:0]               free_vec;
  logic    [JOB_SLOTS-1:0]               info_vec;
  logic                                  drain_busy_q;
  logic                                  drain_busy_d;

  // ---------------------------------------------------------------------------------------
  // Free list. After reset the counter pushes 0 .. JOB_SLOTS-1; no release can happen then
  // (nothing is allocated) and no allocation (alloc_avail_o is low).
  // ---------------------------------------------------------------------------------------
  assign fl_in_valid = init_q || free_i;
  assign fl_in_data  = init_q ? init_cnt_q : free_slot_i;

  jice_fifo #(
      .WIDTH(SIDX_W),
      .DEPTH(JOB_SLOTS),
      .RAM  (0)
  ) u_free_list (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fl_in_valid),
      .in_ready_o (fl_in_ready),
      .in_data_i  (fl_in_data),
      .out_valid_o(fl_out_valid),
      .out_ready_i(alloc_i),
      .out_data_o (fl_out_data),
      .count_o    (fl_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_init_regs
    if (!rst_ni) begin
      init_q     <= 1'b1;
      init_cnt_q <= '0;
    end else if (init_q) begin
      init_cnt_q <= init_cnt_q + SIDX_W'(1);
      if (32'(init_cnt_q) == JOB_SLOTS - 1) begin
        init_q <= 1'b0;
      end
    end
  end

  // A freed slot whose job a lagging consumer has not yet received is not reused: its slot
  // number must stay unique in every unit until then.
  assign alloc_avail_o = !init_q && fl_out_valid && (pend_q[fl_out_data] == '0);
  assign alloc_slot_o  = fl_out_data;

  // ---------------------------------------------------------------------------------------
  // Per-slot state
  // ---------------------------------------------------------------------------------------
  always_comb begin : p_decode
    for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
      alloc_vec[s] = alloc_i && (fl_out_data == SIDX_W'(s));
      free_vec[s]  = free_i && (free_slot_i == SIDX_W'(s));
      info_vec[s]  = info_valid_i && (info_slot_i == SIDX_W'(s));
    end
  end

  always_comb begin : p_slot_state
    for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
      busy_d[s] = (busy_q[s] || alloc_vec[s]) && !free_vec[s];
      abort_d[s]   = (abort_q[s] || (busy_q[s] && flush_i[qid_q[s]])) && !free_vec[s]
                     && !alloc_vec[s];
      key_use_d[s] = key_use_q[s];
      if (alloc_vec[s]) begin
        key_use_d[s] = alloc_key_use_i;
      end else if (free_vec[s] || (info_vec[s] && (info_status_i != ST_OK))) begin
        key_use_d[s] = 1'b0;
      end
    end
  end

  always_comb begin : p_pend
    for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
      pend_d[s] = pend_q[s];
      if (info_vec[s]) begin
        pend_d[s] = '1;
      end
      for (int unsigned k = 0; k < NUM_OUTS; k++) begin
        if (hand_i[k] && (hand_slot_i[k] == SIDX_W'(s))) begin
          pend_d[s][k] = 1'b0;
        end
      end
    end
  end

  // Drain: a job of drain_ctx_i that may use the key, in a slot or taken in this cycle.
  always_comb begin : p_drain
    drain_busy_d = alloc_i && alloc_key_use_i && (alloc_ctx_i == drain_ctx_i);
    for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
      if (busy_q[s] && key_use_q[s] && (ctx_q[s] == drain_ctx_i)) begin
        drain_busy_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_state_regs
    if (!rst_ni) begin
      busy_q       <= '0;
      abort_q      <= '0;
      key_use_q    <= '0;
      pend_q       <= '0;
      drain_busy_q <= 1'b0;
    end else begin
      busy_q       <= busy_d;
      abort_q      <= abort_d;
      key_use_q    <= key_use_d;
      pend_q       <= pend_d;
      drain_busy_q <= drain_busy_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_field_regs
    for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
      if (alloc_vec[s]) begin
        qid_q[s] <= alloc_qid_i;
        ctx_q[s] <= alloc_ctx_i;
      end
      if (info_vec[s]) begin
        cookie_q[s] <= info_cookie_i;
        irq_q[s]    <= info_irq_i;
        status_q[s] <= info_status_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign lk_cookie_o  = cookie_q[lk_slot_i];
  assign lk_ctx_o     = ctx_q[lk_slot_i];
  assign lk_irq_o     = irq_q[lk_slot_i];
  assign lk_status_o  = status_q[lk_slot_i];
  assign abort_slot_o = MAX_SLOTS'(abort_q);
  assign drain_busy_o = drain_busy_q;
  assign busy_o       = busy_q;

  // The free list never fills (one entry per free slot); its flags are read by the
  // assertions only.
  logic unused_chk;
  assign unused_chk = ^{fl_in_ready, fl_count};

  // ---------------------------------------------------------------------------------------
  // Assertions: free-list consistency
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT(a_alloc_avail, alloc_i |-> alloc_avail_o)
  `JICE_ASSERT(a_alloc_not_busy, alloc_i |-> !busy_q[fl_out_data])
  `JICE_ASSERT(a_free_busy, free_i |-> busy_q[free_slot_i])
  `JICE_ASSERT(a_free_not_alloc, !(alloc_i && free_i && (fl_out_data == free_slot_i)))
  `JICE_ASSERT(a_fl_no_overflow, fl_in_valid |-> fl_in_ready)
  `JICE_ASSERT(a_fl_count, !init_q |-> (32'(fl_count) + 32'($countones(busy_q)) == JOB_SLOTS))
  `JICE_ASSERT(a_info_busy, info_valid_i |-> busy_q[info_slot_i] && (pend_q[info_slot_i] == '0))
  `JICE_ASSERT(a_abort_busy, (abort_q & ~busy_q) == '0)
  `JICE_ASSERT(a_init_idle, init_q |-> !alloc_i && !free_i && !info_valid_i)

  for (genvar gk = 0; gk < NUM_OUTS; gk++) begin : g_hand_asserts
    `JICE_ASSERT(a_hand_pending, hand_i[gk] |-> pend_q[hand_slot_i[gk]][gk])
  end

endmodule : jice_sched_jtab
