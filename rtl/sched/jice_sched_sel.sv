// jice_sched_sel: dispatch selection of the queue scheduler.
// Function: registers per queue the context hold and context valid bits of the head
//           descriptor's context; forms each queue's eligibility (engine and queue enabled,
//           not stopped, not halted, a descriptor held, completion ring not full, head
//           context not held); weighted round robin (jice_wrr_arb) between eligible queues;
//           takes the granted queue's head when its flags are current and a slot is free.
// Latency:  flags lag ctx_hold_i / ctx_valid_i by one cycle; grant registered; a queue is
//           taken at most every other cycle (its flags are refreshed after each take).
// Handshakes: none; take_o is a one-cycle command to the prefetch buffer and job table.
module jice_sched_sel
  import jice_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES = 8,
    parameter  int unsigned NUM_CTX    = 256,
    localparam int unsigned QIDX_W     = $clog2(NUM_QUEUES)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // configuration and queue state
    input  logic                                eng_enable_i,
    input  logic [NUM_QUEUES-1:0]               enable_i,
    input  logic [NUM_QUEUES-1:0]               stop_i,
    input  logic [NUM_QUEUES-1:0][WEIGHT_W-1:0] weight_i,
    input  logic [NUM_QUEUES-1:0]               halted_i,
    input  logic [NUM_QUEUES-1:0]               cr_full_i,
    // prefetch buffer heads
    input  logic [NUM_QUEUES-1:0]               has_desc_i,
    input  logic [NUM_QUEUES-1:0][   CTX_W-1:0] head_ctx_i,
    input  logic [NUM_QUEUES-1:0]               head_chg_i,
    // context interlock
    input  logic [   NUM_CTX-1:0]               ctx_valid_i,
    input  logic [   NUM_CTX-1:0]               ctx_hold_i,
    // job table
    input  logic                                slot_avail_i,
    // take
    output logic                                take_o,
    output logic [    QIDX_W-1:0]               take_qid_o,
    output logic [     CTX_W-1:0]               take_ctx_o,
    output logic                                take_ctx_ok_o  // context valid at the take
);

  `include "jice_assert.svh"

  localparam int unsigned CTX_SPAN = 1 << CTX_W;  // contexts an index can name

  `JICE_STATIC_ASSERT(g_chk_queues, NUM_QUEUES >= 2 && NUM_QUEUES <= MAX_QUEUES,
                      "jice_sched_sel: NUM_QUEUES must be 2..MAX_QUEUES")
  `JICE_STATIC_ASSERT(g_chk_ctx, NUM_CTX >= 2 && NUM_CTX <= MAX_CTX,
                      "jice_sched_sel: NUM_CTX must be 2..MAX_CTX")

  logic [  CTX_SPAN-1:0] ctx_valid_ext;  // contexts at or above NUM_CTX read 0
  logic [  CTX_SPAN-1:0] ctx_hold_ext;
  logic [NUM_QUEUES-1:0] hold_flag_q;
  logic [NUM_QUEUES-1:0] hold_flag_d;
  logic [NUM_QUEUES-1:0] valid_flag_q;
  logic [NUM_QUEUES-1:0] valid_flag_d;
  logic [NUM_QUEUES-1:0] fresh_q;  // head unchanged in the previous cycle
  logic [NUM_QUEUES-1:0] elig;
  logic [NUM_QUEUES-1:0] takeable;
  logic [NUM_QUEUES-1:0] gnt;
  logic [    QIDX_W-1:0] gnt_idx;
  logic                  gnt_valid;

  assign ctx_valid_ext = CTX_SPAN'(ctx_valid_i);
  assign ctx_hold_ext  = CTX_SPAN'(ctx_hold_i);

  // Head flags: the 256-to-1 selections are registered. A flag refers to the head of the
  // previous cycle, so it is current only when the head did not change (fresh_q).
  always_comb begin : p_flags
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      hold_flag_d[q]  = ctx_hold_ext[head_ctx_i[q]];
      valid_flag_d[q] = ctx_valid_ext[head_ctx_i[q]];
    end
  end

  // Eligibility. A queue that is eligible but not fresh keeps its request (so the arbiter
  // keeps its grant and weight count) and is taken one cycle later.
  always_comb begin : p_elig
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      elig[q]     = eng_enable_i && enable_i[q] && !stop_i[q] && !halted_i[q]
                    && has_desc_i[q] && !cr_full_i[q] && !(fresh_q[q] && hold_flag_q[q]);
      takeable[q] = elig[q] && fresh_q[q];
    end
  end

  jice_wrr_arb #(
      .N       (NUM_QUEUES),
      .WEIGHT_W(WEIGHT_W)
  ) u_wrr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (elig),
      .take_i     (take_o),
      .weight_i   (weight_i),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  assign take_o        = slot_avail_i && gnt_valid && |(gnt & takeable);
  assign take_qid_o    = gnt_idx;
  assign take_ctx_o    = head_ctx_i[gnt_idx];
  assign take_ctx_ok_o = valid_flag_q[gnt_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      hold_flag_q  <= '1;
      valid_flag_q <= '0;
      fresh_q      <= '0;
    end else begin
      hold_flag_q  <= hold_flag_d;
      valid_flag_q <= valid_flag_d;
      fresh_q      <= ~head_chg_i;
    end
  end

  // Assertions
  `JICE_ASSERT_ONEHOT0(a_gnt_onehot, gnt)
  `JICE_ASSERT(a_gnt_valid, gnt_valid == (|gnt))
  `JICE_ASSERT(a_gnt_idx, gnt_valid |-> (gnt == (NUM_QUEUES'(1) << gnt_idx)))
  `JICE_ASSERT(a_take_elig, take_o |-> elig[gnt_idx] && fresh_q[gnt_idx] && !hold_flag_q[gnt_idx])
  `JICE_ASSERT(a_take_enabled, take_o |-> eng_enable_i && enable_i[gnt_idx] && !stop_i[gnt_idx])
  `JICE_ASSERT(a_no_take_twice, take_o |=> !(take_o && ($past(gnt_idx) == gnt_idx)))
  `JICE_COVER(c_take_b2b, take_o ##1 take_o)

endmodule : jice_sched_sel
