// jice_probe: events of jice_top's internal interfaces recorded by the bench module
//             jice_tb_probe, for tests whose claims are about timing inside the engine.
// Function: while on is set, per core cycle (tb_top's cycle count): look-aside tokens taken
//           from the formatter (kind, slot, AES input block), look-aside GHASH input tokens
//           (kind, slot), field items taken by the formatter (field, slot), IV-hash port
//           blocks taken (slot, last) and J0 results, IV-hash products issued on the GHASH
//           spare lane; while rd_on is set, the jobs taken by the read DMA from the scheduler
//           (cycle, job slot, destination pointer, status); while il_on is set, the inline unit's
//           MACsec state traffic ("Inline stream unit", ports of jice_stream_check and
//           jice_ctx): context reads accepted, the RX log lookup one cycle after each (hit
//           and context), RX next-PN pushes, PN updates taken by the context store and
//           their write pulses, the PN recovery's entries of XPN receive frames at their
//           check (cycle, frame index, context) and its record writes (cycle, frame index),
//           install operations and key-load commands accepted;
//           while imp_on is set, the chain unit's return tokens taken from the formatter
//           (cycle, AES direction, chain) and the cycles in which the key-load port's ready
//           rises (the sequencer idle again: the end of an import's install, "Key import
//           install");
//           always: responses the register crossing dropped after an APB-side reset (the
//           cover point jice_hs_cdc.dst_drop_c). Only stimulus quality and timing are
//           judged from these records; expected values come from the reference model.
//           All members are static: the bench module writes, the tests read.
class jice_probe;

  static bit                      on                                                    = 1'b0;
  static bit                      rd_on                                                 = 1'b0;
  static longint unsigned         n_cdc_drop                                            = 0;
  // Per accepted zeroize of one context: cycles from its acceptance on the key-load port to
  // the end of its ZERO operation in the context store (recorded whether or not on is set).
  static longint unsigned         zero_lat    [$];
  // Formatter output, look-aside channel
  static longint unsigned         ft_cyc      [$];
  static tok_kind_e               ft_kind     [$];
  static int unsigned             ft_slot     [$];
  static logic            [127:0] ft_blk      [$];
  // GHASH input, look-aside channel
  static longint unsigned         gh_cyc      [$];
  static gh_kind_e                gh_kind     [$];
  static int unsigned             gh_slot     [$];
  // Field items into the formatter
  static longint unsigned         fd_cyc      [$];
  static fld_e                    fd_fld      [$];
  static int unsigned             fd_slot     [$];
  // IV hash: blocks taken, results, spare-lane issues
  static longint unsigned         iv_take_cyc [$];
  static int unsigned             iv_take_slot[$];
  static longint unsigned         iv_done_cyc [$];
  static logic            [127:0] iv_done_j0  [$];
  static longint unsigned         iv_sp_cyc   [$];
  // Jobs taken by the read DMA (its job port), in dispatch order
  static longint unsigned         rj_cyc      [$];
  static int unsigned             rj_slot     [$];
  static logic            [ 63:0] rj_dst      [$];
  static status_e                 rj_st       [$];  // the job's status at its dispatch
  // Inline MACsec state (while il_on): context reads of the inline unit accepted (cycle t,
  // read index), the RX log lookup registered for each in t + 1 (hit, lookup context), RX
  // pushes (cycle, context, value), PN updates taken by the context store (cycle, index, 1
  // for the RX next PN) and their write pulses (il_upd_done_o), INSTALL operations taken by
  // the context store (cycle, index), key-load commands accepted (cycle, command, index).
  static bit                      il_on                                                 = 1'b0;
  static longint unsigned         rd_cyc      [$];
  static int unsigned             rd_ctx      [$];
  static bit                      look_hit    [$];
  static int unsigned             look_ctx    [$];
  static longint unsigned         push_cyc    [$];
  static int unsigned             push_ctx    [$];
  static logic            [ 63:0] push_val    [$];
  static longint unsigned         upd_cyc     [$];
  static int unsigned             upd_ctx     [$];
  static bit                      upd_rx      [$];
  static longint unsigned         upd_done_cyc[$];
  // PN recovery (jice_stream_pnrec): entries at the check, and the recovered PNs written
  // into the frame records (three cycles after an entry, or after a second recovery).
  static longint unsigned         pr_in_cyc   [$];
  static int unsigned             pr_in_idx   [$];
  static int unsigned             pr_in_ctx   [$];
  static longint unsigned         pr_rec_cyc  [$];
  static int unsigned             pr_rec_idx  [$];
  static longint unsigned         ins_cyc     [$];
  static int unsigned             ins_ctx     [$];
  static longint unsigned         kacc_cyc    [$];
  static int unsigned             kacc_cmd    [$];
  static int unsigned             kacc_ctx    [$];
  // Key import (while imp_on): return tokens of the chain unit accepted by the AES (cycle,
  // direction, chain), rises of the key-load port's ready (cycle), and the sequencer's
  // imp_done pulses (cycle; recorded where the bench can see the pulse).
  static bit                      imp_on                                                = 1'b0;
  static longint unsigned         ret_cyc     [$];
  static aes_dir_e                ret_dir     [$];
  static int unsigned             ret_chain   [$];
  static longint unsigned         krdy_cyc    [$];
  static longint unsigned         imp_done_cyc[$];

  static function void clear();
    ft_cyc.delete();
    ft_kind.delete();
    ft_slot.delete();
    ft_blk.delete();
    gh_cyc.delete();
    gh_kind.delete();
    gh_slot.delete();
    fd_cyc.delete();
    fd_fld.delete();
    fd_slot.delete();
    iv_take_cyc.delete();
    iv_take_slot.delete();
    iv_done_cyc.delete();
    iv_done_j0.delete();
    iv_sp_cyc.delete();
    rj_cyc.delete();
    rj_slot.delete();
    rj_dst.delete();
    rj_st.delete();
  endfunction

  // Index of the latest job taken by the read DMA with destination pointer dst (the low
  // addr_w bits compared), or -1.
  static function int rd_job(logic [63:0] dst, int unsigned addr_w);
    logic [63:0] m;
    m = (addr_w >= 64) ? '1 : ((64'h1 << addr_w) - 64'h1);
    for (int k = rj_dst.size() - 1; k >= 0; k--) if ((rj_dst[k] & m) == (dst & m)) return k;
    return -1;
  endfunction

  static function void imp_clear();
    ret_cyc.delete();
    ret_dir.delete();
    ret_chain.delete();
    krdy_cyc.delete();
    imp_done_cyc.delete();
  endfunction

  static function void il_clear();
    rd_cyc.delete();
    rd_ctx.delete();
    look_hit.delete();
    look_ctx.delete();
    push_cyc.delete();
    push_ctx.delete();
    push_val.delete();
    upd_cyc.delete();
    upd_ctx.delete();
    upd_rx.delete();
    upd_done_cyc.delete();
    pr_in_cyc.delete();
    pr_in_idx.delete();
    pr_in_ctx.delete();
    pr_rec_cyc.delete();
    pr_rec_idx.delete();
    ins_cyc.delete();
    ins_ctx.delete();
    kacc_cyc.delete();
    kacc_cmd.delete();
    kacc_ctx.delete();
  endfunction

  // Second recoveries of frames of context c followed in the next cycle by the check of a
  // frame of c ("Inline stream unit", PN recovery: the frame one cycle ahead at the compare
  // is taken from its stage registers). A record write in cycle w without an entry of the
  // same frame in w - 3 comes from a second recovery, which entered in w - 3; the next
  // frame then entered in w - 2. Returns the count of such pairs in the records.
  static function int unsigned pr_retry_then_check(int unsigned c);
    int unsigned n;
    n = 0;
    foreach (pr_rec_cyc[r]) begin
      int own;  // latest entry of the written frame before the write
      bit first;
      bit next;
      own   = -1;
      first = 1'b0;
      next  = 1'b0;
      foreach (pr_in_cyc[i]) begin
        if (pr_in_cyc[i] >= pr_rec_cyc[r]) break;
        if (pr_in_idx[i] == pr_rec_idx[r]) own = i;
        if (pr_in_cyc[i] + 3 == pr_rec_cyc[r] && pr_in_idx[i] == pr_rec_idx[r]) first = 1'b1;
      end
      if (own < 0 || first || pr_in_ctx[own] != c) continue;
      foreach (pr_in_cyc[i]) begin
        if (pr_in_cyc[i] + 2 == pr_rec_cyc[r] && pr_in_ctx[i] == c) next = 1'b1;
      end
      if (next) n++;
    end
    return n;
  endfunction

endclass : jice_probe
