// jice_test_gmac_empty: GMAC-only and empty jobs, and AAD and text lengths of every residue
//                       modulo q (GHASH_LANES) with partial last blocks.
// Function: for both directions: GMAC-only jobs (no payload) with AAD of 0..2q+1 blocks, each
//           count once whole and once with a partial last block; empty jobs (no AAD, no
//           payload) back to back on one queue and spread over the queues; jobs with AAD and
//           text of 0..q blocks each, both ending in partial blocks. Every job is checked
//           against the reference model; the test fails unless every job submitted was.
class jice_test_gmac_empty extends jice_test_base;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  function jice_job_spec spec(int unsigned q, dir_e dir, int unsigned aad_n, int unsigned pld_n,
                              string label);
    jice_job_spec s;
    s = env.gen.rand_spec(q);
    s.aad = jice_job_gen::rand_bytes(aad_n);
    s.aad_sg_n = ($urandom_range(3, 0) == 0) ? $urandom_range(3, 1) : 0;
    s.src_sg_n = 0;
    s.dst_sg_n = 0;
    if (dir == DIR_DEC) env.gen.make_dec(s, jice_job_gen::rand_bytes(pld_n));
    else begin
      s.dir = DIR_ENC;
      s.pld = jice_job_gen::rand_bytes(pld_n);
    end
    s.label = label;
    return s;
  endfunction

  virtual task body();
    int unsigned ql;
    int unsigned n;
    int unsigned q;
    int unsigned n_sub;
    ql = cfg.lanes;
    n_sub = 0;
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8);
    for (int d = 0; d < 2; d++) begin
      dir_e dir;
      dir = dir_e'(d);
      // GMAC-only: AAD of every block count 0..2q+1, whole and with a partial last block.
      for (int unsigned b = 0; b <= 2 * ql + 1; b++) begin
        for (int unsigned part = 0; part < 2; part++) begin
          n = 16 * b;
          if (part == 1) n = n + $urandom_range(15, 1);
          n_sub++;
          void'(env.build_submit(
              spec(
                  $urandom_range(
                      cfg.num_queues - 1, 0
                  ),
                  dir,
                  n,
                  0,
                  $sformatf(
                      "GMAC %0d AAD bytes", n))
          ));
        end
      end
      // Empty jobs back to back on one queue, then spread.
      q = $urandom_range(cfg.num_queues - 1, 0);
      for (int unsigned k = 0; k < 8; k++) begin
        n_sub++;
        void'(env.build_submit(spec(q, dir, 0, 0, "empty, one queue")));
      end
      for (int unsigned k = 0; k < 8; k++) begin
        n_sub++;
        void'(env.build_submit(spec(k % cfg.num_queues, dir, 0, 0, "empty, spread")));
      end
      // AAD and text of 0..q blocks each, both ending in partial blocks.
      for (int unsigned a = 0; a <= ql; a++) begin
        for (int unsigned t = 0; t <= ql; t++) begin
          int unsigned an;
          int unsigned tn;
          an = (a == 0) ? 0 : 16 * (a - 1) + $urandom_range(15, 1);
          tn = (t == 0) ? 0 : 16 * (t - 1) + $urandom_range(15, 1);
          n_sub++;
          void'(env.build_submit(
              spec(
                  $urandom_range(
                      cfg.num_queues - 1, 0
                  ),
                  dir,
                  an,
                  tn,
                  $sformatf(
                      "AAD %0d text %0d", an, tn))
          ));
          // The same block counts, whole blocks.
          n_sub++;
          void'(env.build_submit(
              spec(
                  $urandom_range(
                      cfg.num_queues - 1, 0
                  ),
                  dir,
                  16 * a,
                  16 * t,
                  $sformatf(
                      "AAD %0d text %0d", 16 * a, 16 * t))
          ));
        end
      end
    end
    env.wait_all();
    expect_checked(n_sub);
  endtask

endclass : jice_test_gmac_empty
