// jice_job_gen: job generator of the top-level bench.
// Function: build() lays a job spec out in memory through the sparse memory model: the IV
//           buffer (pointer IVs), AAD, source (payload, then the expected tag on decryption)
//           and destination (filled with random old bytes), each as one buffer or as an SG
//           list of segments at random byte alignments, with zero-length segments and, when
//           asked, junk in SG entry address bits above AXI_ADDR_W; then the descriptor; then
//           one jice_job_ref prediction per candidate context, from the memory as it is
//           before the job. rand_spec() draws a random job: queue, valid context, direction,
//           IV length 1..64 inline or by pointer, AAD and payload lengths up to the knobs
//           (around block boundaries, partial blocks, GMAC-only and empty), every tag length,
//           SG use; a decryption is made by encrypting a random plaintext with the model
//           first (correct tag), or with a corrupted tag or ciphertext when asked. A key
//           import spec (import_spec()) carries a blob that the model wraps (KW-AE or KWP-AE
//           of NIST SP 800-38F) from the plaintext the attributes lay out (key, salt with
//           XPN) under the KEK context's key as the table knows it, or a blob given by the
//           test (vectors, corrupted blobs); build() places the blob as one buffer at the
//           spec's alignment and writes the import descriptor. An AES-XTS spec (xts_spec(),
//           rand_xts_spec(), behind cfg.xts_en): source and destination of the payload's
//           length (one buffer or SG lists), the tweak value in the inline IV field, IV_LEN
//           16, DU_SIZE, TAG_LEN 0; random lengths of 16 bytes to the knob's maximum that
//           keep every data unit at least 16 bytes, weighted to unit boundaries, stealing
//           and tweak values whose increments carry.
//           An AES-CMAC spec (cmac_spec())
//           carries a random message and, on verify, the expected MAC that the model computes
//           under the context's key as the table knows it (or a corrupted one, or the MAC and
//           message of a vector); build() lays the message (and the expected MAC after it) out
//           as the source, one buffer or an SG list as for a GCM payload, the MAC destination
//           (generate: TAG_LEN bytes at any alignment, random old bytes; verify: none, DSTPTR
//           zero) and writes the CMAC descriptor. rand_spec() draws a CMAC job in cmac_pct
//           percent of the jobs (0 by default) when CMAC contexts are valid, and an XTS job
//           (rand_xts_spec()) in xts_pct percent (0 by default) when XTS contexts are valid;
//           with either asked for it takes the GCM jobs on GCM contexts only.
class jice_job_gen;

  jice_tb_cfg cfg;
  jice_mem_model mem;
  jice_addr_alloc alloc;
  jice_ctx_table ctxs;
  int unsigned next_id;

  // Knobs of rand_spec()
  int unsigned max_aad;
  int unsigned max_pld;
  int unsigned big_pct;  // percent of jobs with AAD or payload up to big_len
  int unsigned big_len;
  int unsigned sg_pct;  // percent per field of SG lists
  int unsigned ptr_iv_pct;  // percent of pointer IVs (always for IVs over 16 bytes)
  int unsigned dec_pct;
  int unsigned irq_pct;
  int unsigned empty_pct;  // percent of empty jobs (no AAD, no payload)
  int unsigned gmac_pct;  // percent of GMAC-only jobs (no payload)
  int unsigned iv96_pct;  // percent of 96-bit IVs
  int unsigned junk_pct;  // percent of SG jobs with junk entry address bits
  int unsigned cmac_pct;  // percent of CMAC jobs (needs valid CMAC contexts)
  int unsigned xts_pct;  // percent of XTS jobs (needs valid XTS contexts and XTS_EN)
  int unsigned cmac_max;  // largest CMAC message of rand_spec()
  int unsigned queues[$];  // queues to use (all when empty)
  int unsigned ctx_pool[$];  // contexts to use (every valid one when empty)
  int unsigned xts_pool[$];  // XTS contexts of rand_xts_spec() (every valid one when empty)
  // A second candidate context per context index while a key command on it is in progress,
  // with the tag of that command.
  jice_ctx_info_t extra_cand[int unsigned];
  int extra_tag[int unsigned];
  // Tag of the key command that set each context's current key (-1: none tagged).
  int ctx_tag[int unsigned];

  static int unsigned TAG_LENS[7] = '{4, 8, 12, 13, 14, 15, 16};

  function new(jice_tb_cfg c, jice_mem_model m, jice_addr_alloc a, jice_ctx_table t);
    cfg        = c;
    mem        = m;
    alloc      = a;
    ctxs       = t;
    next_id    = 1;
    max_aad    = c.max_len;
    max_pld    = c.max_len;
    big_pct    = 0;
    big_len    = 9216;
    sg_pct     = 25;
    ptr_iv_pct = 30;
    dec_pct    = 50;
    irq_pct    = 50;
    empty_pct  = 3;
    gmac_pct   = 8;
    iv96_pct   = 50;
    junk_pct   = 10;
    cmac_pct   = 0;
    xts_pct    = 0;
    cmac_max   = 1024;
  endfunction

  static function bytes_t rand_bytes(int unsigned n);
    bytes_t b;
    for (int unsigned k = 0; k < n; k++) b.push_back(8'($urandom));
    return b;
  endfunction

  static function int unsigned rand_tag_len();
    return TAG_LENS[$urandom_range(6, 0)];
  endfunction

  // A length 0..max with weight on small values and on block boundaries.
  static function int unsigned rand_len(int unsigned max);
    int unsigned n;
    int unsigned p;
    if (max == 0) return 0;
    p = $urandom_range(99, 0);
    if (p < 25) n = $urandom_range((max < 48) ? max : 48, 0);
    else if (p < 45) begin
      n = 16 * $urandom_range(((max < 256) ? max : 256) / 16, 0);
      n = n + $urandom_range(2, 0) - 1;
      if (n > 1_000_000) n = 0;
    end else if (p < 75) n = $urandom_range((max < 256) ? max : 256, 0);
    else n = $urandom_range(max, 0);
    if (n > max) n = max;
    return n;
  endfunction

  // Splits total into n segment lengths (n >= 1); zero-length segments when zero_ok.
  static function void split(int unsigned total, int unsigned n, bit zero_ok,
                             ref int unsigned lens[$]);
    int unsigned cuts [$];
    int unsigned prev;
    lens = {};
    if (n <= 1) begin
      lens.push_back(total);
      return;
    end
    for (int unsigned k = 0; k < n - 1; k++) cuts.push_back($urandom_range(total, 0));
    cuts.sort();
    prev = 0;
    foreach (cuts[k]) begin
      lens.push_back(cuts[k] - prev);
      prev = cuts[k];
    end
    lens.push_back(total - prev);
    if (!zero_ok) begin
      // Move a byte into every empty segment from the largest one where possible.
      foreach (lens[k]) begin
        if (lens[k] == 0) begin
          int unsigned big;
          big = 0;
          foreach (lens[j]) if (lens[j] > lens[big]) big = j;
          if (lens[big] > 1) begin
            lens[big]--;
            lens[k] = 1;
          end
        end
      end
    end
  endfunction

  // Lays one field out: data bytes (the destination: n old bytes) as one buffer or an SG
  // list; returns the descriptor pointer and fills segs. fill_old: random bytes (data
  // ignored). Adds every allocation to the job.
  function longint unsigned layout(jice_job j, bytes_t data, int unsigned n, bit is_sg,
                                   int unsigned lens_in[$], int unsigned nseg, bit fill_old,
                                   ref sg_t segs[$], output longint unsigned list_addr);
    int unsigned     lens[$];
    longint unsigned a;
    longint unsigned lst;
    int unsigned     off;
    sg_t             e;
    segs      = {};
    list_addr = 0;
    if (!is_sg) begin
      a = alloc.get_buf((n == 0) ? 1 : n, j.spec.align, j.spec.align_exact);
      if (n > 0) begin
        if (fill_old) mem.write_bytes(a, rand_bytes(n));
        else mem.write_bytes(a, data);
        j.add_alloc(a, n);
      end
      e.addr = a;
      e.len  = n;
      e.rsvd = '0;
      segs.push_back(e);
      return a;
    end
    if (lens_in.size() > 0) lens = lens_in;
    else split(n, (nseg == 0) ? 1 : nseg, j.spec.zero_segs, lens);
    lst = alloc.get(
        16 * lens.size(),
        (j.spec.list_align < 16) ? 16 : j.spec.list_align,
        j.spec.list_ofs & ~32'hF
    );
    j.add_alloc(lst, 16 * lens.size());
    off = 0;
    foreach (lens[k]) begin
      a = alloc.get_buf((lens[k] == 0) ? 1 : lens[k], j.spec.align, j.spec.align_exact);
      if (lens[k] > 0) begin
        bytes_t part;
        for (int unsigned i = 0; i < lens[k] && off + i < data.size(); i++) begin
          part.push_back(data[off+i]);
        end
        if (fill_old) part = rand_bytes(lens[k]);
        mem.write_bytes(a, part);
        j.add_alloc(a, lens[k]);
      end
      e.addr = a;
      e.len  = lens[k];
      e.rsvd = '0;
      segs.push_back(e);
      if (j.spec.junk_high && cfg.axi_addr_w < 64) begin
        e.addr = a | ({32'($urandom), 32'($urandom)} << cfg.axi_addr_w);
      end
      mem.write_sg(lst + 64'(16 * k), e);
      off += lens[k];
    end
    list_addr = lst;
    // List pointer bits [3:0] are ignored by the engine.
    return lst | longint'($urandom_range(15, 0));
  endfunction

  // The import descriptor of a spec: the blob in one buffer, the descriptor.
  function void build_import(jice_job j, jice_job_spec s);
    longint unsigned a;
    a = alloc.get_buf((s.blob.size() == 0) ? 1 : s.blob.size(), s.align, s.align_exact);
    if (s.blob.size() > 0) begin
      mem.write_bytes(a, s.blob);
      j.add_alloc(a, s.blob.size());
    end
    j.src_segs = {};
    j.src_segs.push_back('{rsvd: '0, len: s.blob.size(), addr: a});
    j.desc = jice_import_ref::desc(s.alg, s.ctx, s.imp_attr, a, s.blob.size(),
                                   {32'(j.id), 32'($urandom)}, s.irq);
  endfunction

  // The plaintext of an import with attributes a: the key bytes, then with XPN the 12 salt
  // bytes, then with usage XTS the Key2 bytes (the layout of "Key import descriptor",
  // written here from the fields).
  static function bytes_t import_plain(imp_attr_t a, logic [255:0] key, logic [95:0] salt,
                                       logic [255:0] key2 = '0);
    bytes_t p;
    bytes_t p2;
    p = jice_bytes::key_bytes(key, jice_import_ref::key_bytes(a.key_size));
    if (a.xpn) for (int k = 11; k >= 0; k--) p.push_back(salt[8*k+:8]);
    if (a.usage == 2'(USE_XTS)) begin
      p2 = jice_bytes::key_bytes(key2, jice_import_ref::key_bytes(a.key_size));
      foreach (p2[k]) p.push_back(p2[k]);
    end
    return p;
  endfunction

  // A key import of key (and salt with XPN) into the target of a, wrapped under the KEK
  // context kek with the mode of alg, on queue qid.
  function jice_job_spec import_spec(int unsigned qid, int unsigned kek, alg_e alg, imp_attr_t a,
                                     logic [255:0] key, logic [95:0] salt = '0,
                                     logic [255:0] key2 = '0);
    jice_job_spec   s;
    jice_ctx_info_t k;
    bytes_t         p;
    bit             ok;
    s          = new();
    s.qid      = qid;
    s.ctx      = kek;
    s.alg      = alg;
    s.imp_attr = a;
    s.dir      = DIR_DEC;
    s.tag_len  = 0;
    s.exp_key  = jice_ctx_table::mask_key(key, key_size_e'(a.key_size));
    s.exp_salt = a.xpn ? salt : '0;
    s.has_exp  = 1'b1;
    k          = ctxs.get(kek);
    p          = import_plain(a, s.exp_key, s.exp_salt, key2);
    if (alg == ALG_KW_IMPORT) ok = jice_keywrap_ref::kw_ae(k.key, k.state.key_size, p, s.blob);
    else ok = jice_keywrap_ref::kwp_ae(k.key, k.state.key_size, p, s.blob);
    if (!ok)
      jice_tb_log::error($sformatf(
                         "test construction: no %s wrap of %0d bytes", alg.name(), p.size()));
    s.label = "import";
    return s;
  endfunction

  // A key import of a given blob (a vector, a corrupted blob).
  function jice_job_spec import_blob(int unsigned qid, int unsigned kek, alg_e alg, imp_attr_t a,
                                     bytes_t blob);
    jice_job_spec s;
    s          = new();
    s.qid      = qid;
    s.ctx      = kek;
    s.alg      = alg;
    s.imp_attr = a;
    s.dir      = DIR_DEC;
    s.tag_len  = 0;
    s.blob     = blob;
    s.label    = "import";
    return s;
  endfunction

  // The XTS descriptor of a spec: source (the payload) and destination (old bytes) of the
  // payload's length, each one buffer or an SG list.
  function void build_xts(jice_job j, jice_job_spec s);
    bytes_t          none;
    bit              src_sg;
    bit              dst_sg;
    longint unsigned p;
    j.desc = '0;
    src_sg = (s.src_sg_n > 0) || (s.src_seg_lens.size() > 0);
    p = layout(j, s.pld, s.pld.size(), src_sg, s.src_seg_lens, s.src_sg_n, 1'b0, j.src_segs,
               j.src_list);
    j.desc.src_ptr = p;
    dst_sg = (s.dst_sg_n > 0) || (s.dst_seg_lens.size() > 0);
    p = layout(j, none, s.pld.size(), dst_sg, s.dst_seg_lens, s.dst_sg_n, 1'b1, j.dst_segs,
               j.dst_list);
    j.desc.dst_ptr = p;
    j.desc.ctrl.ctx = 8'(s.ctx);
    j.desc.ctrl.alg = 3'(ALG_XTS);
    j.desc.ctrl.dir = s.dir;
    j.desc.ctrl.iv_inline = 1'b1;
    j.desc.ctrl.iv_len = 7'd16;
    j.desc.ctrl.tag_len = '0;
    j.desc.ctrl.du_size = 2'(s.du_size);
    j.desc.ctrl.irq = s.irq;
    j.desc.ctrl.src_sg = src_sg;
    j.desc.ctrl.dst_sg = dst_sg;
    j.desc.sgcnt.src_cnt = src_sg ? 10'(j.src_segs.size()) : 10'd0;
    j.desc.sgcnt.dst_cnt = dst_sg ? 10'(j.dst_segs.size()) : 10'd0;
    j.desc.pld_len = 32'(s.pld.size());
    j.desc.iv_field = s.tweak;
    j.desc.cookie = {32'(j.id), 32'($urandom)};
  endfunction

  // An XTS job on context c: direction, payload, tweak value of unit 0, data-unit size.
  function jice_job_spec xts_spec(int unsigned qid, int unsigned c, dir_e dir, bytes_t pld,
                                  logic [127:0] tweak, du_size_e du);
    jice_job_spec s;
    s         = new();
    s.qid     = qid;
    s.ctx     = c;
    s.alg     = ALG_XTS;
    s.dir     = dir;
    s.pld     = pld;
    s.tweak   = tweak;
    s.du_size = du;
    s.tag_len = 0;
    s.label   = "xts";
    return s;
  endfunction

  // A random tweak value: random, or one whose next increments carry (low byte, low word,
  // three words, 2^128 - 1 and just below).
  static function logic [127:0] rand_tweak();
    logic [127:0] t;
    for (int i = 0; i < 4; i++) t[32*i+:32] = $urandom;
    case ($urandom_range(
        9, 0
    ))
      0: t[7:0] = 8'hff;
      1: t[31:0] = 32'hffff_fffe;
      2: t[95:0] = '1;
      3: t = '1;
      4: t = '1 - 128'($urandom_range(3, 1));
      default: ;
    endcase
    return t;
  endfunction

  // A random XTS payload length for data units du, from 16 to max (at least 16): every
  // unit at least 16 bytes; weight on whole units, stealing (every residue modulo 16) and
  // a last unit just above 16 bytes.
  static function int unsigned rand_xts_len(du_size_e du, int unsigned max);
    int unsigned u;
    int unsigned n;
    int unsigned p;
    if (max < 16) max = 16;
    u = (du == DU_512) ? 512 : (du == DU_4K) ? 4096 : 0;
    p = $urandom_range(99, 0);
    if (p < 25) n = $urandom_range((max < 64) ? max : 64, 16);
    else if (p < 45 && u != 0 && max >= u) n = u * $urandom_range(max / u, 1);
    else if (p < 60 && u != 0 && max >= u + 16) begin
      n = u * $urandom_range((max - 16) / u, 1) + 16 + $urandom_range(15, 0);
    end else n = $urandom_range(max, 16);
    if (n > max) n = max;
    if (u != 0 && (n % u) != 0 && (n % u) < 16) n = n - (n % u) + 16 + (n % 16);
    if (n > max) n = u * (max / u);
    if (n < 16) n = 16;
    return n;
  endfunction

  // A random XTS job on queue qid (a random queue when qid < 0) on a context of xts_pool (or
  // a valid XTS context of the table), with lengths up to max_pld.
  function jice_job_spec rand_xts_spec(int qid = -1);
    jice_job_spec s;
    int unsigned  vl [$];
    int unsigned  q;
    du_size_e     du;
    if (!cfg.xts_en) begin
      jice_tb_log::error("an XTS job asked of a configuration without XTS_EN");
    end
    if (qid >= 0) q = qid;
    else if (queues.size() > 0) q = pick(queues);
    else q = $urandom_range(cfg.num_queues - 1, 0);
    if (xts_pool.size() > 0) vl = xts_pool;
    else ctxs.usage_list(USE_XTS, vl);
    if (vl.size() == 0) jice_tb_log::error("an XTS job asked with no XTS context installed");
    du = du_size_e'($urandom_range(2, 0));
    s = xts_spec(
        q,
        (vl.size() > 0) ? pick(
            vl
        ) : 0,
        ($urandom_range(
            99, 0
        ) < dec_pct) ? DIR_DEC : DIR_ENC,
        rand_bytes(
            rand_xts_len(du, max_pld)
        ),
        rand_tweak(),
        du
    );
    if ($urandom_range(99, 0) < sg_pct) s.src_sg_n = $urandom_range(6, 1);
    if ($urandom_range(99, 0) < sg_pct) s.dst_sg_n = $urandom_range(6, 1);
    if ((s.src_sg_n + s.dst_sg_n) > 0 && $urandom_range(99, 0) < junk_pct) s.junk_high = 1'b1;
    s.irq   = ($urandom_range(99, 0) < irq_pct);
    s.label = "random xts";
    return s;
  endfunction

  // The CMAC job of a spec: the source (message, then the expected MAC on verify) as one
  // buffer or an SG list, the MAC destination on generate, the descriptor.
  function void build_cmac(jice_job j, jice_job_spec s);
    bytes_t          src;
    bit              src_sg;
    longint unsigned p;
    longint unsigned dst;
    sg_t             e;
    src = s.pld;
    if (s.dir == DIR_DEC) foreach (s.etag[k]) src.push_back(s.etag[k]);
    src_sg = (s.src_sg_n > 0) || (s.src_seg_lens.size() > 0);
    p = layout(j, src, src.size(), src_sg, s.src_seg_lens, s.src_sg_n, 1'b0, j.src_segs,
               j.src_list);
    j.dst_segs = {};
    dst = 0;
    if (s.dir == DIR_ENC) begin
      if (s.mac_page_ofs != 0) dst = alloc.get(s.tag_len, 4096, s.mac_page_ofs);
      else dst = alloc.get_buf(s.tag_len, s.align, s.align_exact);
      mem.write_bytes(dst, rand_bytes(s.tag_len));
      j.add_alloc(dst, s.tag_len);
      e.addr = dst;
      e.len  = s.tag_len;
      e.rsvd = '0;
      j.dst_segs.push_back(e);
    end
    j.desc = jice_cmac_ref::desc(
        s.ctx,
        s.dir,
        s.tag_len,
        p,
        s.pld.size(),
        dst,
        src_sg ? j.src_segs.size() : 0,
        {
          32'(j.id), 32'($urandom)
        },
        s.irq
    );
  endfunction

  // A CMAC job on context c: generate (DIR_ENC) or verify (DIR_DEC) of a random message of n
  // bytes with a MAC of tag_len bytes. corrupt (verify): 0 the model's MAC, 1 a MAC bit
  // flipped, 2 a message bit flipped after the MAC was computed (falls back to 1 for the
  // empty message).
  function jice_job_spec cmac_spec(int unsigned qid, int unsigned c, dir_e dir, int unsigned n,
                                   int unsigned tag_len, int unsigned corrupt = 0);
    jice_job_spec   s;
    jice_ctx_info_t x;
    int unsigned    k;
    s         = new();
    s.alg     = ALG_CMAC;
    s.qid     = qid;
    s.ctx     = c;
    s.dir     = dir;
    s.tag_len = tag_len;
    s.iv      = {};
    s.pld     = rand_bytes(n);
    s.label   = "cmac";
    if (dir == DIR_DEC) begin
      x      = ctxs.get(c);
      s.etag = jice_cmac_ref::mac(x.key, x.state.key_size, s.pld, tag_len);
      if (corrupt == 2 && n == 0) corrupt = 1;
      if (corrupt == 1) begin
        k = $urandom_range(tag_len - 1, 0);
        s.etag[k] ^= 8'(1 << $urandom_range(7, 0));
      end
      if (corrupt == 2) begin
        k = $urandom_range(n - 1, 0);
        s.pld[k] ^= 8'(1 << $urandom_range(7, 0));
      end
    end
    return s;
  endfunction

  // A random CMAC job on a random CMAC context: either direction (a tenth of the verifies
  // with a wrong MAC), any MAC length 4..16, message length 0..cmac_max around block
  // boundaries, source SG lists in sg_pct percent.
  function jice_job_spec rand_cmac_spec(int qid, int unsigned cl[$]);
    jice_job_spec s;
    dir_e         d;
    int unsigned  q;
    if (qid >= 0) q = qid;
    else if (queues.size() > 0) q = pick(queues);
    else q = $urandom_range(cfg.num_queues - 1, 0);
    d = ($urandom_range(99, 0) < dec_pct) ? DIR_DEC : DIR_ENC;
    s = cmac_spec(
        q,
        pick(
            cl
        ),
        d,
        rand_len(
            cmac_max
        ),
        $urandom_range(
            16, 4
        ),
        (d == DIR_DEC && $urandom_range(
            9, 0
        ) == 0) ? $urandom_range(
            2, 1) : 0
    );
    if ($urandom_range(99, 0) < sg_pct) s.src_sg_n = $urandom_range(6, 1);
    s.irq   = ($urandom_range(99, 0) < irq_pct);
    s.label = "random cmac";
    return s;
  endfunction

  // Builds the job of a spec: memory layout, descriptor, predictions.
  function jice_job build(jice_job_spec s);
    jice_job         j;
    bytes_t          src;
    bytes_t          none;
    int unsigned     dst_total;
    int unsigned     src_total;
    bit              aad_sg;
    bit              src_sg;
    bit              dst_sg;
    longint unsigned p;
    j = new(next_id++, s);
    // Import, XTS and CMAC jobs have their own layout and descriptor; the candidates and the
    // prediction are those of every job.
    if (s.is_import() || s.is_xts() || s.is_cmac()) begin
      if (s.is_import()) build_import(j, s);
      else if (s.is_xts()) build_xts(j, s);
      else build_cmac(j, s);
      add_cands(j, s);
      predict(j);
      return j;
    end
    // IV
    j.desc = '0;
    if (s.iv_inline && s.iv.size() <= 16) begin
      foreach (s.iv[k]) j.desc.iv_field[8*k+:8] = s.iv[k];
      j.desc.ctrl.iv_inline = 1'b1;
    end else begin
      j.iv_addr = alloc.get_buf(s.iv.size(), s.align, s.align_exact);
      mem.write_bytes(j.iv_addr, s.iv);
      j.add_alloc(j.iv_addr, s.iv.size());
      j.desc.iv_field[63:0] = j.iv_addr;
      j.desc.ctrl.iv_inline = 1'b0;
    end
    // AAD
    aad_sg = (s.aad_sg_n > 0) || (s.aad_seg_lens.size() > 0);
    p = layout(j, s.aad, s.aad.size(), aad_sg, s.aad_seg_lens, s.aad_sg_n, 1'b0, j.aad_segs,
               j.aad_list);
    j.desc.aad_ptr = p;
    // Source: payload, then the expected tag on decryption.
    src = s.pld;
    if (s.dir == DIR_DEC) foreach (s.etag[k]) src.push_back(s.etag[k]);
    src_total = src.size();
    src_sg = (s.src_sg_n > 0) || (s.src_seg_lens.size() > 0);
    p = layout(j, src, src_total, src_sg, s.src_seg_lens, s.src_sg_n, 1'b0, j.src_segs, j.src_list);
    j.desc.src_ptr = p;
    // Destination: payload, then the tag on encryption; random old contents.
    dst_total = s.pld.size() + ((s.dir == DIR_ENC) ? s.tag_len : 0);
    dst_sg = (s.dst_sg_n > 0) || (s.dst_seg_lens.size() > 0);
    p = layout(j, none, dst_total, dst_sg, s.dst_seg_lens, s.dst_sg_n, 1'b1, j.dst_segs,
               j.dst_list);
    j.desc.dst_ptr = p;
    // Descriptor
    j.desc.ctrl.ctx = 8'(s.ctx);
    j.desc.ctrl.iv_len = 7'(s.iv.size());
    j.desc.ctrl.tag_len = 5'(s.tag_len);
    j.desc.ctrl.irq = s.irq;
    j.desc.ctrl.aad_sg = aad_sg;
    j.desc.ctrl.src_sg = src_sg;
    j.desc.ctrl.dst_sg = dst_sg;
    j.desc.ctrl.dir = s.dir;
    j.desc.sgcnt.aad_cnt = aad_sg ? 10'(j.aad_segs.size()) : 10'd0;
    j.desc.sgcnt.src_cnt = src_sg ? 10'(j.src_segs.size()) : 10'd0;
    j.desc.sgcnt.dst_cnt = dst_sg ? 10'(j.dst_segs.size()) : 10'd0;
    j.desc.aad_len = 32'(s.aad.size());
    j.desc.pld_len = 32'(s.pld.size());
    j.desc.cookie = {32'(j.id), 32'($urandom)};
    if (s.aad.size() == 0 && !aad_sg) j.desc.aad_ptr = 0;
    add_cands(j, s);
    predict(j);
    return j;
  endfunction

  // The job's candidate contexts: the table's, and the second one of a key command racing.
  function void add_cands(jice_job j, jice_job_spec s);
    j.cands    = {};
    j.cand_tag = {};
    j.cands.push_back(ctxs.get(s.ctx));
    j.cand_tag.push_back(ctx_tag.exists(s.ctx) ? ctx_tag[s.ctx] : -1);
    if (extra_cand.exists(s.ctx)) begin
      j.cands.push_back(extra_cand[s.ctx]);
      j.cand_tag.push_back(extra_tag[s.ctx]);
    end
  endfunction

  // One prediction per candidate context, from the memory as it is now.
  function void predict(jice_job j);
    j.refs = {};
    foreach (j.cands[k]) begin
      jice_job_ref r;
      r = new();
      r.predict(j.desc, j.spec.qid, j.cands[k], cfg.eng(), mem, j.inj);
      if (j.abort_ok) r.allow_abort();
      j.refs.push_back(r);
    end
  endfunction

  // Adds a candidate context to a job already predicted (a key command racing with it).
  function void add_cand(jice_job j, jice_ctx_info_t c, int tag);
    jice_job_ref r;
    r = new();
    r.predict(j.desc, j.spec.qid, c, cfg.eng(), mem, j.inj);
    if (j.abort_ok) r.allow_abort();
    j.cands.push_back(c);
    j.cand_tag.push_back(tag);
    j.refs.push_back(r);
  endfunction

  // Sets spec.pld and spec.etag for a decryption of pt under the spec's context: the model
  // encrypts first. corrupt: 0 none, 1 flip a tag bit, 2 flip a ciphertext bit (falls back to
  // the tag when the payload is empty), 3 flip an AAD bit after the tag was computed.
  function void make_dec(jice_job_spec s, bytes_t pt, int unsigned corrupt = 0);
    jice_ctx_info_t c;
    bytes_t         ct;
    bytes_t         tag;
    int unsigned    k;
    c = ctxs.get(s.ctx);
    jice_gcm_ref::encrypt(c.key, c.state.key_size, s.iv, s.aad, pt, s.tag_len, ct, tag);
    s.dir = DIR_DEC;
    if (corrupt == 2 && ct.size() == 0) corrupt = 1;
    if (corrupt == 3 && s.aad.size() == 0) corrupt = 1;
    case (corrupt)
      1: begin
        k = $urandom_range(tag.size() - 1, 0);
        tag[k] ^= 8'(1 << $urandom_range(7, 0));
      end
      2: begin
        k = $urandom_range(ct.size() - 1, 0);
        ct[k] ^= 8'(1 << $urandom_range(7, 0));
      end
      3: begin
        k = $urandom_range(s.aad.size() - 1, 0);
        s.aad[k] ^= 8'(1 << $urandom_range(7, 0));
      end
      default: ;
    endcase
    s.pld  = ct;
    s.etag = tag;
  endfunction

  function int unsigned pick(int unsigned l[$]);
    return l[$urandom_range(l.size()-1, 0)];
  endfunction

  // A random job spec on queue qid (or a random queue when qid < 0).
  function jice_job_spec rand_spec(int qid = -1);
    jice_job_spec s;
    int unsigned  vl    [$];
    int unsigned  n;
    int unsigned  aad_n;
    int unsigned  pld_n;
    int unsigned  p;
    bytes_t       pt;
    s = new();
    if (qid >= 0) s.qid = qid;
    else if (queues.size() > 0) s.qid = pick(queues);
    else s.qid = $urandom_range(cfg.num_queues - 1, 0);
    // CMAC jobs, when asked for and a CMAC context is valid; the GCM jobs then (and with
    // XTS jobs asked for) on GCM contexts only.
    // XTS jobs likewise, on the XTS pool or the valid XTS contexts.
    if (xts_pct > 0) begin
      int unsigned xl[$];
      if (xts_pool.size() > 0) xl = xts_pool;
      else ctxs.usage_list(USE_XTS, xl);
      if (xl.size() > 0 && $urandom_range(99, 0) < xts_pct) return rand_xts_spec(qid);
    end
    if ((cmac_pct > 0 || xts_pct > 0) && ctx_pool.size() == 0) begin
      int unsigned cl[$];
      ctxs.usage_list(USE_CMAC, cl);
      if (cl.size() > 0 && $urandom_range(99, 0) < cmac_pct) return rand_cmac_spec(qid, cl);
      ctxs.usage_list(USE_GCM, vl);
    end else if (ctx_pool.size() > 0) vl = ctx_pool;
    else ctxs.valid_list(vl);
    s.ctx = (vl.size() > 0) ? pick(vl) : 0;
    s.tag_len = rand_tag_len();
    // IV
    p = $urandom_range(99, 0);
    if (p < iv96_pct) n = 12;
    else if (p < iv96_pct + 10) n = $urandom_range(7, 1);
    else if (p < iv96_pct + 25) n = $urandom_range(16, 8);
    else n = $urandom_range(64, 1);
    s.iv        = rand_bytes(n);
    s.iv_inline = (n <= 16) && ($urandom_range(99, 0) >= ptr_iv_pct);
    // Lengths
    p           = $urandom_range(99, 0);
    if (p < empty_pct) begin
      aad_n = 0;
      pld_n = 0;
    end else if (p < empty_pct + gmac_pct) begin
      aad_n = rand_len(max_aad);
      pld_n = 0;
    end else if ($urandom_range(99, 0) < big_pct) begin
      aad_n = rand_len(big_len);
      pld_n = $urandom_range(big_len, 0);
    end else begin
      aad_n = rand_len(max_aad);
      pld_n = rand_len(max_pld);
    end
    s.aad = rand_bytes(aad_n);
    pt    = rand_bytes(pld_n);
    // SG use
    if ($urandom_range(99, 0) < sg_pct) s.aad_sg_n = $urandom_range(6, 1);
    if ($urandom_range(99, 0) < sg_pct) s.src_sg_n = $urandom_range(6, 1);
    if ($urandom_range(99, 0) < sg_pct) s.dst_sg_n = $urandom_range(6, 1);
    if ((s.aad_sg_n + s.src_sg_n + s.dst_sg_n) > 0 && $urandom_range(99, 0) < junk_pct) begin
      s.junk_high = 1'b1;
    end
    s.irq = ($urandom_range(99, 0) < irq_pct);
    // Direction
    if ($urandom_range(99, 0) < dec_pct) make_dec(s, pt, 0);
    else begin
      s.dir = DIR_ENC;
      s.pld = pt;
    end
    s.label = "random";
    return s;
  endfunction

  // A short random job on queue qid (a random queue when qid < 0): rand_spec() on context
  // ctx (when ctx >= 0) with its AAD drawn again (0..max_aad bytes) and a plaintext of
  // 0..max_pld bytes in the direction that rand_spec() drew (a decryption made by
  // make_dec()); enc_len > 0: an encryption of enc_len bytes instead.
  function jice_job_spec short_spec(int qid, int unsigned max_aad, int unsigned max_pld,
                                    string label, int unsigned enc_len = 0, int ctx = -1);
    jice_job_spec s;
    bytes_t       pt;
    s = rand_spec(qid);
    if (ctx >= 0) s.ctx = ctx;
    s.aad = rand_bytes($urandom_range(max_aad, 0));
    pt = rand_bytes((enc_len > 0) ? enc_len : $urandom_range(max_pld, 0));
    if (enc_len > 0 || s.dir == DIR_ENC) begin
      s.dir  = DIR_ENC;
      s.pld  = pt;
      s.etag = {};
    end else begin
      make_dec(s, pt);
    end
    s.label = label;
    return s;
  endfunction

endclass : jice_job_gen
