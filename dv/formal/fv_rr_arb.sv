// fv_rr_arb: formal wrapper of jice_rr_arb and jice_wrr_arb for SymbiYosys (WRR=1 selects the
// weighted arbiter, its weights free but constant).
// Environment (assumptions, the arbiter's handshake rules): reset in the first cycle; take_i
// only for a valid grant whose requester still requests; a requester holds its request until
// its grant is taken. Properties, each the formal copy of a concurrent assertion of the
// arbiter: the grant is one-hot, gnt_valid_o and gnt_idx_o agree with it, a grant goes only
// to a requester of the previous cycle, some grant follows any request, and a waiting
// requester sees at most N-1 (RR) or the sum of the other weights (WRR) takes of others.
module fv_rr_arb #(
    parameter  int unsigned N        = 4,
    parameter  bit          WRR      = 1'b0,
    parameter  int unsigned WEIGHT_W = 2,
    localparam int unsigned IW       = (N > 1) ? $clog2(N) : 1
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [N-1:0]               req_i,
    input logic                       take_i,
    input logic [N-1:0][WEIGHT_W-1:0] weight_i
);

  localparam int unsigned WMAX = (1 << WEIGHT_W) - 1;
  localparam int unsigned WAITW = $clog2(N * WMAX + 2) + 1;

  logic [ N-1:0] gnt;
  logic [IW-1:0] gnt_idx;
  logic          gnt_valid;

  if (WRR) begin : g_wrr
    jice_wrr_arb #(
        .N       (N),
        .WEIGHT_W(WEIGHT_W)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (req_i),
        .weight_i   (weight_i),
        .take_i     (take_i),
        .gnt_o      (gnt),
        .gnt_idx_o  (gnt_idx),
        .gnt_valid_o(gnt_valid)
    );
  end else begin : g_rr
    jice_rr_arb #(
        .N(N)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (req_i),
        .take_i     (take_i),
        .gnt_o      (gnt),
        .gnt_idx_o  (gnt_idx),
        .gnt_valid_o(gnt_valid)
    );
  end

  logic init = 1'b1;
  always @(posedge clk_i) init <= 1'b0;
  always_comb if (init) assume (!rst_ni);

  logic                       past_ok;
  logic [N-1:0]               past_req;
  logic [N-1:0]               past_served;
  logic [N-1:0][WEIGHT_W-1:0] past_weight;
  always @(posedge clk_i) begin
    past_ok     <= rst_ni && !init;
    past_req    <= req_i;
    past_served <= take_i ? gnt : '0;
    past_weight <= weight_i;
  end

  // Environment.
  always_comb begin
    if (rst_ni && !init) begin
      assume (!take_i || (gnt_valid && req_i[gnt_idx]));
      if (past_ok) begin
        assume ((past_req & ~past_served & ~req_i) == '0);
        assume (weight_i == past_weight);
      end
    end
  end

  // Fairness: takes of others seen by each requester while it holds its request.
  function automatic int unsigned weight_of(logic [WEIGHT_W-1:0] w);
    return (w == '0) ? 1 : int'(w);
  endfunction

  logic [N-1:0][WAITW-1:0] wait_cnt;
  logic [N-1:0][WAITW-1:0] bound;
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      bound[i] = '0;
      for (int unsigned k = 0; k < N; k++) begin
        if (k != i) begin
          bound[i] = bound[i] + (WRR ? WAITW'(weight_of(weight_i[k])) : WAITW'(1));
        end
      end
    end
  end

  always @(posedge clk_i) begin
    for (int unsigned i = 0; i < N; i++) begin
      if (!rst_ni || !req_i[i] || (take_i && gnt[i])) begin
        wait_cnt[i] <= '0;
      end else if (take_i) begin
        wait_cnt[i] <= wait_cnt[i] + 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !init) begin
      gnt_onehot_a : assert ((gnt & (gnt - 1'b1)) == '0);
      gnt_valid_a : assert (gnt_valid == (gnt != '0));
      gnt_idx_a : assert (!gnt_valid || gnt[gnt_idx]);
      for (int unsigned i = 0; i < N; i++) begin
        assert (wait_cnt[i] <= bound[i]);  // fair_a, per requester
      end
      if (past_ok) begin
        gnt_requested_a : assert ((gnt & ~past_req) == '0);
        gnt_work_a : assert ((past_req == '0) || gnt_valid);
      end
    end
  end

endmodule : fv_rr_arb
