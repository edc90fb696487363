// jice_irq: interrupt status (RW1C), interrupt enable, per-queue completion coalescing and
//           the interrupt output of the register file.
// Function: IRQ_STATUS bits are set by events (coalesced queue completions, the rising edge
//           of a queue's halted flag, the PN event FIFO not empty, any flush done, a key
//           command done) and cleared by a write of 1; an event in the clearing cycle wins.
//           Coalescing per queue: a count of completions and an optional cycle timer from
//           the first pending completion; either threshold sets the queue's bit, clears the
//           count and stops the timer.
// Latency:  an event sets its bit at the next edge; irq_o one cycle after that.
// Handshakes: none; write strobes are one-cycle pulses from the register file.
// Timing:   thresholds are kept minus one in registers, so every compare runs on registers
//           in parallel with its counter's increment.
`include "jice_assert.svh"

module jice_irq #(
    parameter int unsigned NUM_QUEUES = 8
) (
    input logic clk_i,
    input logic rst_ni,
    // Events
    input logic [NUM_QUEUES-1:0] q_cpl_evt_i,  // completion with the IRQ bit, per queue
    input logic [NUM_QUEUES-1:0] q_halted_i,  // registered halted level, per queue
    input logic pn_nonempty_i,  // PN event FIFO holds an event
    input logic flush_done_i,  // any queue's flush finished (pulse)
    input logic key_done_i,  // key-load command finished (pulse)
    // Coalescing settings, per queue (register outputs)
    input logic [7:0] coal_cnt_i[NUM_QUEUES],
    input logic [23:0] coal_timer_i[NUM_QUEUES],
    // Register access
    input logic status_w1c_i,  // pulse: IRQ_STATUS write
    input logic enable_we_i,  // pulse: IRQ_ENABLE write
    input logic [31:0] wdata_i,
    output logic [31:0] status_o,
    output logic [31:0] enable_o,
    // Interrupt, level, registered
    output logic irq_o
);

  import jice_reg_pkg::*;

  `JICE_STATIC_ASSERT(g_queues_chk, (NUM_QUEUES >= 1) && (NUM_QUEUES <= 8),
                      "jice_irq: NUM_QUEUES must be 1..8")

  // Bits that exist in this configuration.
  localparam logic [7:0] QBITS = 8'((1 << NUM_QUEUES) - 1);
  localparam logic [31:0] QFIELD = {24'd0, QBITS};
  localparam logic [31:0] IMPL = (QFIELD << IRQ_CPL_LSB) | (QFIELD << IRQ_HALT_LSB) |
      (32'd1 << IRQ_PN_BIT) | (32'd1 << IRQ_FLUSH_BIT) | (32'd1 << IRQ_KEY_BIT);

  logic [NUM_QUEUES-1:0] cpl_fire;
  logic [NUM_QUEUES-1:0] halted_prev_q;
  logic [          31:0] set_vec;
  logic [          31:0] clr_vec;
  logic [          31:0] status_q;
  logic [          31:0] enable_q;
  logic                  irq_q;

  // ---------------------------------------------------------------------------------------
  // Coalescing, one counter and one timer per queue
  // ---------------------------------------------------------------------------------------
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_coal
    logic [ 7:0] thr_m1_q;  // count threshold minus one (0 taken as 1)
    logic [23:0] tthr_m1_q;  // timer threshold minus one
    logic        tmr_en_q;  // timer threshold not zero
    logic [ 7:0] pend_q;  // pending completions
    logic        tmr_run_q;  // timer running since the first pending completion
    logic [23:0] tmr_q;
    logic        cnt_hit;
    logic        tmr_hit;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        thr_m1_q  <= '0;
        tthr_m1_q <= '0;
        tmr_en_q  <= 1'b0;
      end else begin
        thr_m1_q  <= (coal_cnt_i[q] == '0) ? '0 : coal_cnt_i[q] - 1'b1;
        tthr_m1_q <= coal_timer_i[q] - 1'b1;
        tmr_en_q  <= (coal_timer_i[q] != '0);
      end
    end

    assign cnt_hit     = q_cpl_evt_i[q] && (pend_q >= thr_m1_q);
    assign tmr_hit     = tmr_run_q && (tmr_q >= tthr_m1_q);
    assign cpl_fire[q] = cnt_hit || tmr_hit;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_q    <= '0;
        tmr_run_q <= 1'b0;
        tmr_q     <= '0;
      end else begin
        if (cpl_fire[q]) begin
          pend_q <= '0;
        end else if (q_cpl_evt_i[q]) begin
          pend_q <= pend_q + 1'b1;
        end
        tmr_run_q <= !cpl_fire[q] && tmr_en_q && (tmr_run_q || q_cpl_evt_i[q]);
        tmr_q     <= tmr_run_q ? tmr_q + 1'b1 : '0;
      end
    end

    // The count never wraps: a full count always meets the threshold.
    `JICE_ASSERT(pend_wrap_a, q_cpl_evt_i[q] && (pend_q == 8'hFF) |-> cpl_fire[q])
    `JICE_ASSERT(tmr_run_a, tmr_run_q |-> (pend_q != '0))
  end

  // ---------------------------------------------------------------------------------------
  // Status and enable
  // ---------------------------------------------------------------------------------------
  always_comb begin
    set_vec                           = '0;
    set_vec[IRQ_CPL_LSB+:NUM_QUEUES]  = cpl_fire;
    set_vec[IRQ_HALT_LSB+:NUM_QUEUES] = q_halted_i & ~halted_prev_q;
    set_vec[IRQ_PN_BIT]               = pn_nonempty_i;
    set_vec[IRQ_FLUSH_BIT]            = flush_done_i;
    set_vec[IRQ_KEY_BIT]              = key_done_i;
  end

  assign clr_vec = status_w1c_i ? (wdata_i & IMPL) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_prev_q <= '0;
      status_q      <= '0;
      enable_q      <= '0;
      irq_q         <= 1'b0;
    end else begin
      halted_prev_q <= q_halted_i;
      status_q      <= (status_q & ~clr_vec) | set_vec;
      if (enable_we_i) begin
        enable_q <= wdata_i & IMPL;
      end
      irq_q <= |(status_q & enable_q);
    end
  end

  assign status_o = status_q;
  assign enable_o = enable_q;
  assign irq_o    = irq_q;

  `JICE_ASSERT(status_impl_a, (status_q & ~IMPL) == '0)
  `JICE_ASSERT(enable_impl_a, (enable_q & ~IMPL) == '0)
  `JICE_ASSERT_KNOWN(evt_known_a, {q_cpl_evt_i, flush_done_i, key_done_i, pn_nonempty_i})

endmodule : jice_irq
