// chain_env: environment of the chain unit tests: the models, the jobs and the inputs.
// The bench plays the look-aside token generator (copen, imp_nochain, abort_slot), the token
// arbiter (cand_ready_i with stalls that stand for inline and HKEY tokens), the AES and route
// stage (chain_aes_model), the read DMA's chain path (chain_rdma_model over a memory model),
// the key-load sequencer (chain_seq_model), the zeroize kill and the write DMA (det_seen_i,
// cres_ready_i). Imports run one at a time, as the scheduler and the key-load sequencer
// serialize them (specification, "Chain unit and return path", "Install hand-off and
// serialization"): the next one opens only after the previous one's slot is released.
virtual class chain_env;

  chain_cfg cfg;
  virtual tb_chain_if vif;
  jice_mem_model mem;
  chain_gen gen;
  chain_aes_model aes;
  chain_rdma_model rdma;
  chain_seq_model seq;
  longint cyc;
  bit in_reset;
  int unsigned n_resets;
  bit reset_req;
  // Jobs.
  chain_job todo[$];
  chain_job cur;  // the import in flight, null when none
  chain_job by_chain[int];
  chain_job finished[$];
  int unsigned n_dropped;  // jobs ended by a reset
  longint next_start;
  bit used[MAX_CHAINS];
  longint free_since[MAX_CHAINS];
  longint res_zero_from;  // imp_res_o key fields zero from here
  // Inputs of the current cycle.
  bit d_copen_valid;
  bit d_nochain;
  logic [MAX_SLOTS-1:0] d_abort;
  bit d_cand_ready;
  bit d_ret_valid;
  chain_ret_t d_ret;
  bit d_crd_req_ready;
  bit d_crd_valid;
  crd_item_t d_crd;
  bit d_imp_ready;
  bit d_imp_done;
  bit d_imp_refused;
  bit d_kill_valid;
  bit d_kill_all;
  logic [CTX_W-1:0] d_kill_ctx;
  logic [MAX_SLOTS-1:0] d_det;
  bit d_cres_ready;
  logic [MAX_SLOTS-1:0] abort_noise;
  logic [MAX_SLOTS-1:0] det_noise;
  bit imp_ready_block;  // imp_res_ready_i held low (a test holds an offer)
  longint stall_until;  // cand_ready_i low up to this cycle
  int unsigned kill_idle_pm;  // kills between imports, per mille
  // Outputs of the previous cycle (handshake holds).
  bit p_cand_valid;
  bit p_cand_ready;
  tok_t p_cand;
  bit p_crd_req_valid;
  bit p_crd_req_ready;
  crd_req_t p_crd_req;
  bit p_imp_res_valid;
  bit p_imp_res_ready;
  imp_res_t p_imp_res;
  bit p_cres_valid;
  bit p_cres_ready;
  chain_res_t p_cres;
  // Statistics.
  int unsigned n_steps;
  int unsigned n_rt;
  int rt_min;
  int rt_max;
  int first_min;
  int first_max;
  int unsigned n_key_idle;  // cand_o key-material checks
  int unsigned n_res_zero;  // imp_res_o zero checks
  int unsigned n_status[int];
  int unsigned n_kills;
  int unsigned n_aborts;

  function new(chain_cfg cfg, virtual tb_chain_if vif);
    this.cfg     = cfg;
    this.vif     = vif;
    mem          = new();
    gen          = new(cfg);
    aes          = new(cfg);
    rdma         = new(cfg, mem);
    seq          = new(cfg);
    cyc          = 0;
    in_reset     = 1'b1;
    n_resets     = 0;
    reset_req    = 1'b0;
    cur          = null;
    n_dropped    = 0;
    next_start   = 0;
    stall_until  = -1;
    kill_idle_pm = 20;
    n_steps      = 0;
    n_rt         = 0;
    rt_min       = 1 << 30;
    rt_max       = 0;
    first_min    = 1 << 30;
    first_max    = 0;
    n_key_idle   = 0;
    n_res_zero   = 0;
    n_kills      = 0;
    n_aborts     = 0;
    abort_noise  = '0;
    det_noise    = '0;
    clear_state();
  endfunction

  // Called once per cycle before the inputs are chosen (a test may plan a reset).
  virtual function void hook(longint c);
  endfunction

  function void clear_state();
    for (int k = 0; k < MAX_CHAINS; k++) begin
      used[k]       = 1'b0;
      free_since[k] = cyc;
    end
    by_chain.delete();
    res_zero_from   = -1;
    p_cand_valid    = 1'b0;
    p_crd_req_valid = 1'b0;
    p_imp_res_valid = 1'b0;
    p_cres_valid    = 1'b0;
    d_copen_valid   = 1'b0;
    d_nochain       = 1'b0;
    d_abort         = '0;
    d_cand_ready    = 1'b0;
    d_ret_valid     = 1'b0;
    d_crd_req_ready = 1'b0;
    d_crd_valid     = 1'b0;
    d_imp_ready     = 1'b0;
    d_imp_done      = 1'b0;
    d_imp_refused   = 1'b0;
    d_kill_valid    = 1'b0;
    d_kill_all      = 1'b0;
    d_kill_ctx      = '0;
    d_det           = '0;
    d_cres_ready    = 1'b0;
    imp_ready_block = 1'b0;
  endfunction

  static function string fmt_res(imp_res_t r);
    return $sformatf(
        {
          "install %b flush %b tgt %0d key_size %0d usage %0d policy %h xpn %b ssci %h ",
          "salt %h key %h key2 %h"
        },
        r.install,
        r.flush,
        r.tgt,
        int'(r.key_size),
        int'(r.usage),
        r.policy,
        r.xpn,
        r.salt.ssci,
        r.salt.salt,
        r.key,
        r.key2
    );
  endfunction

  static function string fmt_comp(comp_t p);
    return $sformatf(
        {
          "ret %b chain %0d cend %b mac %b xts %b sres %b kind %0d chan %0d slot %0d ",
          "dir %0d first %b last %b nbytes %0d data %h"
        },
        p.ret,
        p.chain,
        p.cend,
        p.mac,
        p.xts,
        p.sres,
        int'(p.kind),
        int'(p.chan),
        p.slot,
        int'(p.dir),
        p.first,
        p.last,
        p.nbytes,
        p.data
    );
  endfunction

  static function string fmt_req(crd_req_t r);
    return $sformatf(
        "chain %0d slot %0d addr %h len %0d fld %0d cont %b fend %b sgl %b axprot %h axcache %h",
        r.chain,
        r.slot,
        r.addr,
        r.len,
        int'(r.fld),
        r.cont,
        r.fend,
        r.sgl,
        r.axprot,
        r.axcache
    );
  endfunction

  static function string fmt_cres(chain_res_t r);
    return $sformatf(
        "slot %0d status %0d phase %0d nbytes %0d data %h",
        r.slot,
        int'(r.status),
        int'(r.phase),
        r.nbytes,
        r.data
    );
  endfunction

  function void err(string msg);
    tb_report::error($sformatf("cycle %0d: %s", cyc, msg));
  endfunction

  function void chk(bit ok, string msg);
    tb_report::check(ok, $sformatf("cycle %0d: %s", cyc, msg));
  endfunction

  function void exp_result(chain_job j, output status_e st, output phase_e ph);
    ph = PH_NONE;
    if (j.ended) begin
      st = j.cause_st;
      ph = j.cause_ph;
    end else if (!j.verdict) st = ST_UNWRAP_FAIL;
    else if (j.got_refused) st = ST_KEY_REFUSED;
    else st = ST_OK;
  endfunction


  // ---------------------------------------------------------------------------------------
  // Driving: the inputs of cycle c
  // ---------------------------------------------------------------------------------------
  function void drive(longint c);
    bit busy;
    hook(c);
    // Job sequencing: the slot release, the next job.
    if (cur != null && cur.release_cycle >= 0 && c >= cur.release_cycle) begin
      finished.push_back(cur);
      cur        = null;
      next_start = c + 1 + longint'($urandom_range(20));
    end
    d_nochain = 1'b0;
    if (cur == null && todo.size() != 0 && c >= next_start) begin
      cur = todo.pop_front();
      if (cur.nochain) begin
        d_nochain = 1'b1;
      end else begin
        mem.write_bytes(cur.ptr, cur.blob);
        d_copen_valid = 1'b1;
      end
    end
    // Aborts: the job's slot from its abort cycle until its release; other slots noise.
    if ($urandom_range(99) == 0) abort_noise = MAX_SLOTS'({$urandom()});
    d_abort = abort_noise;
    if (cur != null) begin
      d_abort[cur.slot] = (cur.abort_cycle >= 0 && c >= cur.abort_cycle);
    end
    // det_seen: the job's slot from its det cycle until the result's take; others noise.
    if ($urandom_range(49) == 0) det_noise = MAX_SLOTS'({$urandom()});
    d_det = det_noise;
    if (cur != null && !cur.nochain) begin
      d_det[cur.slot] = cur.det_cycle >= 0 && c >= cur.det_cycle && cur.cres_take < 0;
    end
    // Token arbiter, AES return, reads.
    d_cand_ready    = (c > stall_until) && chain_cfg::hit(cfg.cand_pm);
    d_ret_valid     = aes.drive(c, d_ret);
    d_crd_req_ready = chain_cfg::hit(cfg.crd_req_pm);
    d_crd_valid     = rdma.drive(c, d_crd);
    // Key-load sequencer.
    d_imp_ready     = seq.ready() && !imp_ready_block;
    seq.drive(c, d_imp_done, d_imp_refused);
    // Zeroize kills: in DONE by the job's plan, between imports at random.
    d_kill_valid = 1'b0;
    d_kill_all   = 1'($urandom());
    d_kill_ctx   = CTX_W'($urandom());
    busy         = (cur != null) && !(cur.st == CS_DONE || cur.st == CS_FREE);
    if (cur != null && cur.st == CS_DONE && cur.kill_plan != KL_NONE && !cur.nochain &&
        c == cur.done_cycle + 2) begin
      d_kill_valid = 1'b1;
      d_kill_all   = (cur.kill_plan == KL_ALL);
      if (cur.kill_plan == KL_KEK) d_kill_ctx = cur.kek_ctx;
      else if (cur.kill_plan == KL_OTHER) begin
        do d_kill_ctx = CTX_W'($urandom_range(cfg.num_ctx - 1)); while (d_kill_ctx == cur.kek_ctx);
      end
    end else if (!busy && !d_copen_valid && !d_nochain && chain_cfg::hit(kill_idle_pm)) begin
      d_kill_valid = 1'b1;
      d_kill_ctx   = CTX_W'($urandom_range(cfg.num_ctx - 1));
    end
    if (d_kill_valid) n_kills++;
    d_cres_ready = chain_cfg::hit(cfg.cres_pm);
    apply_inputs();
  endfunction

  function jice_fmt_pkg::fmt_copen_t rand_copen();
    logic [$bits(jice_fmt_pkg::fmt_copen_t)-1:0] v;
    for (int k = 0; k < $bits(v); k += 32) v[k+:32] = $urandom();
    return jice_fmt_pkg::fmt_copen_t'(v);
  endfunction

  function void apply_inputs();
    chain_ret_t nr;
    crd_item_t  ni;
    vif.copen_valid <= d_copen_valid;
    vif.copen       <= d_copen_valid ? cur.copen() : rand_copen();
    vif.imp_nochain <= d_nochain;
    vif.abort_slot  <= d_abort;
    vif.cand_ready  <= d_cand_ready;
    nr = chain_ret_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    vif.ret_valid <= d_ret_valid;
    vif.ret       <= d_ret_valid ? d_ret : nr;
    ni = crd_item_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    vif.crd_req_ready <= d_crd_req_ready;
    vif.crd_valid     <= d_crd_valid;
    vif.crd           <= d_crd_valid ? d_crd : ni;
    vif.imp_res_ready <= d_imp_ready;
    vif.imp_done      <= d_imp_done;
    vif.imp_refused   <= d_imp_refused;
    vif.kill_valid    <= d_kill_valid;
    vif.kill_all      <= d_kill_all;
    vif.kill_ctx      <= d_kill_ctx;
    vif.det_seen      <= d_det;
    vif.cres_ready    <= d_cres_ready;
    apply_xts();
  endfunction

  // The XTS inputs of the current cycle: idle in the import tests; the XTS environment
  // overrides this.
  virtual function void apply_xts();
    drive_xts_idle();
  endfunction

  // The XTS ports idle: no open, no pop, no release (the open record random, as it is not
  // looked at without xopen_valid_i).
  function void drive_xts_idle();
    logic [$bits(jice_fmt_pkg::xopen_t)-1:0] v;
    for (int k = 0; k < $bits(v); k += 32) v[k+:32] = $urandom();
    vif.xopen_valid <= 1'b0;
    vif.xopen       <= jice_fmt_pkg::xopen_t'(v);
    vif.xtw_pop     <= '0;
    vif.xrel_valid  <= 1'b0;
    vif.xrel_buf    <= 1'($urandom());
  endfunction

  function void drive_idle();
    clear_state();
    vif.copen_valid   <= 1'b0;
    vif.copen         <= rand_copen();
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
    drive_xts_idle();
  endfunction

endclass : chain_env
