// gh_scoreboard: checks the sums the GHASH unit sends to the tag unit.
// Per channel, the jobs whose closing token (LEN or NULL) reached in_i wait in order; each
// sum_valid_o must match the oldest job of its channel: slot, aborted flag and sum (the
// reference model's GHASH_H(A, C), or the NULL's status and phase). The latency from the
// closing token to the sum is checked against the specification's bounds (2 + S .. 2 + S +
// d_max; a job past the upper bound with no sum fails in that cycle) and, for jobs the
// stream generator marks, against the exact value the specification gives. A sum with no job waiting (for example a stale one after a reset) is
// an error.
class gh_scoreboard;

  gh_cfg       cfg;
  gh_job       exp_q          [2][$];
  // Statistics.
  int unsigned n_sums;
  int unsigned n_aborted;
  int unsigned n_exact;
  int          lat_lo;
  int          lat_hi;
  longint      last_sum_cycle;

  function new(gh_cfg cfg);
    this.cfg = cfg;
    n_sums    = 0;
    n_aborted = 0;
    n_exact   = 0;
    lat_lo    = 1 << 30;
    lat_hi    = 0;
  endfunction

  function void expect_job(gh_job j);
    exp_q[j.chan].push_back(j);
  endfunction

  function int unsigned pending();
    return exp_q[0].size() + exp_q[1].size();
  endfunction

  // Outputs of cycle c: released is set to the job whose sum came out.
  function void sample (longint c, bit valid, gh_sum_t s, output gh_job released);
    gh_job j;
    int    lat;
    released = null;
    check_overdue(c, valid ? int'(s.chan) : -1);
    if (!valid) return;
    if ($isunknown(s)) begin
      tb_report::error($sformatf("cycle %0d: sum_o has unknown bits with sum_valid_o", c));
      return;
    end
    if (exp_q[s.chan].size() == 0) begin
      tb_report::error(
          $sformatf("cycle %0d: sum on channel %0d slot %0d with no job waiting", c, s.chan, s.slot
          ));
      return;
    end
    j = exp_q[s.chan].pop_front();
    released = j;
    lat = int'(c - j.end_cycle);
    n_sums++;
    if (j.exp_aborted) n_aborted++;
    tb_report::check(s.slot == j.slot, $sformatf(
                     "cycle %0d: %s: sum slot %0d, expected %0d", c, j.describe(), s.slot, j.slot));
    tb_report::check(
        s.aborted == j.exp_aborted, $sformatf(
        "cycle %0d: %s: aborted %0b, expected %0b", c, j.describe(), s.aborted, j.exp_aborted));
    tb_report::check(s.sum == j.exp_sum, $sformatf(
                     "cycle %0d: %s: sum %h, expected %h", c, j.describe(), s.sum, j.exp_sum));
    tb_report::check(lat >= int'(cfg.lat_min()) && lat <= int'(cfg.lat_max()), $sformatf(
                     "cycle %0d: %s: latency %0d outside %0d .. %0d",
                     c,
                     j.describe(),
                     lat,
                     cfg.lat_min(),
                     cfg.lat_max()
                     ));
    if (j.exp_lat >= 0) begin
      n_exact++;
      tb_report::check(
          lat == j.exp_lat, $sformatf(
          "cycle %0d: %s: latency %0d, the specification gives %0d", c, j.describe(), lat, j.exp_lat
          ));
    end
    if (lat < lat_lo) lat_lo = lat;
    if (lat > lat_hi) lat_hi = lat;
    last_sum_cycle = c;
  endfunction

  // The oldest job of each channel (but the one whose sum is out in cycle c) must not be
  // past the latency bound: a lost sum fails at once, before a reset could hide it.
  function void check_overdue(longint c, int out_chan);
    for (int ch = 0; ch < 2; ch++) begin
      if (exp_q[ch].size() == 0) continue;
      if (ch == out_chan) continue;
      if (c - exp_q[ch][0].end_cycle > longint'(cfg.lat_max())) begin
        tb_report::error($sformatf(
                         "cycle %0d: %s: no sum %0d cycles after its last token",
                         c,
                         exp_q[ch][0].describe(),
                         c - exp_q[ch][0].end_cycle
                         ));
        void'(exp_q[ch].pop_front());
      end
    end
  endfunction

  function void reset();
    exp_q[0] = {};
    exp_q[1] = {};
  endfunction

  function void report();
    tb_report::info($sformatf(
                    "sums: %0d checked (%0d aborted, %0d at an exact latency), latency %0d .. %0d",
                    n_sums,
                    n_aborted,
                    n_exact,
                    lat_lo,
                    lat_hi
                    ));
  endfunction

endclass : gh_scoreboard
