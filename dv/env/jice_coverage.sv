// jice_coverage: functional coverage of the top-level bench (cover points of the test plan).
// Function: one sample per checked look-aside job: key size, IV length class (96 bits, under
//           8 bytes, other) and inline or pointer, tag length, AAD and text block counts
//           modulo GHASH_LANES with partial last blocks, direction, GMAC-only and empty jobs,
//           SG use per field, queue, status, and error phase crossed with status; one sample
//           per key-load command (command x response). Coverage is read from the coverage
//           data file (verilator_coverage): Verilator's get_coverage() returns 0. Bins that a
//           configuration cannot reach (AES-192, block residues >= q, queues >= NUM_QUEUES)
//           stay empty in that configuration. One sample per checked inline frame
//           (jice_il_scoreboard, the prediction that matched): protection mode x direction x
//           key size, confidentiality offset and secure data shorter than it, frame length
//           modulo the stream beat, len(A) and len(P) modulo 16; a frame that bypasses or
//           fails a check before the crypto gives only its length residue. A second sample
//           per checked inline frame for extended packet numbers (cg_xpn): XPN transmit and
//           receive, PN[63:32] recovered as LPN[63:32] or LPN[63:32] + 1, exhaustion, the
//           receive sideband check, XPN and 32-bit PN frames interleaved, the receive
//           PN-exhausted flag RX_EXH set, refusing a frame and with replay protection off.
//           cg_xpn_order, sampled by top_il_xpn_inflight for each frame of the frame-order
//           case of XPN recovery (a frame B whose PN recovered from the LPN after an earlier
//           frame A differs from the one recovered from the LPN before it): A good or forged,
//           B's gap behind A (back to back, 1..8, 9..64 or more idle cycles), replay
//           protection on or off. One sample per SG list read ended by an error or an
//           abort and followed by a job in the same slot
//           (cg_list, top_list_err and top_list_abort): the list (AAD, source, destination),
//           how it ended (SLVERR, DECERR, abort), the beat of the list burst in error (first,
//           middle, last), and whether the next job of the slot waited at the read DMA's
//           intake for the stopped list read (after an error or after an abort). One sample
//           per checked AES-CMAC job that ran its MAC (cg_cmac, where the scoreboard matches a
//           CMAC completion of status OK or AUTH_FAIL; "AES-CMAC in the chain unit", "Cover
//           points"): key size x direction (generate, verify), TAG_LEN 4, 8, 16 and other,
//           PLDLEN class (0, 1..15, 16, 17..63, 64, a multiple of 16 above 256, other), the
//           verify result (pass, AUTH_FAIL), and a contiguous or SG source.
//           One sample per XTS job matched with status OK (cg_xts, the scoreboard):
//           direction x key size, DU_SIZE, one unit or several, a short last unit,
//           stealing with b = 1, 8 and 15, and in a last unit of 17 and of 4,095 bytes in
//           each direction.
// Usage:    the inline scoreboard samples through inst, the latest coverage object built.
class jice_coverage;

  covergroup cg_job with function sample (
      int ks,
      int ivc,
      bit iv_inline,
      int tl,
      int aad_res,
      int txt_res,
      bit aad_part,
      bit txt_part,
      bit dec,
      int kind,
      bit aad_sg,
      bit src_sg,
      bit dst_sg,
      int q,
      int st,
      int ph
  );
    cp_ks: coverpoint ks {bins aes128 = {0}; bins aes192 = {1}; bins aes256 = {2};}
    cp_iv: coverpoint ivc {
      bins iv96 = {0};
      bins under8 = {1};
      bins from8_to11 = {2};
      bins from13_to16 = {3};
      bins over16 = {4};
    }
    cp_iv_inline: coverpoint iv_inline;
    cp_tl: coverpoint tl {bins t4 = {4}; bins t8 = {8}; bins t12_16[] = {[12 : 16]};}
    cp_aad_res: coverpoint aad_res {bins r[] = {[0 : 3]};}
    cp_txt_res: coverpoint txt_res {bins r[] = {[0 : 3]};}
    cp_aad_part: coverpoint aad_part;
    cp_txt_part: coverpoint txt_part;
    cp_dir: coverpoint dec;
    cp_kind: coverpoint kind {bins aead = {0}; bins gmac = {1}; bins empty = {2};}
    cp_aad_sg: coverpoint aad_sg;
    cp_src_sg: coverpoint src_sg;
    cp_dst_sg: coverpoint dst_sg;
    cp_q: coverpoint q {bins q[] = {[0 : 7]};}
    cp_st: coverpoint st {
      bins ok = {0};
      bins auth_fail = {1};
      bins malformed = {2};
      bins ctx_invalid = {3};
      bins policy = {4};
      bins rd_slverr = {5};
      bins rd_decerr = {6};
      bins wr_slverr = {7};
      bins wr_decerr = {8};
      bins sg_mismatch = {9};
      bins aborted = {10};
    }
    cp_ph: coverpoint ph {
      bins none = {0};
      bins sg = {1};
      bins iv = {2};
      bins aad = {3};
      bins pld = {4};
      bins etag = {5};
      bins data_wr = {6};
      bins tag_wr = {7};
      bins cpl_wr = {9};
      bins dispatch = {10};
    }
    x_res: cross cp_aad_res, cp_txt_res;
    x_part: cross cp_aad_part, cp_txt_part;
    x_ks_dir: cross cp_ks, cp_dir;
    x_iv_dir: cross cp_iv, cp_dir;
    x_ph_st: cross cp_ph, cp_st;
  endgroup

  covergroup cg_key with function sample (int cmd, int rsp);
    cp_cmd: coverpoint cmd {
      bins install = {0}; bins zeroize = {1}; bins zeroize_all = {2}; bins rsvd = {3};
    }
    cp_rsp: coverpoint rsp {
      bins done = {0}; bins bad_index = {1}; bins bad_key_size = {2}; bins bad_cmd = {3};
    }
    x_cmd_rsp: cross cp_cmd, cp_rsp;
  endgroup

  // Key size (-1 without crypto), effective offset (-1 in integrity mode), residues.
  covergroup cg_il with function sample (
      int mode, int dec, int ks, int ofs, bit ofs_short, int beat_res, int a_res, int p_res
  );
    cp_mode: coverpoint mode {bins integrity = {1}; bins conf = {2}; bins conf_ofs = {3};}
    cp_dir: coverpoint dec {bins tx = {0}; bins rx = {1};}
    cp_ks: coverpoint ks {bins aes128 = {0}; bins aes192 = {1}; bins aes256 = {2};}
    cp_ofs: coverpoint ofs {bins o0 = {0}; bins o30 = {30}; bins o50 = {50};}
    cp_ofs_short: coverpoint ofs_short {bins short = {1};}
    cp_beat_res: coverpoint beat_res {bins r[] = {[0 : 15]};}
    cp_a_res: coverpoint a_res {bins r[] = {[0 : 15]};}
    cp_p_res: coverpoint p_res {bins r[] = {[0 : 15]};}
    x_mode_dir_ks: cross cp_mode, cp_dir, cp_ks;
  endgroup

  // Frames of XPN contexts: kind (transmit with a PN below 2^32 or above, receive, receive
  // setting next PN to its saturated 2^64-1), how PN[63:32] was recovered (LPN[63:32] or
  // LPN[63:32] + 1), refusals of the XPN rules (transmit after 2^64-1, receive sideband
  // PN[63:32] set), and a frame whose context kind differs from the one of the frame that
  // ran the crypto before it (direction of the frame: XPN after 32-bit PN, and the reverse).
  // -1: the frame has no such attribute.
  covergroup cg_xpn with function sample (int kind, int recov, int refused, int switched, int exh);
    cp_kind: coverpoint kind {
      bins tx_low = {0}; bins tx_high = {1}; bins rx = {2}; bins rx_saturated = {3};
    }
    cp_recov: coverpoint recov {bins lpn_hi = {0}; bins lpn_hi_plus1 = {1};}
    cp_refused: coverpoint refused {bins exhausted = {0}; bins rx_hi_set = {1};}
    cp_switch: coverpoint switched {
      bins xpn_tx_after_pn32 = {0};
      bins xpn_rx_after_pn32 = {1};
      bins pn32_tx_after_xpn = {2};
      bins pn32_rx_after_xpn = {3};
    }
    cp_exh: coverpoint exh {bins set = {0}; bins refused = {1}; bins replay_off = {2};}
  endgroup

  covergroup cg_xpn_order with function sample (int a_kind, int gap, bit replay_en);
    cp_a: coverpoint a_kind {bins a_good = {0}; bins a_forged = {1};}
    cp_gap: coverpoint gap {bins b2b = {0}; bins short = {1}; bins mid = {2}; bins long = {3};}
    cp_rep: coverpoint replay_en;
    x_a_gap: cross cp_a, cp_gap;
    x_a_rep: cross cp_a, cp_rep;
  endgroup

  // lst: 0 AAD list, 1 source list, 2 destination list; how: 0 SLVERR, 1 DECERR, 2 abort;
  // pos: beat of the list burst in error, 0 first, 1 middle, 2 last (-1 for an abort);
  // wait_how: how the list read ended when the next job of the slot waited at the intake
  // for it (-1: no wait seen).
  covergroup cg_list with function sample (int lst, int how, int pos, int wait_how);
    cp_lst: coverpoint lst {bins aad = {0}; bins src = {1}; bins dst = {2};}
    cp_how: coverpoint how {bins slverr = {0}; bins decerr = {1}; bins aborted = {2};}
    cp_pos: coverpoint pos {bins first = {0}; bins middle = {1}; bins last = {2};}
    cp_wait: coverpoint wait_how {bins after_error = {0, 1}; bins after_abort = {2};}
    x_lst_how: cross cp_lst, cp_how;
    x_lst_pos: cross cp_lst, cp_pos;
    x_lst_wait: cross cp_lst, cp_wait;
  endgroup

  // ks: key size code; dec: verify; tl: TAG_LEN; len: PLDLEN class of cmac_len_class();
  // ver: 0 verify OK, 1 verify AUTH_FAIL, -1 generate; src_sg: the source is an SG list.
  covergroup cg_cmac with function sample (int ks, bit dec, int tl, int len, int ver, bit src_sg);
    cp_ks: coverpoint ks {bins aes128 = {0}; bins aes192 = {1}; bins aes256 = {2};}
    cp_dir: coverpoint dec {bins gen = {0}; bins verify = {1};}
    cp_tl: coverpoint tl {
      bins t4 = {4}; bins t8 = {8}; bins t16 = {16}; bins other = {[5 : 7], [9 : 15]};
    }
    cp_len: coverpoint len {
      bins l0 = {0};
      bins l1_15 = {1};
      bins l16 = {2};
      bins l17_63 = {3};
      bins l64 = {4};
      bins mult16_over256 = {5};
      bins other = {6};
    }
    cp_ver: coverpoint ver {bins pass = {0}; bins auth_fail = {1};}
    cp_src_sg: coverpoint src_sg {bins contiguous = {0}; bins sg = {1};}
    x_ks_dir: cross cp_ks, cp_dir;
  endgroup

  // One sample per XTS job the scoreboard matched with status OK (specification, "AES-XTS",
  // "Cover points"): key size and direction, DU_SIZE, one unit or several, a last unit
  // shorter than the unit size, the stolen block's byte count b (PLDLEN modulo 16), and the
  // length of the last unit when it ends in a stolen block (17 and 4,095 bytes).
  covergroup cg_xts with function sample (
      int ks, bit dec, int du, bit multi, bit short_last, int b, int steal_unit
  );
    cp_ks: coverpoint ks {bins aes128 = {0}; bins aes256 = {2};}
    cp_dir: coverpoint dec {bins enc = {0}; bins dec = {1};}
    x_ks_dir: cross cp_ks, cp_dir;
    cp_du: coverpoint du {bins whole = {0}; bins du512 = {1}; bins du4k = {2};}
    cp_units: coverpoint multi {bins single = {0}; bins multi = {1};}
    cp_short: coverpoint short_last {bins short_last = {1};}
    cp_steal_b: coverpoint b {bins b1 = {1}; bins b8 = {8}; bins b15 = {15};}
    cp_steal_unit: coverpoint steal_unit {bins u17 = {17}; bins u4095 = {4095};}
    x_dir_steal_unit: cross cp_dir, cp_steal_unit;
  endgroup

  static jice_coverage inst;

  int unsigned lanes;
  longint unsigned n_jobs;
  longint unsigned n_frames;
  longint unsigned n_cmac;

  function new(int unsigned q);
    lanes        = (q == 0) ? 1 : q;
    n_jobs       = 0;
    n_frames     = 0;
    cg_job       = new();
    cg_key       = new();
    cg_il        = new();
    cg_xpn       = new();
    cg_xpn_order = new();
    cg_list      = new();
    cg_cmac      = new();
    n_cmac       = 0;
    cg_xts       = new();
    inst         = this;
  endfunction

  static function int iv_class(int unsigned n);
    if (n == 12) return 0;
    if (n < 8) return 1;
    if (n < 12) return 2;
    if (n <= 16) return 3;
    return 4;
  endfunction

  function void sample_job(desc_t d, key_size_e ks, int unsigned q, status_e st, phase_e ph);
    int unsigned aad_n;
    int unsigned pld_n;
    int unsigned aad_blk;
    int unsigned txt_blk;
    int          kind;
    aad_n   = int'(d.aad_len[23:0]);
    pld_n   = int'(d.pld_len[23:0]);
    aad_blk = (aad_n + 15) / 16;
    txt_blk = (pld_n + 15) / 16;
    kind    = (aad_n == 0 && pld_n == 0) ? 2 : (pld_n == 0) ? 1 : 0;
    cg_job.sample(int'(ks), iv_class(int'(d.ctrl.iv_len)), d.ctrl.iv_inline, int'(d.ctrl.tag_len),
                  int'(aad_blk % lanes), int'(txt_blk % lanes), (aad_n % 16) != 0,
                  (pld_n % 16) != 0, d.ctrl.dir == DIR_DEC, kind, d.ctrl.aad_sg, d.ctrl.src_sg,
                  d.ctrl.dst_sg, int'(q), int'(st), int'(ph));
    n_jobs++;
  endfunction

  // PLDLEN class of cg_cmac: 0 empty, 1 1..15, 2 16, 3 17..63, 4 64, 5 a multiple of 16
  // above 256, 6 any other length.
  static function int cmac_len_class(int unsigned n);
    if (n == 0) return 0;
    if (n < 16) return 1;
    if (n == 16) return 2;
    if (n < 64) return 3;
    if (n == 64) return 4;
    if (n > 256 && n % 16 == 0) return 5;
    return 6;
  endfunction

  // A checked CMAC job that ran its MAC (status OK or AUTH_FAIL): the descriptor's fields.
  function void sample_cmac(desc_t d, key_size_e ks, status_e st);
    int ver;
    ver = (d.ctrl.dir != DIR_DEC) ? -1 : (st == ST_AUTH_FAIL) ? 1 : 0;
    cg_cmac.sample(int'(ks), d.ctrl.dir == DIR_DEC, int'(d.ctrl.tag_len), cmac_len_class(
                   int'(d.pld_len[23:0])), ver, d.ctrl.src_sg);
    n_cmac++;
  endfunction

  // An XTS job of pld_n payload bytes in units of du (du_size_e) with key size ks.
  function void sample_xts(key_size_e ks, dir_e dir, int unsigned du, int unsigned pld_n);
    int unsigned u;
    int unsigned last;
    u    = (du == 1) ? 512 : (du == 2) ? 4096 : 0;
    last = (u == 0 || pld_n % u == 0) ? ((u == 0) ? pld_n : u) : pld_n % u;
    cg_xts.sample(int'(ks), dir == DIR_DEC, int'(du), u != 0 && pld_n > u,
                  u != 0 && (pld_n % u) != 0, int'(pld_n % 16), (pld_n % 16 != 0) ? int'(last) : 0);
  endfunction

  function void sample_list(int lst, int how, int pos, int wait_how);
    cg_list.sample(lst, how, pos, wait_how);
  endfunction

  function void sample_key(kcmd_e cmd, krsp_e rsp);
    cg_key.sample(int'(cmd), int'(rsp));
  endfunction

  // An inline frame as its matching prediction saw it; beat_bytes is the stream data width
  // in bytes. The crypto ran unless the frame bypassed or was dropped by a check before it.
  function void sample_il(jice_macsec_ref m, int unsigned beat_bytes);
    bit          crypto;
    int unsigned body;
    int          ofs;
    int          ks;
    bit          short_ofs;
    crypto = (m.sb.mode != MS_BYPASS) && !m.stat_inc[jice_macsec_ref::STAT_DROP];
    body   = m.frame.size();
    if (m.sb.dir == DIR_DEC) body = (body > 16) ? body - 16 : 0;
    ofs       = (m.sb.mode == MS_CONF) ? 0 : (m.sb.mode == MS_CONF_OFS) ? int'(m.sb.conf_ofs) : -1;
    short_ofs = (m.sb.mode == MS_CONF_OFS) && (body < int'(m.sb.aad_len) + int'(m.sb.conf_ofs));
    ks        = crypto ? int'(m.ctx.state.key_size) : -1;
    cg_il.sample(crypto ? int'(m.sb.mode) : -1, int'(m.sb.dir == DIR_DEC), ks, crypto ? ofs : -1,
                 crypto && short_ofs, int'(m.frame.size() % beat_bytes),
                 crypto ? int'(m.a.size() % 16) : -1, crypto ? int'(m.p.size() % 16) : -1);
    n_frames++;
  endfunction

  // The frame ran the crypto: neither bypassed nor dropped by a check before it.
  static function bit ran_crypto(jice_macsec_ref m);
    return (m.sb.mode != MS_BYPASS) && !m.stat_inc[jice_macsec_ref::STAT_DROP];
  endfunction

  // An inline frame as its matching prediction saw it, for the XPN points; last_kind is the
  // context kind of the frame that ran the crypto before it (-1 none, 0 32-bit PN, 1 XPN).
  function void sample_xpn(jice_macsec_ref m, int last_kind);
    bit crypto;
    bit dec;
    int kind;
    int recov;
    int refused;
    int switched;
    int exh;
    crypto   = ran_crypto(m);
    dec      = (m.sb.dir == DIR_DEC);
    kind     = -1;
    recov    = -1;
    refused  = -1;
    switched = -1;
    exh      = -1;
    if (crypto && last_kind >= 0 && last_kind != int'(m.xpn)) begin
      switched = (m.xpn ? 0 : 2) + int'(dec);
    end
    if (m.xpn && crypto && !dec) kind = (m.pn_full[PN_W-1:PN32_W] != '0) ? 1 : 0;
    if (m.xpn && crypto && dec) begin
      kind = (m.status == ST_OK && m.state.rx_next_pn == '1 && m.pn_full == '1) ? 3 : 2;
      if (m.pn_recovered) recov = (m.pn_full[PN_W-1:PN32_W] != m.lpn[PN_W-1:PN32_W]) ? 1 : 0;
      // RX_EXH: set by this frame; already set and the frame refused (replay protection on)
      // or checked by its ICV only (off).
      if (!jice_macsec_ref::rx_exh(m.ctx.state) && jice_macsec_ref::rx_exh(m.state)) exh = 0;
      if (jice_macsec_ref::rx_exh(m.ctx.state)) exh = m.ctx.state.replay_en ? 1 : 2;
    end
    if (m.xpn && m.status == ST_PN_INVALID) begin
      if (!dec && m.ctx.state.tx_pn == '1) refused = 0;
      if (dec && m.sb.pn[PN_W-1:PN32_W] != '0) refused = 1;
    end
    cg_xpn.sample(kind, recov, refused, switched, exh);
  endfunction

  // One frame B of the frame-order case (top_il_xpn_inflight): a_kind 0 when the frame A
  // ahead of it was good (B recovers from the LPN after A), 1 when A was forged (B recovers
  // from the LPN before it); gap the idle ingress cycles between A's last beat and B's
  // first.
  function void sample_xpn_order(int a_kind, int unsigned gap, bit replay_en);
    int g;
    g = (gap == 0) ? 0 : (gap <= 8) ? 1 : (gap <= 64) ? 2 : 3;
    cg_xpn_order.sample(a_kind, g, replay_en);
  endfunction

endclass : jice_coverage
