// jice_wrr_arb: weighted round-robin arbiter with a registered grant.
// Function: as jice_rr_arb, with a weight per requester (0 taken as 1): the requester that
//           holds the pointer keeps the highest priority for up to its weight of consecutive
//           takes; the take that reaches its weight moves the pointer past it. A take of a
//           requester other than the pointer holder starts a new run for that requester.
//           The grant register is loaded every cycle from req_i and the pointer as moved by
//           this cycle's take, so a holder with weight left is granted again at once.
// Latency:  a request is visible in gnt_o one cycle after it is raised.
// Handshakes: take_i may be asserted only in a cycle where gnt_valid_o is high and the granted
//           requester still requests (req_i[gnt_idx_o] high); the grant was computed from the
//           previous cycle's requests. A request may fall at any time, taken or not.
//           weight_i is quasi-static (register settings).
// Fairness: a requester whose request stays high sees at most the sum of the other
//           requesters' weights (0 counted as 1) in takes of others before its own, whatever
//           the other requests do; with changing weights, each at its largest during the wait.
`include "jice_assert.svh"

module jice_wrr_arb #(
    parameter  int unsigned N        = 4,
    parameter  int unsigned WEIGHT_W = 4,
    localparam int unsigned IW       = (N > 1) ? $clog2(N) : 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Requests and their weights
    input  logic [ N-1:0]               req_i,
    input  logic [ N-1:0][WEIGHT_W-1:0] weight_i,    // weight_i[i]: weight of requester i
    // Consume the current grant
    input  logic                        take_i,
    // Registered grant: one-hot, its index, and any-grant flag
    output logic [ N-1:0]               gnt_o,
    output logic [IW-1:0]               gnt_idx_o,
    output logic                        gnt_valid_o
);

  `JICE_STATIC_ASSERT(g_n_chk, N >= 1, "jice_wrr_arb: N must be at least 1")
  `JICE_STATIC_ASSERT(g_w_chk, WEIGHT_W >= 1, "jice_wrr_arb: WEIGHT_W must be at least 1")

  logic [       N-1:0] prio_mask_q;  // requesters at or after the pointer
  logic [       N-1:0] prio_mask_d;
  logic [       N-1:0] holder_q;  // requester at the pointer (lowest bit of the mask)
  logic [WEIGHT_W-1:0] run_q;  // takes of the holder in its current run
  logic [WEIGHT_W-1:0] run_d;
  logic [       N-1:0] gnt_q;
  logic [       N-1:0] gnt_d;
  logic [      IW-1:0] gnt_idx_q;
  logic [      IW-1:0] gnt_idx_d;
  logic                gnt_vld_q;
  logic [WEIGHT_W-1:0] gnt_weight;  // weight of the granted requester, 0 taken as 1
  logic [WEIGHT_W-1:0] run_taken;  // run length including this take
  logic                run_end;  // this take reaches the weight

  // First set bit of a vector, as one-hot.
  function automatic logic [N-1:0] first_one(logic [N-1:0] v);
    logic [N-1:0] f;
    logic         seen;
    f    = '0;
    seen = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      f[i] = v[i] && !seen;
      seen = seen || v[i];
    end
    return f;
  endfunction

  // Bits at and above the set bit of a one-hot vector (inclusive) or strictly above it.
  function automatic logic [N-1:0] from (logic [N-1:0] onehot, logic inclusive);
    logic [N-1:0] m;
    logic         seen;
    m    = '0;
    seen = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      m[i] = seen || (inclusive && onehot[i]);
      seen = seen || onehot[i];
    end
    return m;
  endfunction

  // Index of the set bit of a one-hot vector.
  function automatic logic [IW-1:0] index_of(logic [N-1:0] onehot);
    logic [IW-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (onehot[i]) begin
        idx = idx | IW'(i);
      end
    end
    return idx;
  endfunction

  // Run of the current grant: continues the holder's run or starts a new one.
  always_comb begin
    gnt_weight = (weight_i[gnt_idx_q] == '0) ? WEIGHT_W'(1) : weight_i[gnt_idx_q];
    run_taken  = ((gnt_q == holder_q) ? run_q : '0) + 1'b1;
    run_end    = (run_taken >= gnt_weight);
  end

  // Pointer: stays on the granted requester while its run lasts, else moves past it.
  always_comb begin
    prio_mask_d = prio_mask_q;
    run_d       = run_q;
    if (take_i) begin
      prio_mask_d = from (gnt_q, !run_end);
      run_d       = run_end ? '0 : run_taken;
    end
  end

  // Next grant: first request at or after the pointer, else the first request overall.
  always_comb begin
    logic [N-1:0] masked;
    masked    = req_i & prio_mask_d;
    gnt_d     = (masked != '0) ? first_one(masked) : first_one(req_i);
    gnt_idx_d = index_of(gnt_d);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_mask_q <= '1;
      holder_q    <= '0;
      run_q       <= '0;
      gnt_q       <= '0;
      gnt_idx_q   <= '0;
      gnt_vld_q   <= 1'b0;
    end else begin
      prio_mask_q <= prio_mask_d;
      run_q       <= run_d;
      if (take_i) begin
        holder_q <= run_end ? '0 : gnt_q;
      end
      gnt_q     <= gnt_d;
      gnt_idx_q <= gnt_idx_d;
      gnt_vld_q <= (req_i != '0);
    end
  end

  assign gnt_o       = gnt_q;
  assign gnt_idx_o   = gnt_idx_q;
  assign gnt_valid_o = gnt_vld_q;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(req_known_a, req_i)
  `JICE_ASSERT_KNOWN(take_known_a, take_i)
  `JICE_ASSERT_ONEHOT0(gnt_onehot_a, gnt_o)
  `JICE_ASSERT_ONEHOT0(holder_onehot_a, holder_q)
  `JICE_ASSERT(gnt_valid_a, gnt_valid_o == (gnt_o != '0))
  `JICE_ASSERT(gnt_idx_a, gnt_valid_o |-> gnt_o[gnt_idx_o])
  // A grant only goes to a requester of the previous cycle, and some grant is given then.
  `JICE_ASSERT(gnt_requested_a, (gnt_o & ~$past(req_i)) == '0)
  `JICE_ASSERT(gnt_work_a, (req_i != '0) |=> gnt_valid_o)
  // take_i only for a valid grant whose requester still requests.
  `JICE_ASSERT(take_valid_a, take_i |-> gnt_valid_o && ((gnt_o & req_i) != '0))
  // A grant whose request has fallen (allowed: it is not taken).
  `JICE_COVER(gnt_fallen_c, gnt_valid_o && !req_i[gnt_idx_o])
  // A pointer holder is in a run of at least one take; without a holder no run is counted.
  `JICE_ASSERT(holder_run_a, (holder_q != '0) == (run_q != '0))

`ifndef SYNTHESIS
  // Fairness: takes of others seen by each requester while it holds its request, against the
  // sum of the other requesters' weights, each the largest it had since the wait began (the
  // weights are register settings and may change; with constant weights this is the bound
  // proved in dv/formal).
  localparam int unsigned WMAX = (1 << WEIGHT_W) - 1;
  localparam int unsigned WAITW = $clog2((N - 1) * WMAX + 2) + 1;
  logic [N-1:0][WEIGHT_W-1:0] weight_eff;  // 0 counted as 1
  always_comb begin
    for (int unsigned k = 0; k < N; k++) begin
      weight_eff[k] = (weight_i[k] == '0) ? WEIGHT_W'(1) : weight_i[k];
    end
  end
  for (genvar i = 0; i < N; i++) begin : g_fair
    logic [WAITW-1:0]               wait_q;
    logic [WAITW-1:0]               bound;
    logic [    N-1:0][WEIGHT_W-1:0] wpeak_q;  // largest weight of each other requester
    logic [    N-1:0][WEIGHT_W-1:0] wpeak;
    logic                           wait_start;
    assign wait_start = !req_i[i] || (take_i && gnt_o[i]);
    always_comb begin
      bound = '0;
      for (int unsigned k = 0; k < N; k++) begin
        wpeak[k] = (wpeak_q[k] > weight_eff[k]) ? wpeak_q[k] : weight_eff[k];
        if (k != i) begin
          bound = bound + WAITW'(wpeak[k]);
        end
      end
    end
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q  <= '0;
        wpeak_q <= '0;
      end else if (wait_start) begin
        wait_q  <= '0;
        wpeak_q <= '0;
      end else begin
        wpeak_q <= wpeak;
        if (take_i) begin
          wait_q <= wait_q + 1'b1;
        end
      end
    end
    `JICE_ASSERT(fair_a, wait_q <= bound)
  end
`endif

endmodule : jice_wrr_arb
