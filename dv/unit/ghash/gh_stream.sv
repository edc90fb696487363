// gh_stream: plays the route stage (GHASH tokens on in_i) and the formatter's H-power writes
// (hp_*) for the GHASH unit testbench, one cycle at a time.
// Jobs queued per channel by a test are prepared in order (a free job slot of the channel,
// the H powers written through hp_* at least one cycle before the job's first token or IV
// block; a slot is written only while no job of it is in flight: it is freed when the job's
// sum leaves the unit) and then streamed: at most one token per cycle, the channels mixed
// as the test asks (one channel, alternating block by block, or random), with idle cycles
// at a given rate. The spacing rule jice_pkg::GH_JOB_GAP is kept at its limit: per channel,
// the first token of job k+2 comes no earlier than GH_JOB_GAP + 1 cycles after the last
// token of job k. A job with an IV streams after its J0 is back. Each job whose closing
// token went out is handed to the scoreboard; jobs on one channel with no idle cycle and no
// token of the other channel get the exact latency the specification gives.
class gh_stream;

  typedef enum int {
    MIX_RANDOM,  // random channel, la_pm per mille look-aside
    MIX_ALT,     // channels alternate block by block
    MIX_LA,      // look-aside only
    MIX_IL       // inline only
  } mix_e;

  localparam longint QUIET = 16;  // cycles of silence that make a job start independent

  gh_cfg cfg;
  gh_scoreboard sb;
  gh_ivh_agent ivh;
  gh_job gen_q[2][$];
  gh_job prep_q[2][$];
  gh_job cur[2];
  gh_job prev[2];
  int unsigned tok_idx[2];
  longint end_hist[2][$];
  longint last_tok_cycle[2];
  bit slot_busy[MAX_SLOTS];
  // Knobs.
  mix_e mix;
  int unsigned idle_pm;
  int unsigned la_pm;
  int unsigned prep_depth;  // jobs prepared ahead per channel; 0: just in time
  bit exact;  // give eligible jobs their exact latency
  // Drive of the cycle.
  bit in_valid;
  gh_in_t in_tok;
  bit hp_we;
  logic [SLOT_W-1:0] hp_slot;
  logic [HPOW_W-1:0] hp_data;
  // Statistics.
  longint n_tok;
  longint n_idle_rule;  // idle cycles only because of the spacing rule
  longint n_idle_both;  // idle cycles while both channels have jobs
  int unsigned n_started;
  int unsigned n_ended;
  int unsigned n_dropped;  // jobs started, then dropped by a reset
  int unsigned hp_rr;
  chan_e alt_next;

  function new(gh_cfg cfg, gh_scoreboard sb, gh_ivh_agent ivh);
    this.cfg    = cfg;
    this.sb     = sb;
    this.ivh    = ivh;
    mix         = MIX_RANDOM;
    idle_pm     = 0;
    la_pm       = 500;
    prep_depth  = 2;
    exact       = 1'b0;
    in_tok      = '0;
    hp_slot     = '0;
    hp_data     = '0;
    n_tok       = 0;
    n_idle_rule = 0;
    n_idle_both = 0;
    n_started   = 0;
    n_ended     = 0;
    n_dropped   = 0;
    hp_rr       = 0;
    alt_next    = CH_LA;
    reset();
  endfunction

  // Reset of the formatter side: open and prepared jobs are dropped, every slot is free.
  function void reset();
    for (int ch = 0; ch < 2; ch++) begin
      if (cur[ch] != null) n_dropped++;
      prep_q[ch]         = {};
      cur[ch]            = null;
      prev[ch]           = null;
      end_hist[ch]       = {};
      last_tok_cycle[ch] = -1000;
    end
    foreach (slot_busy[s]) slot_busy[s] = 1'b0;
    in_valid = 1'b0;
    hp_we    = 1'b0;
  endfunction

  function void push(gh_job j);
    gen_q[j.chan].push_back(j);
  endfunction

  function bit chan_busy(int ch);
    return gen_q[ch].size() != 0 || prep_q[ch].size() != 0 || cur[ch] != null;
  endfunction

  function bit busy();
    return chan_busy(0) || chan_busy(1);
  endfunction

  function void release_slot(gh_job j);
    slot_busy[j.slot] = 1'b0;
  endfunction

  // A random free slot of the channel, or -1.
  function int alloc_slot(chan_e ch);
    int free[$];
    for (int s = int'(cfg.chan_slot_lo(ch)); s <= int'(cfg.chan_slot_hi(ch)); s++) begin
      if (!slot_busy[s]) free.push_back(s);
    end
    if (free.size() == 0) return -1;
    return free[$urandom_range(free.size()-1)];
  endfunction

  // Prepares the channel's next job; returns 1 when it used the hp_* write port.
  function bit prepare(chan_e ch, longint c);
    gh_job       j;
    int          s;
    int unsigned depth;
    depth = prep_depth;
    if (prep_depth == 0) depth = (cur[ch] == null) ? 1 : 0;
    if (prep_q[ch].size() >= depth || gen_q[ch].size() == 0) return 1'b0;
    s = alloc_slot(ch);
    if (s < 0) return 1'b0;
    j = gen_q[ch].pop_front();
    j.slot = SLOT_W'(s);
    slot_busy[s] = 1'b1;
    j.build(cfg.lanes);
    prep_q[ch].push_back(j);
    j.hp_written = 1'b1;
    if (!j.needs_h() && !j.has_iv()) begin
      j.hp_cycle = c - 1;  // a NULL job reads no H power
      return 1'b0;
    end
    j.hp_cycle = c;
    hp_we      = 1'b1;
    hp_slot    = j.slot;
    hp_data    = j.hpow;
    if (j.has_iv()) ivh.push(j);
    return 1'b1;
  endfunction

  function bit can_send(chan_e ch, longint c, output bit rule_blocked);
    gh_job j;
    rule_blocked = 1'b0;
    if (cur[ch] != null) return 1'b1;
    if (prep_q[ch].size() == 0) return 1'b0;
    j = prep_q[ch][0];
    if (j.hp_cycle >= c) return 1'b0;
    if (j.has_iv() && !(j.j0_done && j.j0_cycle < c)) return 1'b0;
    if (end_hist[ch].size() == 2 && (c - end_hist[ch][0] - 1) < longint'(GH_JOB_GAP)) begin
      rule_blocked = 1'b1;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function void issue(chan_e ch, longint c);
    gh_job       j;
    chan_e       other;
    int unsigned tail;
    int unsigned d;
    other = (ch == CH_LA) ? CH_IL : CH_LA;
    if (cur[ch] == null) begin
      j = prep_q[ch].pop_front();
      cur[ch] = j;
      tok_idx[ch] = 0;
      j.first_cycle = c;
      j.consecutive = 1'b1;
      // An exact latency needs a start that depends on nothing earlier: right after an
      // eligible job of the channel, or after a quiet stretch; and the other channel quiet.
      if (!exact || (c - last_tok_cycle[other]) <= QUIET) j.consecutive = 1'b0;
      if (!((prev[ch] != null && prev[ch].exp_lat >= 0 && prev[ch].end_cycle == c - 1) ||
            (c - last_tok_cycle[ch]) > QUIET)) begin
        j.consecutive = 1'b0;
      end
      n_started++;
    end else begin
      j = cur[ch];
      if (c != j.last_tok_cycle + 1) j.consecutive = 1'b0;
    end
    in_valid = 1'b1;
    in_tok   = j.toks[tok_idx[ch]];
    tok_idx[ch]++;
    j.last_tok_cycle   = c;
    last_tok_cycle[ch] = c;
    n_tok++;
    if (tok_idx[ch] == j.toks.size()) begin
      j.end_cycle = c;
      end_hist[ch].push_back(c);
      if (end_hist[ch].size() > 2) void'(end_hist[ch].pop_front());
      if (j.consecutive && !j.ends_null() && j.n_blocks >= 2 &&
          j.n_blocks >= cfg.mul_stages && last_tok_cycle[other] < j.first_cycle) begin
        // Specification, section "Latency": d = 0 for a tail of MUL_STAGES blocks or more
        // or for a job's only group; d = MUL_STAGES - n for a tail of n blocks right after
        // a full group.
        tail = j.tail_blocks(cfg.lanes);
        d = (j.n_blocks > cfg.lanes && tail < cfg.mul_stages) ? cfg.mul_stages - tail : 0;
        j.exp_lat = int'(cfg.lat_min() + d);
      end
      sb.expect_job(j);
      prev[ch] = j;
      cur[ch]  = null;
      n_ended++;
    end
  endfunction

  // Drive of cycle c: at most one H-power write and at most one token.
  function void step(longint c);
    bit    ok          [2];
    bit    blocked     [2];
    bit    any_blocked;
    int    pick;
    chan_e ch;
    hp_we    = 1'b0;
    in_valid = 1'b0;
    for (int k = 0; k < 2; k++) begin
      ch = chan_e'((hp_rr + k) % 2);
      if (prepare(ch, c)) begin
        hp_rr = (ch == CH_LA) ? 1 : 0;
        break;
      end
    end
    ok[0] = can_send(CH_LA, c, blocked[0]);
    ok[1] = can_send(CH_IL, c, blocked[1]);
    any_blocked = blocked[0] || blocked[1];
    pick = -1;
    case (mix)
      MIX_LA: if (ok[0]) pick = 0;
      MIX_IL: if (ok[1]) pick = 1;
      MIX_ALT: begin
        if (ok[0] && ok[1]) pick = int'(alt_next);
        else if (ok[0]) pick = 0;
        else if (ok[1]) pick = 1;
      end
      default: begin
        if (ok[0] && ok[1]) pick = ($urandom_range(999) < la_pm) ? 0 : 1;
        else if (ok[0]) pick = 0;
        else if (ok[1]) pick = 1;
      end
    endcase
    if (pick >= 0 && idle_pm != 0 && $urandom_range(999) < idle_pm) pick = -1;
    if (pick >= 0) begin
      issue(chan_e'(pick), c);
      alt_next = (pick == 0) ? CH_IL : CH_LA;
    end else begin
      if (any_blocked) n_idle_rule++;
      if (chan_busy(0) && chan_busy(1)) n_idle_both++;
    end
  endfunction

endclass : gh_stream
