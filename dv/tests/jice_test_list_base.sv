// jice_test_list_base: common part of the tests that end an SG-list read (gather lists: AAD,
//                      source; scatter list: destination) and reuse the job's slot ("Read
//                      DMA", "A stop belongs to its job"; "Queue scheduler", job table).
// Function: victim jobs whose chosen list has 9..12 entries at a 128-byte-aligned address,
//           so that by the list reader's rule (bursts of up to eight entries, never across a
//           128-byte boundary) its first burst holds entries 0..7 and its second the rest;
//           jobs that fail at dispatch (CTX_INVALID: a slot, no read, a completion) as
//           fillers; good reuse jobs with lists and fields. The scheduler's free list of
//           slots is a FIFO filled with every slot after reset and fed in completion order,
//           which is dispatch order, so the JOB_SLOTS-th job dispatched after a victim takes
//           the victim's slot: a test dispatches exactly JOB_SLOTS - 1 jobs between the two,
//           and check_reuse() confirms the slot from the read DMA's job port (jice_probe).
//           After a victim's completion every buffer of it is watched: an AXI read or write
//           touching one fails the test (no access of a job after its completion). The
//           intake wait: when the victim's later list burst is held at the memory past the
//           victim's completion and the reuse job has reached the read DMA, no read of the
//           reuse job may be issued before the held burst's last R beat (the read DMA accepts
//           the next job of a slot only once the stopped job's reads have ended); such
//           cases are counted in n_wait.
class jice_test_list_base extends jice_test_base;

  localparam int unsigned L_AAD = 0;
  localparam int unsigned L_SRC = 1;
  localparam int unsigned L_DST = 2;

  int unsigned n_sub;  // jobs submitted
  int unsigned n_reuse;  // reuse jobs that took their victim's slot
  int unsigned n_wait;  // reuse jobs that waited at the intake for a held list burst
  int unsigned n_wait_list[3];
  jice_axi_err_rule watches[$];  // every buffer of every completed victim
  int unsigned invalid_ctx;

  function new(string n, jice_env e);
    super.new(n, e);
    n_sub   = 0;
    n_reuse = 0;
    n_wait  = 0;
    foreach (n_wait_list[k]) n_wait_list[k] = 0;
  endfunction

  static function string list_name(int unsigned l);
    case (l)
      L_AAD:   return "AAD list";
      L_SRC:   return "source list";
      default: return "destination list";
    endcase
  endfunction

  function jice_job sub(jice_job_spec s);
    n_sub++;
    return env.build_submit(s);
  endfunction

  // Beats of a list burst of eight entries (16 bytes each).
  function int unsigned burst_beats();
    return 128 / cfg.axi_bytes;
  endfunction

  // A context that is not valid (for the fillers), found once after the bring-up.
  function void find_invalid_ctx();
    invalid_ctx = cfg.num_ctx;
    for (int unsigned c = 0; c < cfg.num_ctx; c++) begin
      if (!env.ctxs.get(c).valid) begin
        invalid_ctx = c;
        break;
      end
    end
    if (invalid_ctx >= cfg.num_ctx) jice_tb_log::error("no invalid context for the fillers");
  endfunction

  // A victim on queue q whose list l has 9..12 entries at a 128-byte-aligned address (every
  // list of the job is so placed); its other fields as rand_spec draws them.
  function jice_job_spec victim_spec(int unsigned q, int unsigned l);
    jice_job_spec s;
    bytes_t       pt;
    int unsigned  n;
    int unsigned  total;
    s = env.gen.rand_spec(q);
    n = $urandom_range(12, 9);
    s.aad =
        jice_job_gen::rand_bytes((l == L_AAD) ? $urandom_range(200, 24) : $urandom_range(64, 0));
    pt = jice_job_gen::rand_bytes($urandom_range(300, 16));
    if (s.dir == DIR_DEC) env.gen.make_dec(s, pt);
    else begin
      s.pld  = pt;
      s.etag = {};
    end
    s.list_align = 128;
    s.list_ofs   = 0;
    case (l)
      L_AAD: begin
        s.aad_sg_n = 0;
        jice_job_gen::split(s.aad.size(), n, 1'b1, s.aad_seg_lens);
      end
      L_SRC: begin
        s.src_sg_n = 0;
        total = s.pld.size() + ((s.dir == DIR_DEC) ? s.tag_len : 0);
        jice_job_gen::split(total, n, 1'b1, s.src_seg_lens);
      end
      default: begin
        s.dst_sg_n = 0;
        total = s.pld.size() + ((s.dir == DIR_ENC) ? s.tag_len : 0);
        jice_job_gen::split(total, n, 1'b1, s.dst_seg_lens);
      end
    endcase
    s.label = $sformatf("victim, %s", list_name(l));
    return s;
  endfunction

  // List l of job j: address and entries.
  function longint unsigned list_addr(jice_job j, int unsigned l, output int unsigned n);
    case (l)
      L_AAD: begin
        n = j.aad_segs.size();
        return j.aad_list;
      end
      L_SRC: begin
        n = j.src_segs.size();
        return j.src_list;
      end
      default: begin
        n = j.dst_segs.size();
        return j.dst_list;
      end
    endcase
  endfunction

  // A job that fails at dispatch with CTX_INVALID on queue q: it takes a slot and completes
  // with no data access.
  function jice_job_spec filler_spec(int unsigned q);
    jice_job_spec s;
    s = env.gen.rand_spec(q);
    s.ctx = invalid_ctx;
    s.label = "filler, invalid context";
    return s;
  endfunction

  // A good job on queue q that reads lists and fields.
  function jice_job_spec reuse_spec(int unsigned q);
    jice_job_spec s;
    bytes_t       pt;
    s = env.gen.rand_spec(q);
    s.aad = jice_job_gen::rand_bytes($urandom_range(100, 1));
    pt = jice_job_gen::rand_bytes($urandom_range(200, 1));
    if (s.dir == DIR_DEC) env.gen.make_dec(s, pt);
    else begin
      s.pld  = pt;
      s.etag = {};
    end
    s.aad_sg_n = $urandom_range(4, 1);
    s.src_sg_n = ($urandom_range(1, 0) == 1) ? $urandom_range(4, 1) : 0;
    s.dst_sg_n = ($urandom_range(1, 0) == 1) ? $urandom_range(4, 1) : 0;
    s.label    = "reuse of the victim's slot";
    return s;
  endfunction

  // Agent cycle of the first read of the watched buffers; 0 when none was read.
  static function longint unsigned first_read(jice_axi_err_rule w[$]);
    longint unsigned c;
    c = 0;
    foreach (w[k])
    if (w[k].hits > 0 && (c == 0 || w[k].first_hit_cycle < c)) c = w[k].first_hit_cycle;
    return c;
  endfunction

  // Waits for job j's completion to be checked; ok = 0 after max_cycles.
  task wait_done(jice_job j, longint unsigned max_cycles, output bit ok);
    longint unsigned t0;
    t0 = env.ctl.cycle;
    ok = 1'b1;
    while (!j.completed) begin
      if (env.ctl.cycle - t0 > max_cycles) begin
        ok = 1'b0;
        return;
      end
      @(posedge env.ctl.clk);
    end
  endtask

  // From the completion of victim v on: every buffer of v is watched for reads and writes.
  function void watch_after(jice_job v);
    env.watch(v, watches);
  endfunction

  // Fails on any access to the buffers of a completed victim; removes the watches.
  function void check_watches();
    foreach (watches[k]) begin
      if (watches[k].hits > 0) begin
        jice_tb_log::error(
            $sformatf(
            "%s: %0d AXI bursts after the job's completion", watches[k].describe(), watches[k].hits
            ));
      end
      env.axi.remove_rule(watches[k]);
    end
    watches = {};
  endfunction

  // The reuse job r took victim v's slot at the read DMA's job port (both must be there).
  function void check_reuse(jice_job v, jice_job r);
    int iv;
    int ir;
    iv = jice_probe::rd_job(v.desc.dst_ptr, cfg.axi_addr_w);
    ir = jice_probe::rd_job(r.desc.dst_ptr, cfg.axi_addr_w);
    if (iv < 0 || ir < 0) begin
      jice_tb_log::error($sformatf(
                         "%s or %s never taken by the read DMA", v.describe(), r.describe()));
      return;
    end
    if (jice_probe::rj_slot[iv] != jice_probe::rj_slot[ir]) begin
      jice_tb_log::error($sformatf(
                         "%s took slot %0d, not the slot %0d of %s (test precondition)",
                         r.describe(),
                         jice_probe::rj_slot[ir],
                         jice_probe::rj_slot[iv],
                         v.describe()
                         ));
      return;
    end
    n_reuse++;
  endfunction

  // Cycle at which job r was taken by the read DMA, 0 when not (yet).
  function longint unsigned rd_taken(jice_job r);
    int i;
    i = jice_probe::rd_job(r.desc.dst_ptr, cfg.axi_addr_w);
    return (i < 0) ? 0 : jice_probe::rj_cyc[i];
  endfunction

  // With the victim's list burst held (hold) past the victim's completion: waits up to
  // max_cycles for the reuse job r to reach the read DMA, then a little longer, then
  // releases the burst. waited is set when r was at the read DMA with the burst held.
  task release_after_reuse(jice_axi_err_rule hold, jice_job r, longint unsigned max_cycles,
                           output bit waited);
    longint unsigned t0;
    waited = 1'b0;
    t0 = env.ctl.cycle;
    while (rd_taken(r) == 0 && env.ctl.cycle - t0 < max_cycles) @(posedge env.ctl.clk);
    if (rd_taken(r) != 0 && hold.hits > 0) waited = 1'b1;
    repeat ($urandom_range(300, 20)) @(posedge env.ctl.clk);
    hold.holding = 1'b0;
  endtask

  // The reuse job r issued no read before the last R beat of the held burst (hold), which
  // was held while r waited at the read DMA's intake (rw: r's read watches).
  function void check_intake_wait(jice_axi_err_rule hold, jice_job r, jice_axi_err_rule rw[$],
                                  int unsigned l);
    longint unsigned c;
    c = first_read(rw);
    if (c == 0) begin
      jice_tb_log::error($sformatf("%s: no read of the reuse job seen", r.describe()));
      return;
    end
    if (hold.rd_done_cycle == 0 || c <= hold.rd_done_cycle) begin
      jice_tb_log::error($sformatf(
                         {
                           "%s: first read at agent cycle %0d, not after the last beat (cycle ",
                           "%0d) of the stopped job's held %s burst"
                         },
                         r.describe(),
                         c,
                         hold.rd_done_cycle,
                         list_name(
                             l
                         )
                         ));
      return;
    end
    n_wait++;
    n_wait_list[l]++;
  endfunction

  function void remove_rules(ref jice_axi_err_rule w[$]);
    foreach (w[k]) env.axi.remove_rule(w[k]);
    w = {};
  endfunction

endclass : jice_test_list_base
