// jice_fmt_chain_res: result port of the chain unit to the write DMA's detached intake.
// Function: among the chains in DONE whose slot has its det_seen_i bit set (requests
//           registered a cycle ahead), a round-robin pick after the last chain taken offers
//           one result (cres_o: slot, status and phase of the picked chain's flops);
//           cres_ready_i takes it and names the chain to the chain table (take_o), which
//           frees it. A taken chain is not picked again.
// Latency:  DONE with det_seen_i to cres_valid_o 2 cycles; a take to the next offer 0
//           cycles (the pick is registered while the current offer is taken).
// Handshakes: cres_* valid/ready (valid and the picked index from flops; cres_o a CHAINS:1
//           select of flops by the picked index); done_i, slot_i, res_*_i and det_seen_i
//           are levels of the chain table and the write DMA.
`include "jice_assert.svh"

module jice_fmt_chain_res
  import jice_pkg::*;
#(
    parameter int unsigned CHAINS = 16
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // chain table (flops)
    input  logic       [   CHAINS-1:0]             done_i,        // the chain is in DONE
    input  logic       [   CHAINS-1:0][SLOT_W-1:0] slot_i,
    input  status_e    [   CHAINS-1:0]             res_st_i,
    input  phase_e     [   CHAINS-1:0]             res_ph_i,
    // write DMA: the slot's in-order part has passed
    input  logic       [MAX_SLOTS-1:0]             det_seen_i,
    // result port
    output logic                                   cres_valid_o,
    input  logic                                   cres_ready_i,
    output chain_res_t                             cres_o,
    // to the chain table
    output logic       [   CHAINS-1:0]             take_o,        // the chain's result is taken
    output logic       [  CHAIN_W-1:0]             idx_o          // the offered chain (flops)
);

  `JICE_STATIC_ASSERT(g_chains_chk, (CHAINS >= 2) && (CHAINS <= MAX_CHAINS),
                      "jice_fmt_chain_res: CHAINS must be 2..MAX_CHAINS")

  localparam int unsigned CI_W = $clog2(CHAINS);

  logic [ CHAINS-1:0] req_q;
  logic [ CHAINS-1:0] req_d;
  logic               v_q;
  logic [CHAIN_W-1:0] idx_q;
  logic [CHAIN_W-1:0] ptr_q;  // last chain taken
  logic               free;
  logic               hs;
  logic [ CHAINS-1:0] pick_req;
  logic [ CHAINS-1:0] pick_hi;
  logic               pick_any;
  logic [CHAIN_W-1:0] pick_idx;
  logic [   CI_W-1:0] cr_i;

  assign cr_i = CI_W'(idx_q);
  assign hs   = v_q && cres_ready_i;
  assign free = !v_q || cres_ready_i;

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      take_o[c]   = hs && (idx_q == CHAIN_W'(c));
      req_d[c]    = done_i[c] && !take_o[c] && det_seen_i[slot_i[c]];
      // The offered and just-taken chain is not picked again.
      pick_req[c] = req_q[c] && !take_o[c];
      pick_hi[c]  = pick_req[c] && (CHAIN_W'(c) > ptr_q);
    end
  end

  // First requester after the last taken chain, wrapping around.
  always_comb begin
    pick_any = (pick_req != '0);
    pick_idx = '0;
    for (int c = CHAINS - 1; c >= 0; c--) begin
      if (pick_req[c]) begin
        pick_idx = CHAIN_W'(c);
      end
    end
    if (pick_hi != '0) begin
      for (int c = CHAINS - 1; c >= 0; c--) begin
        if (pick_hi[c]) begin
          pick_idx = CHAIN_W'(c);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
      v_q   <= 1'b0;
      idx_q <= '0;
      ptr_q <= CHAIN_W'(CHAINS - 1);
    end else begin
      req_q <= req_d;
      if (free) begin
        v_q <= pick_any;
        if (pick_any) begin
          idx_q <= pick_idx;
        end
      end
      if (hs) begin
        ptr_q <= idx_q;
      end
    end
  end

  always_comb begin
    cres_o        = '0;
    cres_o.slot   = slot_i[cr_i];
    cres_o.status = res_st_i[cr_i];
    cres_o.phase  = res_ph_i[cr_i];
  end

  assign cres_valid_o = v_q;
  assign idx_o        = idx_q;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(valid_known_a, {cres_valid_o, cres_ready_i})
  `JICE_ASSERT_HS(cres_hs, cres_valid_o, cres_ready_i, cres_o)
  `JICE_ASSERT(range_a, cres_valid_o |-> (32'(idx_q) < CHAINS))
  `JICE_ASSERT_ONEHOT0(take_one_a, take_o)
  // A result is offered only of a chain in DONE whose slot passed the write DMA.
  `JICE_ASSERT(done_a, cres_valid_o |-> done_i[cr_i] && det_seen_i[slot_i[cr_i]])

endmodule : jice_fmt_chain_res
