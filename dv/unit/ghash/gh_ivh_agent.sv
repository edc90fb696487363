// gh_ivh_agent: plays the formatter on the GHASH IV-hash port.
// For each job with an IV (not 96 bits) whose H powers are in the job-slot RAM, it sends
// the zero-padded IV blocks and then the length block 0^64 || [len(IV)]64 with ivh_last_i,
// one IV hash at a time, with ivh_slot_i held from the first block to ivh_done_o. Valid and
// block are held until ivh_ready_o takes them; random gaps between blocks. It checks that
// ivh_done_o comes only for a hash whose last block was taken, that ivh_j0_o equals the
// reference model's J0 (jice_ghash_ref::j0), and that the hash finishes within the bound
// derived from the specification (gh_cfg::ivh_lat_max), and records J0 in the job so that
// the job's data tokens may follow.
class gh_ivh_agent;

  typedef enum int {
    IVH_IDLE,
    IVH_SEND,
    IVH_WAIT
  } ivh_state_e;

  gh_cfg                    cfg;
  gh_job                    req_q                                                  [$];
  gh_job                    cur;
  ivh_state_e               state;
  logic        [     127:0] blks                                                   [$];
  int unsigned              idx;
  longint                   t_first;
  int unsigned              gap_pm;  // per mille of cycles without a block offered
  // Port drive.
  bit                       valid;
  logic        [     127:0] data;
  bit                       last;
  logic        [SLOT_W-1:0] slot;
  // Statistics.
  int unsigned              n_done;
  int                       lat_hi;

  function new(gh_cfg cfg);
    this.cfg = cfg;
    gap_pm   = 0;
    n_done   = 0;
    lat_hi   = 0;
    slot     = '0;
    data     = '0;
    reset();
  endfunction

  function void reset();
    req_q = {};
    cur   = null;
    state = IVH_IDLE;
    valid = 1'b0;
    last  = 1'b0;
  endfunction

  function void push(gh_job j);
    req_q.push_back(j);
  endfunction

  function bit busy();
    return (state != IVH_IDLE) || (req_q.size() != 0);
  endfunction

  // Port values of cycle c.
  function void sample (longint c, bit ready, bit done, logic [127:0] j0);
    int lat;
    if (state == IVH_WAIT && !done && int'(c - t_first) > int'(cfg.ivh_lat_max(blks.size()))) begin
      tb_report::error(
          $sformatf(
          "cycle %0d: %s: no J0 %0d cycles after the first IV block", c, cur.describe(), c - t_first
          ));
      state = IVH_IDLE;
      cur   = null;
    end
    if (valid && ready) begin
      valid = 1'b0;
      if (last) state = IVH_WAIT;
      else idx++;
    end
    if (done) begin
      if (state != IVH_WAIT) begin
        tb_report::error($sformatf("cycle %0d: ivh_done_o with no IV hash waiting", c));
      end else begin
        lat = int'(c - t_first);
        tb_report::check(j0 == cur.exp_j0, $sformatf(
                         "cycle %0d: %s: J0 %h, expected %h", c, cur.describe(), j0, cur.exp_j0));
        tb_report::check(lat <= int'(cfg.ivh_lat_max(blks.size())), $sformatf(
                         "cycle %0d: %s: IV hash of %0d blocks took %0d cycles, bound %0d",
                         c,
                         cur.describe(),
                         blks.size(),
                         lat,
                         cfg.ivh_lat_max(
                             blks.size()
                         )
                         ));
        if (lat > lat_hi) lat_hi = lat;
        cur.j0_done  = 1'b1;
        cur.j0_cycle = c;
        n_done++;
        cur   = null;
        state = IVH_IDLE;
      end
    end
  endfunction

  // Port values for cycle c.
  function void drive(longint c);
    if (state == IVH_IDLE && req_q.size() != 0 && req_q[0].hp_written && req_q[0].hp_cycle < c)
    begin
      cur  = req_q.pop_front();
      blks = {};
      jice_bytes::to_blks(cur.iv, blks);
      blks.push_back(jice_ghash_ref::len_blk(0, cur.iv.size()));
      idx     = 0;
      state   = IVH_SEND;
      t_first = c;
      slot    = cur.slot;
      valid   = 1'b1;  // the first block without a gap, so t_first is its first cycle
      data    = blks[0];
      last    = (blks.size() == 1);
      return;
    end
    if (state == IVH_SEND && !valid && ($urandom_range(999) >= gap_pm)) begin
      valid = 1'b1;
      data  = blks[idx];
      last  = (idx == blks.size() - 1);
    end
  endfunction

endclass : gh_ivh_agent
