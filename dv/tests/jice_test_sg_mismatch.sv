// jice_test_sg_mismatch: SG lists whose lengths do not add up to their field's total end the
//                        job with SG_MISMATCH, phase SG ("Memory and record formats", field
//                        totals and SG lists).
// Function: for the AAD, source and destination lists, in both directions: a list that adds
//           up to less than the field's total, one that adds up to more, and one ending in a
//           zero-length entry short of the total; each victim rung among good jobs on its
//           queue and on the others. The reference model must predict SG_MISMATCH, phase SG,
//           for every victim (else the test is wrong and fails); the scoreboard checks every
//           completion and the destination bytes against the model (output along a
//           mismatching destination list may or may not be written). The number of
//           SG_MISMATCH completions must equal the number of victims, and random jobs after
//           the victims must pass (the engine ready, the accumulator slots free).
class jice_test_sg_mismatch extends jice_test_base;

  localparam int unsigned F_AAD = 0;
  localparam int unsigned F_SRC = 1;
  localparam int unsigned F_DST = 2;
  localparam int unsigned K_SHORT = 0;
  localparam int unsigned K_LONG = 1;
  localparam int unsigned K_ZERO_END = 2;

  int unsigned n_sub;

  function new(string n, jice_env e);
    super.new(n, e);
    n_sub = 0;
  endfunction

  function jice_job sub(jice_job_spec s);
    n_sub++;
    return env.build_submit(s);
  endfunction

  // Segment lengths adding up to total + delta (kind K_LONG) or total - delta (the others),
  // delta 1..16 and never below zero; K_ZERO_END ends the list with a zero-length entry.
  function void bad_lens(int unsigned total, int unsigned kind, ref int unsigned lens[$]);
    int unsigned delta;
    int unsigned sum;
    delta = $urandom_range(16, 1);
    if (kind == K_LONG) sum = total + delta;
    else sum = (total > delta) ? total - delta : 0;
    jice_job_gen::split(sum, $urandom_range(4, 1), 1'b1, lens);
    if (kind == K_ZERO_END) lens.push_back(0);
  endfunction

  function jice_job_spec victim(int unsigned q, int unsigned fld, int unsigned kind, dir_e dir);
    jice_job_spec s;
    bytes_t       pt;
    int unsigned  total;
    s              = env.gen.rand_spec(q);
    s.aad          = jice_job_gen::rand_bytes($urandom_range(200, 1));
    pt             = jice_job_gen::rand_bytes($urandom_range(400, 1));
    s.aad_sg_n     = 0;
    s.src_sg_n     = 0;
    s.dst_sg_n     = 0;
    s.aad_seg_lens = {};
    s.src_seg_lens = {};
    s.dst_seg_lens = {};
    if (dir == DIR_DEC) env.gen.make_dec(s, pt);
    else begin
      s.dir  = DIR_ENC;
      s.pld  = pt;
      s.etag = {};
    end
    case (fld)
      F_AAD: bad_lens(s.aad.size(), kind, s.aad_seg_lens);
      F_SRC: begin
        total = s.pld.size() + ((dir == DIR_DEC) ? s.tag_len : 0);
        bad_lens(total, kind, s.src_seg_lens);
      end
      default: begin
        total = s.pld.size() + ((dir == DIR_ENC) ? s.tag_len : 0);
        bad_lens(total, kind, s.dst_seg_lens);
      end
    endcase
    s.label = $sformatf("SG mismatch field %0d kind %0d", fld, kind);
    return s;
  endfunction

  virtual task body();
    jice_job         j;
    int unsigned     q;
    int unsigned     n_vict;
    longint unsigned mism0;
    longint unsigned mism;
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8, 4, 6, 4, 6);
    n_vict = 0;
    mism0 = env.sb.n_status.exists(int'(ST_SG_MISMATCH)) ? env.sb.n_status[int'(ST_SG_MISMATCH)] :
        0;
    for (int unsigned fld = F_AAD; fld <= F_DST; fld++) begin
      for (int unsigned kind = K_SHORT; kind <= K_ZERO_END; kind++) begin
        for (int d = 0; d < 2; d++) begin
          env.phase_name = $sformatf("SG mismatch: field %0d kind %0d direction %0d", fld, kind, d);
          q = $urandom_range(cfg.num_queues - 1, 0);
          void'(sub(env.gen.rand_spec(q)));
          void'(sub(env.gen.rand_spec()));
          j = sub(victim(q, fld, kind, dir_e'(d)));
          n_vict++;
          if (j.refs[0].status != ST_SG_MISMATCH || j.refs[0].phase != PH_SG) begin
            jice_tb_log::error($sformatf(
                               "%s: the model predicts %s phase %s, not an SG mismatch",
                               j.describe(),
                               j.refs[0].status.name(),
                               j.refs[0].phase.name()
                               ));
          end
          void'(sub(env.gen.rand_spec(q)));
          void'(sub(env.gen.rand_spec()));
        end
        env.wait_all();
      end
    end
    mism = env.sb.n_status.exists(int'(ST_SG_MISMATCH)) ? env.sb.n_status[int'(ST_SG_MISMATCH)] : 0;
    if (mism - mism0 != longint'(n_vict)) begin
      jice_tb_log::error($sformatf(
                         "%0d SG_MISMATCH completions for %0d victims", mism - mism0, n_vict));
    end
    env.phase_name = "SG mismatch: random jobs after the mismatches";
    for (int unsigned k = 0; k < 30; k++) void'(sub(env.gen.rand_spec()));
    env.wait_all();
    expect_checked(n_sub);
    jice_tb_log::info($sformatf("%0d SG-mismatch victims", n_vict));
  endtask

endclass : jice_test_sg_mismatch
