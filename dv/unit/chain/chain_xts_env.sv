// chain_xts_env: environment and checks of the XTS chain tests of the chain unit bench.
// The bench plays the J0 stage (xopen, only with xopen_ready_o), the token generator
// (xtw_pop, xrel, and the XC1 return token of a job ending in a stolen block, which the
// generator issues itself), the token arbiter (cand_ready_i with random stalls), the AES and route stage
// (chain_aes_model), the zeroize kill and abort vector (noise: an XTS chain is ended by
// neither) and the write DMA (cres_ready_i); no import or CMAC job runs. Checks, from the
// specification ("AES-XTS: tweak chains and ciphertext stealing", "Tweak chains"; "Chain
// unit and return path", "Issue path", "Return tokens", "Assertions"), never from the design:
// * the open: xopen_chain_o and xopen_buf_o name a chain and a buffer that are free (no
//   open XTS job holds them, no return of their last job is still due); xopen_ready_o high
//   when a buffer has been free for 3 cycles (bench bound); copen_chain_o never an XTS chain
//   in use;
// * tweak tokens: only of an open XTS chain, in unit order, exactly nunits of them, each
//   with block = i_0 + u (internal block order), key = Key2, the key size, AES_FWD, TOK_TEXT,
//   ret 1, the chain, CH_LA, the slot, first, last, mac, cend and sres 0, nbytes 16, data 0;
//   tokens taken minus words popped at most XTW_DEPTH; a candidate held until taken unless
//   its chain was released; an eligible chain (open, units left, room) offered within 4
//   cycles of its increment's end or of the pop that made room (bench bound; the
//   specification's cycle table has 2), plus one cycle per cycle another chain's candidate
//   is offered; none offered more than 2 cycles after its release;
// * tweak buffers: a word returned in cycle r is at the head by r + 2 (the return register
//   and the buffer's flops), the head is always the oldest expected word (E(Key2, i_0 + u),
//   from the reference model, or the XC1 return's block), no word appears that was not
//   returned, and the head of an empty buffer never shows an earlier word (words zeroed at
//   their pop and at the release);
// * the release: the chain and the buffer are free again (xopen_ready_o) within 4 cycles of
//   the release or of the chain's last due return, whichever is later (bench bound), never
//   while a return of the chain is due; returns after the release are dropped (the buffer
//   shows nothing until its next open, and its next job's words are its own);
// * no read request, imp_res or result (XTS chains give none); no valid output in reset.
virtual class chain_xts_env;

  localparam int unsigned OFFER_BOUND = 4;
  localparam int unsigned FREE_BOUND = 4;
  localparam int unsigned READY_BOUND = 3;
  localparam int unsigned REL_TOL = 2;

  typedef struct {
    logic [127:0] word;
    longint       due;
  } bword_t;

  chain_cfg cfg;
  virtual tb_chain_if vif;
  chain_aes_model aes;
  longint cyc;
  bit in_reset;
  // Jobs.
  chain_xts_job todo[$];
  chain_xts_job j0;  // the job offered on xopen, null when none
  chain_xts_job by_chain[int];  // open or draining XTS jobs by chain
  chain_xts_job finished[$];
  chain_xts_job owner[XTW_BUFS];  // job of each buffer (null: free)
  longint buf_free_at[XTW_BUFS];  // the buffer must be free from this cycle
  longint buf_busy_to[XTW_BUFS];  // a return of its last job is due up to this cycle
  longint chain_busy_to[MAX_CHAINS];
  bit buf_used[XTW_BUFS];
  bword_t bq[XTW_BUFS][$];  // expected words of each buffer, oldest first
  bit old_words[XTW_BUFS][logic [127:0]];  // words popped, dropped or released
  bit drop_words[XTW_BUFS][logic [127:0]];  // returns after the release of the buffer's job
  longint next_open;
  int unsigned open_gap_max;  // cycles between opens, at most
  int unsigned pop_pm;  // pops per mille of cycles with a word at the head
  // Inputs of the current cycle.
  bit d_xopen_valid;
  bit d_cand_ready;
  bit d_ret_valid;
  chain_ret_t d_ret;
  logic [XTW_BUFS-1:0] d_pop;
  bit d_xrel;
  int d_xrel_buf;
  chain_xts_job d_cts;  // the job whose XC1 token the generator issues in this cycle
  // Outputs of the previous cycle.
  bit p_cand_valid;
  bit p_cand_ready;
  tok_t p_cand;
  bit p_xopen_ready;
  bit p_xopen_taken;
  // Statistics.
  int unsigned n_tok;
  int unsigned n_words;
  int unsigned n_pops;
  int unsigned n_cts;
  int unsigned n_rel_early;
  int unsigned n_dropped_ret;
  int unsigned n_full;  // cycles with XTW_DEPTH words taken and not popped
  int unsigned n_wait_buf;  // cycles with an open offered and no buffer free
  int unsigned n_withdrawn;
  int unsigned n_kills;
  int unsigned n_aborts;

  function new(chain_cfg cfg, virtual tb_chain_if vif);
    this.cfg      = cfg;
    this.vif      = vif;
    aes           = new(cfg);
    cyc           = 0;
    in_reset      = 1'b1;
    next_open     = 0;
    open_gap_max  = 20;
    pop_pm        = 600;
    n_tok         = 0;
    n_words       = 0;
    n_pops        = 0;
    n_cts         = 0;
    n_rel_early   = 0;
    n_dropped_ret = 0;
    n_full        = 0;
    n_wait_buf    = 0;
    n_withdrawn   = 0;
    n_kills       = 0;
    n_aborts      = 0;
    j0            = null;
    for (int b = 0; b < XTW_BUFS; b++) begin
      owner[b]       = null;
      buf_free_at[b] = 0;
      buf_busy_to[b] = -1;
      buf_used[b]    = 1'b0;
    end
    for (int k = 0; k < MAX_CHAINS; k++) chain_busy_to[k] = -1;
    clear_inputs();
  endfunction

  function void clear_inputs();
    d_xopen_valid = 1'b0;
    d_cand_ready  = 1'b0;
    d_ret_valid   = 1'b0;
    d_ret         = '0;
    d_pop         = '0;
    d_xrel        = 1'b0;
    d_xrel_buf    = 0;
    d_cts         = null;
    p_cand_valid  = 1'b0;
    p_xopen_ready = 1'b0;
    p_xopen_taken = 1'b0;
  endfunction

  function void err(string msg);
    tb_report::error($sformatf("cycle %0d: %s", cyc, msg));
  endfunction

  function void chk(bit ok, string msg);
    tb_report::check(ok, $sformatf("cycle %0d: %s", cyc, msg));
  endfunction

  // An open (not released) job of the chain, or null.
  function chain_xts_job open_job(int ch);
    if (!by_chain.exists(ch)) return null;
    if (by_chain[ch].rel_cycle >= 0) return null;
    return by_chain[ch];
  endfunction

  // The last cycle in which the AES model returns a token of chain ch (-1: none due).
  function longint last_due(int ch);
    longint t;
    t = -1;
    foreach (aes.pend[k])
    if (int'(aes.pend[k].chain) == ch && aes.pend[k].cyc > t) t = aes.pend[k].cyc;
    return t;
  endfunction

  function bit chain_busy(int ch, longint c);
    return (open_job(ch) != null) || (chain_busy_to[ch] >= c);
  endfunction

  function bit buf_busy(int b, longint c);
    return ((owner[b] != null) && (owner[b].rel_cycle < 0)) || (buf_busy_to[b] >= c);
  endfunction

  // Words the job has in the buffer or in flight (tokens taken and the XC1 token).
  function int unsigned held(chain_xts_job j);
    return j.issued + int'(j.cts_issued) - j.popped;
  endfunction

  function bit eligible(chain_xts_job j);
    return j.rel_cycle < 0 && j.issued < j.nunits && held(j) < XTW_DEPTH;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Sampling: the values of cycle c
  // ---------------------------------------------------------------------------------------
  function void sample (longint c);
    chk(!$isunknown({vif.xopen_ready, vif.cand_valid, vif.xtw_valid}),
        "xopen_ready_o, cand_valid_o or xtw_valid_o unknown");
    chk(!vif.crd_req_valid && !vif.imp_res_valid && !vif.cres_valid,
        "a read request, imp_res or result with only XTS chains open");
    sample_open(c);
    sample_cand(c);
    if (d_cts != null) issue_cts(d_cts, c);
    if (d_ret_valid) on_ret(c);
    for (int b = 0; b < XTW_BUFS; b++) sample_buf(c, b);
    if (d_xrel) on_rel(c);
    check_free(c);
    p_cand_valid = vif.cand_valid;
    p_cand_ready = d_cand_ready;
    p_cand       = vif.cand;
  endfunction

  function void sample_open(longint c);
    int ch;
    int b;
    ch = int'(vif.xopen_chain);
    b  = int'(vif.xopen_buf);
    if (vif.copen_ready) begin
      chk(int'(vif.copen_chain) < int'(cfg.chains) && !chain_busy(int'(vif.copen_chain), c),
          $sformatf("copen_chain_o = %0d names a chain held by an XTS job", vif.copen_chain));
    end
    if (vif.xopen_ready) begin
      chk(!$isunknown({vif.xopen_chain, vif.xopen_buf}), "xopen_chain_o or xopen_buf_o unknown");
      chk(ch < int'(cfg.chains) && !chain_busy(ch, c), $sformatf(
          "xopen_ready_o with xopen_chain_o = %0d, a chain in use or with a return due", ch));
      chk(!buf_busy(b, c), $sformatf(
          "xopen_ready_o with xopen_buf_o = %0d, a buffer in use or with a return due", b));
    end else begin
      for (int k = 0; k < XTW_BUFS; k++) begin
        if (!buf_busy(
                k, c
            ) && buf_free_at[k] + longint'(READY_BOUND) <= c &&
                (owner[k] == null || owner[k].done)) begin
          err($sformatf("xopen_ready_o low with buffer %0d free since cycle %0d", k, buf_free_at[k]
              ));
          buf_free_at[k] = c + 1000000;  // report once
          break;
        end
      end
      if (j0 != null) n_wait_buf++;
    end
    if (d_xopen_valid && !vif.xopen_ready) begin
      err("xopen_ready_o fell with no open in the cycle before (the open was offered on it)");
    end
    p_xopen_ready = vif.xopen_ready;
    p_xopen_taken = d_xopen_valid && vif.xopen_ready;
    if (d_xopen_valid && vif.xopen_ready) begin
      // A released job still on this chain or buffer in the bench's view ends here (the
      // unit freed them before the bench bound ran out).
      if (by_chain.exists(ch)) retire(by_chain[ch]);
      if (owner[b] != null && !owner[b].done) retire(owner[b]);
      j0.chain      = ch;
      j0.buf_idx    = b;
      j0.open_cycle = c;
      j0.last_room  = c + 1;
      by_chain[ch]  = j0;
      owner[b]      = j0;
      buf_used[b]   = 1'b1;
      bq[b]         = {};
      j0            = null;
      d_xopen_valid = 1'b0;
      next_open     = c + 1 + longint'($urandom_range(open_gap_max));
    end
  endfunction

  function void sample_cand(longint c);
    bit           v;
    tok_t         t;
    bit           held_t;
    chain_xts_job j;
    int           ch;
    v      = vif.cand_valid;
    t      = vif.cand;
    held_t = p_cand_valid && !p_cand_ready;
    if (held_t && !v) begin
      // Withdrawn: allowed only in the cycles after its chain's release.
      ch = int'(p_cand.comp.chain);
      if (by_chain.exists(
              ch
          ) && by_chain[ch].rel_cycle >= 0 && c <= by_chain[ch].rel_cycle + longint'(REL_TOL)) begin
        n_withdrawn++;
      end else begin
        err($sformatf("candidate of chain %0d withdrawn before it was taken", ch));
      end
      held_t = 1'b0;
    end
    if (held_t) chk(t == p_cand, "cand: the offered token changed before it was taken");
    // Offer deadlines: another chain's candidate in this cycle delays the others by one.
    foreach (by_chain[k]) begin
      j = by_chain[k];
      if (!eligible(j)) begin
        j.offer_since = -1;
        continue;
      end
      if (v && int'(t.comp.chain) == k) continue;
      if (v) j.last_room++;
      if (c > j.last_room + longint'(OFFER_BOUND)) begin
        err($sformatf(
            "%s: eligible since cycle %0d, no tweak token offered (%0d taken, %0d popped)",
            j.describe(),
            j.last_room,
            j.issued,
            j.popped
            ));
        j.last_room = c + 1000000;  // report once
      end
    end
    if (!v) return;
    chk(!$isunknown(t), "cand_o unknown while cand_valid_o");
    ch = int'(t.comp.chain);
    if (!by_chain.exists(ch)) begin
      err($sformatf("candidate of chain %0d, which holds no XTS job", ch));
      return;
    end
    j = by_chain[ch];
    if (j.rel_cycle >= 0) begin
      chk(c <= j.rel_cycle + longint'(REL_TOL), $sformatf(
          "%s: tweak token offered %0d cycles after the release", j.describe(), c - j.rel_cycle));
    end
    if (!held_t) check_tok(j, t);
    if (d_cand_ready) begin
      if (j.issued >= j.nunits) return;
      aes.accept(t, c);
      j.last_take  = c;
      j.last_carry = j.carries(j.issued);
      j.issued++;
      n_tok++;
      j.last_room = c + 1 + longint'(j.last_carry);
      chk(held(j) <= XTW_DEPTH, $sformatf(
          "%s: %0d words taken and not popped, above XTW_DEPTH", j.describe(), held(j)));
      if (held(j) == XTW_DEPTH) n_full++;
    end
  endfunction

  // A new candidate of job j.
  function void check_tok(chain_xts_job j, tok_t t);
    string f;
    if (j.issued >= j.nunits) begin
      err($sformatf("%s: a tweak token after the job's %0d units", j.describe(), j.nunits));
      return;
    end
    f = "";
    if (t.block !== j.tok_block(j.issued)) begin
      f = {
        f, $sformatf(" block %h (expected %h, unit %0d)", t.block, j.tok_block(j.issued), j.issued)
      };
    end
    if (t.key !== j.key2) f = {f, " key"};
    if (t.key_size != j.ks) f = {f, " key_size"};
    if (t.aes_dir != AES_FWD) f = {f, " aes_dir"};
    if (t.comp.kind != TOK_TEXT) f = {f, " kind"};
    if (!t.comp.ret || t.comp.mac || t.comp.cend || t.comp.sres) f = {f, " ret/mac/cend/sres"};
    if (t.comp.chan != CH_LA) f = {f, " chan"};
    if (t.comp.slot != j.slot) f = {f, " slot"};
    if (t.comp.first || t.comp.last) f = {f, " first/last"};
    if (t.comp.nbytes != NBYTES_W'(16)) f = {f, " nbytes"};
    if (t.comp.data != '0) f = {f, " data"};
    chk(f == "", $sformatf("%s: tweak token %0d wrong:%s", j.describe(), j.issued, f));
  endfunction

  // The token generator's XC1 token of job j, taken in cycle c (cand_ready_i low: the
  // chain candidate is not taken in the same cycle).
  function void issue_cts(chain_xts_job j, longint c);
    tok_t t;
    t             = '0;
    t.block       = j.cts_block;
    t.key_size    = j.ks;
    t.aes_dir     = j.cts_dir;
    t.key         = (j.cts_dir == AES_INV) ? jice_aes_ref::inv_key(j.key1, j.ks) : j.key1;
    t.comp.ret    = 1'b1;
    t.comp.xts    = 1'b1;
    t.comp.chain  = CHAIN_W'(j.chain);
    t.comp.kind   = TOK_TEXT;
    t.comp.chan   = CH_LA;
    t.comp.slot   = j.slot;
    t.comp.nbytes = NBYTES_W'(16);
    t.comp.data   = j.cts_data;
    aes.accept(t, c);
    j.cts_issued = 1'b1;
    j.cts_cycle  = c;
    n_cts++;
  endfunction

  function void on_ret(longint c);
    int           ch;
    chain_xts_job j;
    bword_t       w;
    ch = int'(d_ret.chain);
    if (!by_chain.exists(ch)) begin
      err($sformatf("bench: a return of chain %0d, which holds no XTS job", ch));
      return;
    end
    j = by_chain[ch];
    if (j.rel_cycle >= 0 && j.rel_cycle < c) begin
      n_dropped_ret++;  // after the release: dropped
      old_words[j.buf_idx][d_ret.block]  = 1'b1;
      drop_words[j.buf_idx][d_ret.block] = 1'b1;
      return;
    end
    if (j.returned < j.issued) w.word = j.tweak(j.returned);
    else if (j.cts_issued) w.word = j.cts_ret();
    else begin
      err($sformatf("bench: %s: a return with no token due", j.describe()));
      return;
    end
    j.returned++;
    w.due = c + 2;
    bq[j.buf_idx].push_back(w);
    n_words++;
  endfunction

  function void sample_buf(longint c, int b);
    bit                   v;
    logic         [127:0] o;
    chain_xts_job         j;
    v = vif.xtw_valid[b];
    o = vif.xtw[b];
    j = owner[b];
    if (j != null && j.rel_cycle >= 0) begin
      // Released: the head may still show words returned before the release until the
      // buffer is zeroed (check_free), never a return that came after it.
      if (d_pop[b]) err($sformatf("bench: pop of buffer %0d after its release", b));
      if (v && !$isunknown(o) && drop_words[b].exists(o)) begin
        err($sformatf("buffer %0d: a return after the release written into it (%h)", b, o));
      end
      return;
    end
    if (v) begin
      if (bq[b].size() == 0) begin
        err($sformatf("buffer %0d: a head word %h with no return written into it", b, o));
      end else begin
        chk(o === bq[b][0].word, $sformatf(
            "buffer %0d: head %h, expected %h (%s, word %0d)",
            b,
            o,
            bq[b][0].word,
            j == null ? "no job" : j.describe(),
            j == null ? 0 : j.popped
            ));
      end
    end else begin
      if (bq[b].size() != 0 && bq[b][0].due <= c) begin
        err($sformatf(
            "buffer %0d: word returned for cycle %0d not at the head by cycle %0d",
            b,
            bq[b][0].due - 2,
            bq[b][0].due
            ));
        bq[b][0].due = c + 1000000;  // report once
      end
      if (buf_used[b] && !$isunknown(o) && old_words[b].exists(o) && o != '0) begin
        err($sformatf("buffer %0d: empty, its head shows an earlier word %h", b, o));
      end
    end
    if (d_pop[b]) begin
      chk(v, $sformatf("bench: pop of buffer %0d with no word at the head", b));
      if (bq[b].size() != 0) old_words[b][bq[b].pop_front().word] = 1'b1;
      if (j != null) begin
        j.popped++;
        if (j.cts_issued && j.popped == j.nunits + 1) j.cts_popped = 1'b1;
        if (eligible(j) && held(j) == XTW_DEPTH - 1 && j.last_room < c) j.last_room = c;
      end
      n_pops++;
    end
  endfunction

  function void on_rel(longint c);
    chain_xts_job j;
    longint       t;
    j = owner[d_xrel_buf];
    if (j == null || j.rel_cycle >= 0) begin
      err($sformatf("bench: release of buffer %0d, which holds no open job", d_xrel_buf));
      return;
    end
    j.rel_cycle = c;
    foreach (bq[d_xrel_buf][k]) old_words[d_xrel_buf][bq[d_xrel_buf][k].word] = 1'b1;
    if (j.popped < j.nunits + int'(j.cts)) n_rel_early++;
    t = last_due(j.chain);
    chain_busy_to[j.chain] = t;
    buf_busy_to[j.buf_idx] = t;
    buf_free_at[j.buf_idx] = ((t > c) ? t : c) + longint'(FREE_BOUND);
  endfunction

  // A released job leaves the bench's tables.
  function void retire(chain_xts_job j);
    if (j.done) return;
    j.done = 1'b1;
    finished.push_back(j);
    if (by_chain.exists(j.chain) && by_chain[j.chain] == j) by_chain.delete(j.chain);
    bq[j.buf_idx] = {};
  endfunction

  // Released jobs: once the buffer must be free, it must show nothing until its next open.
  function void check_free(longint c);
    chain_xts_job js[$];
    foreach (by_chain[k]) begin
      if (by_chain[k].rel_cycle >= 0 && c >= buf_free_at[by_chain[k].buf_idx]) begin
        js.push_back(by_chain[k]);
      end
    end
    foreach (js[k]) retire(js[k]);
    for (int b = 0; b < XTW_BUFS; b++) begin
      if (owner[b] == null || !owner[b].done) continue;
      chk(!vif.xtw_valid[b], $sformatf("buffer %0d: a head word after its release", b));
      if (!$isunknown(vif.xtw[b]) && vif.xtw[b] != '0) begin
        chk(!old_words[b].exists(vif.xtw[b]), $sformatf(
            "buffer %0d: an earlier word %h after its release", b, vif.xtw[b]));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Driving: the inputs of cycle c
  // ---------------------------------------------------------------------------------------
  // Called once per cycle before the inputs are chosen.
  virtual function void hook(longint c);
  endfunction

  function void drive(longint c);
    bit rel_taken;
    hook(c);
    // J0 stage: the next job waits for xopen_ready_o and opens only with it (xopen_valid_i
    // only with xopen_ready_o): in a cycle after one with xopen_ready_o high and no open, in
    // which it cannot have fallen (it is a flop of the free flags; only an open takes a
    // buffer).
    if (j0 == null && todo.size() != 0 && c >= next_open) j0 = todo.pop_front();
    d_xopen_valid = (j0 != null) && p_xopen_ready && !p_xopen_taken;
    // Token generator: pops, the XC1 token, the release.
    d_pop         = '0;
    d_cts         = null;
    d_xrel        = 1'b0;
    rel_taken     = 1'b0;
    for (int b = 0; b < XTW_BUFS; b++) begin
      chain_xts_job j;
      int unsigned  lim;
      j = owner[b];
      if (j == null || j.rel_cycle >= 0) continue;
      lim = j.nunits + int'(j.cts);
      if (j.rel_after_pops >= 0 && j.rel_after_pops < int'(lim)) lim = j.rel_after_pops;
      if (bq[b].size() != 0 && bq[b][0].due <= c && j.popped < lim && chain_cfg::hit(pop_pm)) begin
        d_pop[b] = 1'b1;
      end
      if (j.cts && !j.cts_issued && j.popped == j.nunits && j.issued == j.nunits && d_cts == null
          && j.rel_after_pops < 0 && chain_cfg::hit(
              500
          )) begin
        d_cts = j;
      end
      if (j.cond_cycle < 0 && j.popped >= lim && (j.rel_after_pops >= 0 || !j.cts || j.cts_popped))
      begin
        j.cond_cycle = c;
      end
      if (j.cond_cycle >= 0 && c >= j.cond_cycle + longint'(j.rel_delay) && !rel_taken &&
          !d_pop[b]) begin
        d_xrel     = 1'b1;
        d_xrel_buf = b;
        rel_taken  = 1'b1;
      end
    end
    d_cand_ready = chain_cfg::hit(cfg.cand_pm) && (d_cts == null);
    d_ret_valid  = aes.drive(c, d_ret);
    apply_inputs();
  endfunction

  function jice_fmt_pkg::xopen_t rand_xopen();
    logic [$bits(jice_fmt_pkg::xopen_t)-1:0] v;
    for (int k = 0; k < $bits(v); k += 32) v[k+:32] = $urandom();
    return jice_fmt_pkg::xopen_t'(v);
  endfunction

  function void apply_inputs();
    logic       [MAX_SLOTS-1:0] ab;
    chain_ret_t                 nr;
    bit                         kv;
    // Import and CMAC side idle; abort and kill noise (an XTS chain ignores both).
    ab = '0;
    if (chain_cfg::hit(30)) begin
      ab = MAX_SLOTS'({$urandom()});
      n_aborts++;
    end
    kv = chain_cfg::hit(10);
    if (kv) n_kills++;
    vif.copen_valid <= 1'b0;
    vif.copen       <= '0;
    vif.imp_nochain <= 1'b0;
    vif.abort_slot  <= ab;
    vif.cand_ready  <= d_cand_ready;
    nr = chain_ret_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    vif.ret_valid     <= d_ret_valid;
    vif.ret           <= d_ret_valid ? d_ret : nr;
    vif.crd_req_ready <= 1'($urandom());
    vif.crd_valid     <= 1'b0;
    vif.crd           <= '0;
    vif.imp_res_ready <= 1'($urandom());
    vif.imp_done      <= 1'b0;
    vif.imp_refused   <= 1'b0;
    vif.kill_valid    <= kv;
    vif.kill_all      <= kv && chain_cfg::hit(300);
    vif.kill_ctx      <= CTX_W'($urandom());
    vif.det_seen      <= MAX_SLOTS'({$urandom()});
    vif.cres_ready    <= 1'($urandom());
    vif.xopen_valid   <= d_xopen_valid;
    vif.xopen         <= d_xopen_valid ? j0.xopen() : rand_xopen();
    vif.xtw_pop       <= d_pop;
    vif.xrel_valid    <= d_xrel;
    vif.xrel_buf      <= d_xrel ? 1'(d_xrel_buf) : 1'($urandom());
  endfunction

  function void drive_idle();
    clear_inputs();
    vif.copen_valid   <= 1'b0;
    vif.copen         <= '0;
    vif.imp_nochain   <= 1'b0;
    vif.abort_slot    <= '0;
    vif.cand_ready    <= 1'b0;
    vif.ret_valid     <= 1'b0;
    vif.ret           <= '0;
    vif.crd_req_ready <= 1'b0;
    vif.crd_valid     <= 1'b0;
    vif.crd           <= '0;
    vif.imp_res_ready <= 1'b0;
    vif.imp_done      <= 1'b0;
    vif.imp_refused   <= 1'b0;
    vif.kill_valid    <= 1'b0;
    vif.kill_all      <= 1'b0;
    vif.kill_ctx      <= '0;
    vif.det_seen      <= '0;
    vif.cres_ready    <= 1'b0;
    vif.xopen_valid   <= 1'b0;
    vif.xopen         <= rand_xopen();
    vif.xtw_pop       <= '0;
    vif.xrel_valid    <= 1'b0;
    vif.xrel_buf      <= 1'b0;
  endfunction

endclass : chain_xts_env
