// jice_fmt_chain_rdy: ready FIFO of the chain unit and its push arbitration.
// Function: one push per cycle into the ready FIFO (jice_fifo, CHAINS entries of chain
//           indices, flops): a chain made ready by its return (the import chain or the
//           lowest CMAC chain), else by a CMAC fold (lowest chain), else an import's first
//           step, else the lowest chain that is ready and not in the FIFO (a CMAC chain
//           whose fold or MAC condition met a busy push port, or an XTS chain ready for a
//           tweak token). The FIFO head is the chain unit's candidate; it pops when the
//           token arbiter takes the candidate, or at once when the head chain has ended
//           (its index leaves without a token).
// Latency:  push to head 1 cycle with the FIFO empty.
// Handshakes: the push requests are levels and events of the chain table without ready
//           (the chain table pushes a chain only when it is not in the FIFO, so the FIFO
//           always has room); the head is offered while head_valid_o and taken by
//           cand_ready_i when head_run_i.
`include "jice_assert.svh"

module jice_fmt_chain_rdy
  import jice_pkg::*;
#(
    parameter int unsigned CHAINS = 16
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // push requests of the cycle
    input  logic               kw_rpush_i,    // the import chain, by its return
    input  logic [CHAIN_W-1:0] kw_c_i,        // the import chain
    input  logic [ CHAINS-1:0] rpush_i,       // CMAC chains made ready by their return
    input  logic [ CHAINS-1:0] fpush_i,       // CMAC chains made ready by a fold
    input  logic               kw_push_i,     // the import's first step (or its return)
    input  logic [ CHAINS-1:0] lvl_i,         // ready, not in the FIFO, no event
    output logic               first_ok_o,    // an import's first step may push
    output logic [ CHAINS-1:0] push_c_o,      // the chain is pushed
    // head of the FIFO: the candidate's chain
    output logic               head_valid_o,
    output logic [CHAIN_W-1:0] head_o,
    input  logic               head_run_i,    // the head chain is in RUN
    input  logic               cand_ready_i,
    output logic               pop_o
);

  `JICE_STATIC_ASSERT(g_chains_chk, (CHAINS >= 2) && (CHAINS <= MAX_CHAINS),
                      "jice_fmt_chain_rdy: CHAINS must be 2..MAX_CHAINS")

  logic               any_rpush;
  logic               any_fpush;
  logic               any_lvl;
  logic [CHAIN_W-1:0] rpush_idx;
  logic [CHAIN_W-1:0] fpush_idx;
  logic [CHAIN_W-1:0] lvl_idx;
  logic               in_ready;
  logic               push_o;
  logic [CHAIN_W-1:0] push_chain_o;

  always_comb begin
    any_rpush = 1'b0;
    any_fpush = 1'b0;
    any_lvl   = 1'b0;
    rpush_idx = kw_c_i;
    fpush_idx = '0;
    lvl_idx   = '0;
    for (int c = CHAINS - 1; c >= 0; c--) begin
      if (rpush_i[c]) begin
        any_rpush = 1'b1;
        rpush_idx = CHAIN_W'(c);
      end
      if (fpush_i[c]) begin
        any_fpush = 1'b1;
        fpush_idx = CHAIN_W'(c);
      end
      if (lvl_i[c]) begin
        any_lvl = 1'b1;
        lvl_idx = CHAIN_W'(c);
      end
    end
  end

  // An import's first step waits while a return or a fold takes the push port.
  assign first_ok_o = !any_rpush && !any_fpush;
  assign push_o     = kw_rpush_i || any_rpush || any_fpush || kw_push_i || any_lvl;

  always_comb begin
    if (kw_rpush_i || any_rpush) begin
      push_chain_o = rpush_idx;
    end else if (any_fpush) begin
      push_chain_o = fpush_idx;
    end else if (kw_push_i) begin
      push_chain_o = kw_c_i;
    end else begin
      push_chain_o = lvl_idx;
    end
    for (int unsigned c = 0; c < CHAINS; c++) begin
      push_c_o[c] = push_o && (push_chain_o == CHAIN_W'(c));
    end
  end

  // A chain that ended while its index waited leaves the FIFO without a token.
  assign pop_o = head_valid_o && (cand_ready_i || !head_run_i);

  jice_fifo #(
      .WIDTH(CHAIN_W),
      .DEPTH(CHAINS),
      .RAM  (1'b0)
  ) u_ready (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push_o),
      .in_ready_o (in_ready),
      .in_data_i  (push_chain_o),
      .out_valid_o(head_valid_o),
      .out_ready_i(pop_o),
      .out_data_o (head_o),
      .count_o    ()
  );

  // The FIFO's room is checked by the assertions only.
  logic unused_room;
  assign unused_room = in_ready;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(push_known_a, {push_o, head_valid_o, pop_o})
  // The ready FIFO never overflows; one return push per cycle; pushes of chains in range.
  `JICE_ASSERT(push_room_a, push_o |-> in_ready)
  `JICE_ASSERT_ONEHOT0(rpush_one_a, {kw_rpush_i, any_rpush})
  `JICE_ASSERT(push_range_a, push_o |-> (32'(push_chain_o) < CHAINS))
  `JICE_ASSERT_ONEHOT0(push_c_one_a, push_c_o)

endmodule : jice_fmt_chain_rdy
