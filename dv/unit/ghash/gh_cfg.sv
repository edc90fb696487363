// gh_cfg: parameters and knobs of one GHASH unit testbench run.
// The unit's parameters (LANES, MUL_STAGES, slot counts) come from the configuration; the
// latency bounds are those of the specification, section "Latency" and the bound table of
// section "Issue arbiter" of the GHASH unit.
class gh_cfg;

  int unsigned lanes;
  int unsigned mul_stages;
  int unsigned la_slots;  // look-aside job slots 0 .. la_slots-1
  int unsigned num_slots;  // inline frames use la_slots .. num_slots-1
  int unsigned jobs;  // random jobs per phase (+jobs)
  int unsigned max_cycles;  // watchdog (+max_cycles)
  string       test;

  function new(int unsigned lanes, int unsigned mul_stages, int unsigned la_slots,
               int unsigned num_slots);
    this.lanes      = lanes;
    this.mul_stages = mul_stages;
    this.la_slots   = la_slots;
    this.num_slots  = num_slots;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 400;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
  endfunction

  // Bound of the issue delay d for any group (specification table, S = MUL_STAGES).
  function int unsigned dmax();
    case (mul_stages)
      1: return 1;
      2: return 2;
      3: return 4;
      default: return 5;
    endcase
  endfunction

  // Cycles from a job's closing token (LEN or NULL) at in_i to sum_valid_o: 2 + S + d.
  function int unsigned lat_min();
    return 2 + mul_stages;
  endfunction

  function int unsigned lat_max();
    return 2 + mul_stages + dmax();
  endfunction

  // Side port: at most one request ahead in the two-entry FIFO; each head issues within 6
  // cycles of reaching the head; the product leaves MUL_STAGES + 1 cycles after its issue.
  function int unsigned mul_lat_max();
    return 2 * (6 + 1) + mul_stages + 2;
  endfunction

  // IV hash of nblk blocks under full data load: the H^1 read waits at most 4 cycles, each
  // block waits for the previous product (max(2, S) cycles) and at most 6 cycles for the
  // spare lane; J0 leaves MUL_STAGES + 1 cycles after the last issue.
  function int unsigned ivh_lat_max(int unsigned nblk);
    int unsigned step;
    step = (mul_stages > 2) ? mul_stages : 2;
    return 4 + 2 + nblk * (step + 6 + 1) + mul_stages + 2;
  endfunction

  function int unsigned chan_slot_lo(chan_e ch);
    return (ch == CH_LA) ? 0 : la_slots;
  endfunction

  function int unsigned chan_slot_hi(chan_e ch);
    return (ch == CH_LA) ? la_slots - 1 : num_slots - 1;
  endfunction

endclass : gh_cfg
