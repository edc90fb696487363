// gh_mul_agent: plays the H-power unit on the GHASH multiplier side port.
// Offers requests a, b (random, or 0, 1 and powers of a random H) at a given rate, holding
// valid and operands until mul_ready_o takes them. Every mul_rsp_o must equal the reference
// model's product jice_gf128_ref::mul(a, b), in request order; a response with no request
// waiting is an error. The latency from the accepting cycle to the response is checked
// against the specification's minimum (MUL_STAGES + 2) and the bound derived from it
// (gh_cfg::mul_lat_max), as is the wait of an offered request for mul_ready_o, so a starved
// side port fails.
class gh_mul_agent;

  typedef struct {
    logic [127:0] a;
    logic [127:0] b;
    longint       acc_cycle;
  } mul_req_t;

  gh_cfg               cfg;
  mul_req_t            exp_q                                                    [$];
  int unsigned         rate_pm;  // per mille of cycles a new request is offered
  int unsigned         n_left;  // requests still to offer
  // Port drive.
  bit                  valid;
  logic        [127:0] a;
  logic        [127:0] b;
  longint              offer_cycle;
  // Statistics.
  int unsigned         n_rsp;
  int                  lat_lo;
  int                  lat_hi;
  int                  wait_hi;
  logic        [127:0] h;

  function new(gh_cfg cfg);
    this.cfg = cfg;
    rate_pm  = 0;
    n_left   = 0;
    n_rsp    = 0;
    lat_lo   = 1 << 30;
    lat_hi   = 0;
    wait_hi  = 0;
    a        = '0;
    b        = '0;
    h        = gh_job::rand_blk();
    reset();
  endfunction

  function void reset();
    exp_q = {};
    valid = 1'b0;
  endfunction

  function bit busy();
    return valid || (exp_q.size() != 0) || (n_left != 0);
  endfunction

  function void sample (longint c, bit ready, bit rsp_valid, logic [127:0] rsp);
    mul_req_t r;
    logic [127:0] exp;
    int lat;
    if (valid) begin
      if (int'(c - offer_cycle) > int'(cfg.mul_lat_max())) begin
        tb_report::error(
            $sformatf(
            "cycle %0d: side-port request waits %0d cycles for mul_ready_o", c, c - offer_cycle));
      end
      if (ready) begin
        r.a = a;
        r.b = b;
        r.acc_cycle = c;
        exp_q.push_back(r);
        if (int'(c - offer_cycle) > wait_hi) wait_hi = int'(c - offer_cycle);
        valid = 1'b0;
      end
    end
    if (!rsp_valid && exp_q.size() != 0 && int'(c - exp_q[0].acc_cycle) > int'(cfg.mul_lat_max()))
    begin
      tb_report::error(
          $sformatf(
          "cycle %0d: no side-port product %0d cycles after its request", c, c - exp_q[0].acc_cycle
          ));
      void'(exp_q.pop_front());
    end
    if (rsp_valid) begin
      if (exp_q.size() == 0) begin
        tb_report::error($sformatf("cycle %0d: mul_rsp_valid_o with no request waiting", c));
      end else begin
        r   = exp_q.pop_front();
        exp = jice_gf128_ref::mul(r.a, r.b);
        lat = int'(c - r.acc_cycle);
        tb_report::check(rsp == exp, $sformatf(
                         "cycle %0d: side port %h * %h = %h, expected %h", c, r.a, r.b, rsp, exp));
        tb_report::check(lat >= int'(cfg.mul_stages + 2) && lat <= int'(cfg.mul_lat_max()),
                         $sformatf(
                         "cycle %0d: side-port product after %0d cycles, not in %0d .. %0d",
                         c,
                         lat,
                         cfg.mul_stages + 2,
                         cfg.mul_lat_max()
                         ));
        if (lat < lat_lo) lat_lo = lat;
        if (lat > lat_hi) lat_hi = lat;
        n_rsp++;
      end
    end
  endfunction

  function logic [127:0] rand_operand();
    int unsigned r;
    r = $urandom_range(19);
    if (r == 0) return '0;
    if (r == 1) return {1'b1, 127'h0};
    if (r < 6) return jice_gf128_ref::pow(h, $urandom_range(4, 1));
    return gh_job::rand_blk();
  endfunction

  function void drive(longint c);
    if (!valid && n_left != 0 && $urandom_range(999) < rate_pm) begin
      valid       = 1'b1;
      a           = rand_operand();
      b           = rand_operand();
      offer_cycle = c;
      n_left--;
    end
  endfunction

endclass : gh_mul_agent
