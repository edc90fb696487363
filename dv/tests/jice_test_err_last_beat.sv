// jice_test_err_last_beat: a read error on the last beat of one job while the next job's
//                          GHASH accumulator fills.
// Function: rounds of three jobs rung together on one queue, with jobs on the other queues
//           around them: the victim, whose last read beat answers SLVERR or DECERR, then a
//           job with several GHASH groups of AAD and payload (it enters the other ping-pong
//           slot of the look-aside channel as the victim ends), then a short job. The last
//           beat is that of the payload (encryption and decryption), of the AAD of a GMAC job,
//           or of the expected tag of a decryption (the tag in a source segment of its own,
//           so that its beat holds no payload byte); the victim's lengths take every residue
//           modulo q in blocks, with partial last blocks. The victim must end with the read
//           status and phase the reference model gives, the injected error must reach the
//           bus, and every other job must match the model, which shows the engine ready and
//           the accumulator slots free. A final burst of random jobs closes the test.
class jice_test_err_last_beat extends jice_test_base;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  // Victim of a variant: 0 payload (encryption), 1 payload (decryption), 2 GMAC AAD,
  // 3 expected tag. blocks: data blocks of the field that ends the job.
  function jice_job_spec victim(int unsigned q, int unsigned variant, int unsigned blocks,
                                ref int unsigned last_off, ref phase_e ph);
    jice_job_spec s;
    bytes_t       data;
    int unsigned  n;
    s = env.gen.rand_spec(q);
    n = 16 * blocks - $urandom_range(15, 0);
    if (n == 0) n = 1;
    data = jice_job_gen::rand_bytes(n);
    s.src_sg_n = 0;
    s.src_seg_lens = {};
    s.aad = jice_job_gen::rand_bytes($urandom_range(40, 0));
    case (variant)
      0: begin
        s.dir  = DIR_ENC;
        s.pld  = data;
        s.etag = {};
        ph     = PH_PLD;
      end
      1: begin
        env.gen.make_dec(s, data);
        ph = PH_PLD;
      end
      2: begin  // GMAC generation: the AAD is the job's last read
        s.dir  = DIR_ENC;
        s.aad  = data;
        s.pld  = {};
        s.etag = {};
        ph     = PH_AAD;
      end
      default: begin
        env.gen.make_dec(s, data);
        s.src_seg_lens.push_back(s.pld.size());
        s.src_seg_lens.push_back(s.tag_len);
        ph = PH_ETAG;
      end
    endcase
    last_off = (ph == PH_AAD) ? s.aad.size() - 1 : s.pld.size() - 1;
    s.label  = $sformatf("last-beat victim %s, %0d blocks", ph.name(), blocks);
    return s;
  endfunction

  // The job behind the victim: several GHASH groups of AAD and payload.
  function jice_job_spec follower(int unsigned q);
    jice_job_spec s;
    bytes_t       pt;
    s = env.gen.rand_spec(q);
    s.aad = jice_job_gen::rand_bytes(16 * cfg.lanes * $urandom_range(3, 1) + $urandom_range(15, 0));
    pt = jice_job_gen::rand_bytes(16 * cfg.lanes * $urandom_range(4, 1) + $urandom_range(15, 0));
    if (s.dir == DIR_DEC) env.gen.make_dec(s, pt);
    else s.pld = pt;
    s.label = "behind a last-beat error";
    return s;
  endfunction

  task round(int unsigned variant, logic [1:0] resp, int unsigned blocks);
    jice_job      a;
    jice_job_spec s;
    int unsigned  q;
    int unsigned  off;
    phase_e       ph;
    q = $urandom_range(cfg.num_queues - 1, 0);
    // Jobs on the other queues first, so that the look-aside channel is busy around the victim.
    for (int unsigned k = 0; k < 3; k++) void'(env.build_submit(env.gen.rand_spec()));
    s = victim(q, variant, blocks, off, ph);
    a = env.gen.build(s);
    if (ph == PH_ETAG) begin
      if (!env.inject(a, PH_ETAG, resp)) begin
        jice_tb_log::error($sformatf("%s: no expected-tag read to fail", a.describe()));
      end
    end else if (!env.inject(a, ph, resp, int'(off))) begin
      jice_tb_log::error($sformatf("%s: no %s read to fail", a.describe(), ph.name()));
    end
    if (a.refs[0].status != ((resp == AXI_SLVERR) ? ST_RD_SLVERR : ST_RD_DECERR) ||
        a.refs[0].phase != ph) begin
      jice_tb_log::error($sformatf(
                         "%s: the model predicts %s phase %s",
                         a.describe(),
                         a.refs[0].status.name(),
                         a.refs[0].phase.name()
                         ));
    end
    env.submit(a);
    void'(env.build_submit(follower(q)));
    s = env.gen.rand_spec(q);
    s.aad = jice_job_gen::rand_bytes($urandom_range(20, 0));
    if (s.dir == DIR_DEC) env.gen.make_dec(s, jice_job_gen::rand_bytes($urandom_range(40, 0)));
    else s.pld = jice_job_gen::rand_bytes($urandom_range(40, 0));
    void'(env.build_submit(s));
    for (int unsigned k = 0; k < 3; k++) void'(env.build_submit(env.gen.rand_spec()));
    env.wait_all();
    if (a.rule != null && a.rule.hits == 0) begin
      jice_tb_log::error($sformatf("%s: the injected error never reached the bus", a.describe()));
    end
  endtask

  virtual task body();
    logic [1:0] resps[2];
    int unsigned n;
    resps = '{AXI_SLVERR, AXI_DECERR};
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8, 4, 6, 4, 6);
    n = 0;
    for (int unsigned variant = 0; variant < 4; variant++) begin
      // Residues 1..q of the last GHASH group, and one job of more groups.
      for (int unsigned b = 1; b <= cfg.lanes + 1; b++) begin
        env.phase_name = $sformatf("last-beat error: variant %0d, %0d blocks", variant, b);
        round(variant, resps[n%2], (b <= cfg.lanes) ? b : 3 * cfg.lanes + 1);
        n++;
      end
    end
    env.phase_name = "last-beat error: random jobs after the errors";
    for (int unsigned k = 0; k < 30; k++) void'(env.build_submit(env.gen.rand_spec()));
    env.wait_all();
    jice_tb_log::info($sformatf("%0d last-beat error rounds", n));
  endtask

endclass : jice_test_err_last_beat
