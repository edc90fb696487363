// jice_xts_mix: the XTS part of a random job mix (top_random, the acceptance run): XTS
//               contexts of each XTS key size beside the GCM and CMAC contexts, random XTS
//               jobs from the job generator (rand_xts_spec: every unit size, lengths 16 bytes
//               to the generator's max_pld with every residue modulo 16, tweak values that
//               carry and wrap, SG lists, both directions, every queue), each predicted OK by
//               the reference model and checked by the scoreboard, and the span of the XTS
//               jobs: key size x direction, DU_SIZE, single and multi-unit payloads, a last
//               unit shorter than the unit size, every residue modulo 16 of the payload
//               length (stealing with b = 1 .. 15), and a payload over 8 KiB.
class jice_xts_mix;

  localparam int unsigned BIG = 8192;

  jice_env     env;
  jice_tb_cfg  cfg;
  int unsigned ctxs                                                [$];
  int unsigned n;
  int unsigned n_ks_dir[int unsigned];  // key size x 2 + direction
  int unsigned n_du[int unsigned];
  int unsigned n_res[int unsigned];  // PLDLEN modulo 16
  int unsigned n_single;
  int unsigned n_multi;
  int unsigned n_short;
  int unsigned n_sg;
  int unsigned max_len;

  function new(jice_env e);
    env      = e;
    cfg      = e.cfg;
    n        = 0;
    n_single = 0;
    n_multi  = 0;
    n_short  = 0;
    n_sg     = 0;
    max_len  = 0;
  endfunction

  static function void count(ref int unsigned m[int unsigned], input int unsigned k);
    if (m.exists(k)) m[k]++;
    else m[k] = 1;
  endfunction

  // Installs up to n_ctx XTS contexts on free indices (XTS-AES-128 and -256 in turn, the
  // sizes of the configuration) and makes them the generator's XTS pool. Fails where XTS_EN
  // is 0 or no context could be installed.
  task setup(int unsigned n_ctx);
    key_size_e         sz [$];
    logic      [255:0] k1;
    logic      [255:0] k2;
    krsp_e             st;
    if (!cfg.xts_en) begin
      jice_tb_log::error({"XTS jobs asked for, but ", cfg.name, " builds no AES-XTS (XTS_EN 0)"});
      return;
    end
    if (cfg.ks_ok(KS_128)) sz.push_back(KS_128);
    if (cfg.ks_ok(KS_256)) sz.push_back(KS_256);
    for (int c = int'(cfg.num_ctx) - 1; c >= 0 && ctxs.size() < n_ctx; c--) begin
      if (env.ctxs.get(c).valid) continue;
      k1 = jice_ctx_table::mask_key(jice_ctx_table::rand_key(), sz[ctxs.size()%sz.size()]);
      do
      k2 = jice_ctx_table::mask_key(jice_ctx_table::rand_key(), sz[ctxs.size()%sz.size()]);
      while (jice_xts_ref::keys_equal(
          k1, k2, sz[ctxs.size()%sz.size()]
      ));
      env.install_xts(c, sz[ctxs.size()%sz.size()], k1, k2, st);
      if (st != KRSP_DONE) begin
        jice_tb_log::error($sformatf("XTS install of context %0d: %s", c, st.name()));
        continue;
      end
      ctxs.push_back(c);
    end
    if (ctxs.size() == 0) jice_tb_log::error("no XTS context installed for the job mix");
    env.gen.xts_pool = ctxs;
  endtask

  // The next random XTS job, built (not submitted); the model must predict OK.
  function jice_job next();
    jice_job     j;
    int unsigned len;
    int unsigned u;
    j = env.gen.build(env.gen.rand_xts_spec());
    if (j.refs[0].status != ST_OK) begin
      jice_tb_log::error($sformatf(
                         "%s: the reference model predicts %s (%s)",
                         j.describe(),
                         j.refs[0].status.name(),
                         j.refs[0].reason
                         ));
    end
    len = j.spec.pld.size();
    u   = jice_xts_ref::unit_bytes(2'(j.spec.du_size));
    n++;
    count(n_ks_dir, 2 * int'(j.cands[0].state.key_size) + int'(j.spec.dir));
    count(n_du, int'(j.spec.du_size));
    count(n_res, len % 16);
    if (u == 0 || len <= u) n_single++;
    else n_multi++;
    if (u != 0 && (len % u) != 0) n_short++;
    if (j.desc.ctrl.src_sg || j.desc.ctrl.dst_sg) n_sg++;
    if (len > max_len) max_len = len;
    return j;
  endfunction

  // With at least min_span XTS jobs, fails unless they spanned every XTS key size in both
  // directions, every DU_SIZE, single and multi-unit payloads, a short last unit, every
  // residue modulo 16, an SG list and a payload over 8 KiB.
  function void check_span(int unsigned min_span);
    string miss;
    miss = "";
    for (int k = 0; k < 3; k += 2) begin
      if (cfg.ks_ok(
              key_size_e'(k)
          ) && !(n_ks_dir.exists(
              2 * k
          ) && n_ks_dir.exists(
              2 * k + 1
          ))) begin
        miss = {miss, $sformatf(" key size %0d x direction", k)};
      end
    end
    for (int unsigned d = 0; d < 3; d++)
    if (!n_du.exists(d)) miss = {miss, $sformatf(" DU_SIZE %0d", d)};
    for (int unsigned r = 0; r < 16; r++) begin
      if (!n_res.exists(r)) miss = {miss, $sformatf(" PLDLEN mod 16 = %0d", r)};
    end
    if (n_single == 0) miss = {miss, " single unit"};
    if (n_multi == 0) miss = {miss, " several units"};
    if (n_short == 0) miss = {miss, " short last unit"};
    if (n_sg == 0) miss = {miss, " SG list"};
    if (max_len <= BIG) miss = {miss, " payload over 8 KiB"};
    jice_tb_log::info($sformatf(
                      {
                        "XTS span: %0d jobs, %0d key size x direction pairs, %0d unit sizes, ",
                        "%0d residues mod 16, %0d single-unit, %0d multi-unit, %0d short last ",
                        "units, %0d with SG lists, largest %0d bytes"
                      },
                      n,
                      n_ks_dir.size(),
                      n_du.size(),
                      n_res.size(),
                      n_single,
                      n_multi,
                      n_short,
                      n_sg,
                      max_len
                      ));
    if (n >= min_span && miss != "") jice_tb_log::error({"the XTS jobs did not span:", miss});
  endfunction

endclass : jice_xts_mix
