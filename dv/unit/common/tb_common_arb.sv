// tb_common_arb: random requests and takes for jice_rr_arb or jice_wrr_arb, checked against a
// behavioral model of the arbitration rule of the specification.
// Each requester raises its request at random and holds it until its grant is taken; the
// consumer takes the grant at random cycles (only a valid grant whose requester still
// requests). The model keeps the priority pointer (and, for WRR, the run of the pointer
// holder) and predicts every registered grant; the checker also counts, per requester, the
// takes of others while it waits and compares them with the fairness bound.
module tb_common_arb #(
    parameter string       NAME     = "arb",
    parameter int unsigned N        = 4,
    parameter bit          WRR      = 1'b0,
    parameter int unsigned WEIGHT_W = 4,
    parameter int unsigned IW       = 2
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               run_i,
    input  int unsigned                        takes_i,      // takes to run
    input  int unsigned                        req_rate_i,   // percent: an idle requester raises
    input  int unsigned                        take_rate_i,  // percent: the consumer is ready
    output logic                               done_o,
    // DUT
    output logic        [ N-1:0]               req_o,
    output logic                               take_o,
    output logic        [ N-1:0][WEIGHT_W-1:0] weight_o,
    input  logic        [ N-1:0]               gnt_i,
    input  logic        [IW-1:0]               gnt_idx_i,
    input  logic                               gnt_valid_i
);

  localparam int unsigned WMAX = (1 << WEIGHT_W) - 1;

  logic        ready_q;
  int          exp_gnt;  // predicted grant for this cycle, -1 for none
  int unsigned ptr;
  int unsigned run;
  int          holder;
  int unsigned takes;
  int unsigned wait_cnt                                                [N];
  int unsigned max_wait;
  int unsigned taken                                                   [N];
  int unsigned bound;

  assign take_o = ready_q && gnt_valid_i && req_o[gnt_idx_i] && run_i && !done_o;

  function automatic int unsigned weight_of(int unsigned i);
    return (weight_o[i] == 0) ? 1 : int'(weight_o[i]);
  endfunction

  initial begin
    done_o   = 1'b0;
    req_o    = '0;
    ready_q  = 1'b0;
    exp_gnt  = -1;
    ptr      = 0;
    run      = 0;
    holder   = -1;
    takes    = 0;
    max_wait = 0;
    bound    = 0;
    for (int unsigned i = 0; i < N; i++) begin
      weight_o[i] = WRR ? WEIGHT_W'($urandom_range(WMAX)) : '0;
      wait_cnt[i] = 0;
      taken[i]    = 0;
    end
    for (int unsigned i = 0; i < N; i++) begin
      bound += WRR ? weight_of(i) : 1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && run_i && !done_o) begin
      int unsigned eff;
      int          nxt;
      // The registered grant against the prediction made one cycle earlier.
      if (gnt_valid_i != (exp_gnt >= 0)) begin
        $error("%s: gnt_valid %0b, expected grant %0d", NAME, gnt_valid_i, exp_gnt);
      end else if (exp_gnt >= 0) begin
        if ((gnt_i != (N'(1) << exp_gnt)) || (int'(gnt_idx_i) != exp_gnt)) begin
          $error("%s: grant %b (index %0d), expected requester %0d", NAME, gnt_i, gnt_idx_i,
                 exp_gnt);
        end
      end
      // The model's pointer after this cycle's take.
      eff = ptr;
      if (take_o) begin
        int unsigned g;
        int unsigned cnt;
        g = int'(gnt_idx_i);
        takes++;
        taken[g]++;
        if (WRR) begin
          cnt = (int'(g) == holder) ? run + 1 : 1;
          if (cnt >= weight_of(g)) begin
            eff    = (g + 1) % N;
            run    = 0;
            holder = -1;
          end else begin
            eff    = g;
            run    = cnt;
            holder = g;
          end
        end else begin
          eff = (g + 1) % N;
        end
        // Fairness: takes of others while each requester waits.
        for (int unsigned i = 0; i < N; i++) begin
          if (i == g) begin
            wait_cnt[i] = 0;
          end else if (req_o[i]) begin
            wait_cnt[i]++;
            if (wait_cnt[i] > max_wait) begin
              max_wait = wait_cnt[i];
            end
            if (wait_cnt[i] > bound - (WRR ? weight_of(i) : 1)) begin
              $error("%s: requester %0d waited %0d takes of others", NAME, i, wait_cnt[i]);
            end
          end
        end
      end
      ptr = eff;
      // Predicted grant for the next cycle: first request at or after the pointer.
      nxt = -1;
      for (int unsigned k = 0; k < N; k++) begin
        if ((nxt < 0) && req_o[(eff+k)%N]) begin
          nxt = (eff + k) % N;
        end
      end
      exp_gnt = nxt;
      // Next requests: a request is held until taken; a served requester may go on.
      for (int unsigned i = 0; i < N; i++) begin
        if (take_o && (int'(gnt_idx_i) == int'(i))) begin
          req_o[i] <= ($urandom_range(99) < 50);
        end else if (!req_o[i]) begin
          req_o[i] <= ($urandom_range(99) < req_rate_i);
          wait_cnt[i] = 0;
        end
      end
      ready_q <= ($urandom_range(99) < take_rate_i);
      if (takes >= takes_i) begin
        done_o <= 1'b1;
        $write("%s: %0d takes, longest wait %0d takes of others (bound %0d), per requester", NAME,
               takes, max_wait, bound - 1);
        for (int unsigned i = 0; i < N; i++) begin
          $write(" %0d", taken[i]);
        end
        $display("");
      end
    end
  end

endmodule : tb_common_arb
