// jice_stream_ftab: frame table of the inline frames.
// Function: INLINE_FRAMES frame records (il_frame_t, flops) indexed by inline slot, recorded
//           at admission and released by the egress in the same order (tail, head and count
//           pointers); per record the writes of admission, PN + 1 (registered halves), the
//           check result, PN + window, the recovered PN of an XPN receive frame, the RX push
//           copies (next PN and RX_EXH) of the context's checked frames, and the length
//           pipeline (egress total and zero fill); the head record for the verdict and the
//           egress; the view of every record for the PN recovery (earlier frames that may
//           still raise next PN); the drain match.
// Latency:  a record is written in the cycle after its source (admission, check, sums,
//           recovery); PN + 1 one cycle after admission; egress length and zero fill three
//           cycles after len_valid_i (an add, then a selection and a compare, then a
//           subtraction, each registered).
// Handshakes: none: adm_valid_i, release_i, len_valid_i and the record writes are pulses;
//           the admission takes a frame only with slot_free_o.
`include "jice_assert.svh"

module jice_stream_ftab #(
    parameter  int unsigned NUM_CTX       = 256,
    parameter  int unsigned JOB_SLOTS     = 16,
    parameter  int unsigned INLINE_FRAMES = 8,
    localparam int unsigned FI_W          = (INLINE_FRAMES > 1) ? $clog2(INLINE_FRAMES) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // admission: a new record at the tail
    input logic adm_valid_i,
    input jice_stream_pkg::il_dec_t adm_i,
    input logic [jice_pkg::SLOT_W-1:0] adm_slot_i,
    input logic adm_ctx_ok_i,
    output logic slot_free_o,
    output logic [FI_W-1:0] tail_o,  // record index of the next admitted frame
    // check result of the check stage (jice_stream_check), cycle t + 2 of the read
    input logic s2_valid_i,
    input logic [FI_W-1:0] s2_idx_i,
    input jice_pkg::status_e chk_status_i,
    input logic exhaust_i,  // transmit PN stored at or above the threshold
    input logic [jice_pkg::PN_W-1:0] rx_copy_i,  // the frame's copy of the receive next PN
    input logic rx_copy_exh_i,  // ... and of RX_EXH
    input logic replay_en_i,
    input logic xpn_rx_i,  // XPN receive frame: its PN is recovered later
    // PN + window in registered halves, the cycle after the check
    input logic c1_valid_i,
    input logic [FI_W-1:0] c1_idx_i,
    input logic [jice_pkg::PN32_W:0] c1_sum_lo_i,
    input logic [jice_pkg::PN_W-jice_pkg::PN32_W-1:0] c1_pn_hi_i,
    // recovered PN of an XPN receive frame (jice_stream_pnrec)
    input logic rec_valid_i,
    input logic [FI_W-1:0] rec_idx_i,
    input logic [jice_pkg::PN_W-1:0] rec_pn_i,
    input logic [jice_pkg::PN_W-1:0] rec_inc_i,
    input logic [jice_pkg::PN_W:0] rec_sum_i,
    input logic rec_max_i,  // the recovered PN is 2^64-1
    // RX push (the head frame's next PN or a raise), verdict taken (jice_stream_verdict)
    input logic rx_push_i,
    input logic [jice_pkg::CTX_W-1:0] rx_push_ctx_i,
    input logic [jice_pkg::PN_W-1:0] rx_push_val_i,
    input logic rx_push_exh_i,
    input logic rx_push_raise_i,  // the push is a raise's
    input logic vd_take_i,
    // the records as the PN recovery sees them, and the head record's index
    output jice_stream_pkg::il_pnview_t [INLINE_FRAMES-1:0] view_o,
    output logic [FI_W-1:0] hd_idx_o,
    // frame length from the split, at the frame's last beat
    input logic len_valid_i,
    input logic [jice_pkg::SLOT_W-1:0] len_slot_i,
    input logic [jice_stream_pkg::IL_LEN_W-1:0] len_bytes_i,
    // egress: head frame, release
    output logic head_valid_o,
    output jice_stream_pkg::il_frame_t head_o,
    input logic release_i,
    // drain match and idle
    input logic [jice_pkg::CTX_W-1:0] drain_ctx_i,
    output logic drain_hit_o,  // a recorded frame of drain_ctx_i
    output logic empty_o  // no frame recorded
);

  import jice_pkg::*;
  import jice_stream_pkg::*;

  localparam int unsigned FC_W = $clog2(INLINE_FRAMES + 1);
  localparam logic [FC_W-1:0] FRAMES_FULL = FC_W'(INLINE_FRAMES);
  localparam logic [FI_W-1:0] FRAME_LAST = FI_W'(INLINE_FRAMES - 1);
  localparam int unsigned PH_W = PN_W - PN32_W;  // high half of a PN field

  `JICE_STATIC_ASSERT(g_ctx_chk, (NUM_CTX >= 2) && (NUM_CTX <= MAX_CTX),
                      "jice_stream_ftab: NUM_CTX must be 2..256")
  `JICE_STATIC_ASSERT(
      g_frames_chk,
      (INLINE_FRAMES >= 1) && (INLINE_FRAMES <= 8) && (JOB_SLOTS + INLINE_FRAMES <= MAX_SLOTS),
      "jice_stream_ftab: INLINE_FRAMES must be 1..8 within MAX_SLOTS")
  `JICE_STATIC_ASSERT(g_pn_chk, PN_W == 2 * PN32_W, "jice_stream_ftab: PN halves must be 32 bits")

  // ---------------------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------------------
  il_frame_t ft_q[INLINE_FRAMES];
  logic [INLINE_FRAMES-1:0] ft_vld_q;
  logic [FI_W-1:0] tl_q;
  logic [INLINE_FRAMES-1:0] copy_hit;  // this cycle's RX push overwrites the record's copy
  logic [FI_W-1:0] hd_q;
  logic [FC_W-1:0] cnt_q;
  il_frame_t hd_rec;
  logic hd_vd_q;  // the head frame's verdict is taken

  // Admission: PN + 1 in two halves
  logic a1_valid_q;
  logic [FI_W-1:0] a1_idx_q;
  logic [PN32_W:0] a1_inc_lo_q;
  logic [PH_W-1:0] a1_pn_hi_q;

  // Length pipeline
  logic ln1_valid_q;
  logic [FI_W-1:0] ln1_idx_q;
  logic [IL_EGLEN_W-1:0] ln1_len_q;
  logic [IL_EGLEN_W-1:0] ln1_m16_q;  // L - 16
  logic [IL_EGLEN_W-1:0] ln1_p16_q;  // L + 16
  logic ln1_ge16_q;
  logic [FI_W-1:0] len_idx;
  logic [INLINE_FRAMES-1:0] len_match;
  logic ln1_rx;  // receive frame, not bypass
  logic ln1_bypass;
  logic [7:0] ln1_aad_len;
  logic [IL_EGLEN_W-1:0] ln_n;
  logic [IL_EGLEN_W-1:0] ln_tot;
  logic [IL_EGLEN_W-1:0] ln_hdr;
  logic ln2_valid_q;
  logic [FI_W-1:0] ln2_idx_q;
  logic [IL_EGLEN_W-1:0] ln2_tot_q;
  logic [IL_EGLEN_W-1:0] ln2_hdr_q;

  // Drain
  logic [INLINE_FRAMES-1:0] ft_drain;

  // ---------------------------------------------------------------------------------------
  // Frame table pointers: frames are recorded at admission and released by the egress in
  // the same order; slot pointers wrap by compare
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tl_q  <= '0;
      hd_q  <= '0;
      cnt_q <= '0;
    end else begin
      if (adm_valid_i) begin
        tl_q <= (tl_q == FRAME_LAST) ? '0 : tl_q + 1'b1;
      end
      if (release_i) begin
        hd_q <= (hd_q == FRAME_LAST) ? '0 : hd_q + 1'b1;
      end
      if (adm_valid_i && !release_i) begin
        cnt_q <= cnt_q + 1'b1;
      end else if (release_i && !adm_valid_i) begin
        cnt_q <= cnt_q - 1'b1;
      end
    end
  end

  assign slot_free_o  = (cnt_q != FRAMES_FULL);
  assign head_valid_o = (cnt_q != '0);
  assign hd_rec       = ft_q[hd_q];
  assign head_o       = hd_rec;
  assign tail_o       = tl_q;
  assign hd_idx_o     = hd_q;

  // The head frame's verdict: taken once, before its release.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hd_vd_q <= 1'b0;
    end else if (release_i) begin
      hd_vd_q <= 1'b0;
    end else if (vd_take_i) begin
      hd_vd_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Admission: PN + 1, low half added here, high half at the record write
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_valid_q <= 1'b0;
    end else begin
      a1_valid_q <= adm_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adm_valid_i) begin
      a1_idx_q    <= tl_q;
      a1_inc_lo_q <= {1'b0, adm_i.pn[PN32_W-1:0]} + 1'b1;
      a1_pn_hi_q  <= adm_i.pn[PN_W-1:PN32_W];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Length pipeline: L at the frame's last beat; egress total and zero fill three cycles
  // later (an add, then a selection and a compare, then a subtraction, each registered)
  // ---------------------------------------------------------------------------------------
  // A frame of one beat gives its length in its admission cycle.
  for (genvar f = 0; f < INLINE_FRAMES; f++) begin : g_len_match
    assign len_match[f] = (ft_vld_q[f] && (ft_q[f].slot == len_slot_i)) ||
                          (adm_valid_i && (tl_q == FI_W'(f)) && (adm_slot_i == len_slot_i));
  end

  always_comb begin
    len_idx = '0;
    for (int f = 0; f < INLINE_FRAMES; f++) begin
      if (len_match[f]) begin
        len_idx = FI_W'(f);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ln1_valid_q <= 1'b0;
      ln2_valid_q <= 1'b0;
    end else begin
      ln1_valid_q <= len_valid_i;
      ln2_valid_q <= ln1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (len_valid_i) begin
      ln1_idx_q  <= len_idx;
      ln1_len_q  <= IL_EGLEN_W'(len_bytes_i);
      ln1_m16_q  <= IL_EGLEN_W'(len_bytes_i) - IL_EGLEN_W'(IL_ICV_BYTES);
      ln1_p16_q  <= IL_EGLEN_W'(len_bytes_i) + IL_EGLEN_W'(IL_ICV_BYTES);
      ln1_ge16_q <= (len_bytes_i >= IL_LEN_W'(IL_ICV_BYTES));
    end
  end

  // N: the body (L less the ICV on receive, 0 for a frame of 16 bytes or fewer); total
  // egress bytes: N, plus the ICV or the zero ICV on transmit; header kept by a failing
  // frame: min(H, N).
  assign ln1_bypass  = ft_q[ln1_idx_q].bypass;
  assign ln1_rx      = !ln1_bypass && (ft_q[ln1_idx_q].dir == DIR_DEC);
  assign ln1_aad_len = ft_q[ln1_idx_q].aad_len;

  always_comb begin
    ln_n   = ln1_len_q;
    ln_tot = ln1_len_q;
    if (ln1_rx) begin
      ln_n   = ln1_ge16_q ? ln1_m16_q : '0;
      ln_tot = ln_n;
    end else if (!ln1_bypass) begin
      ln_tot = ln1_p16_q;
    end
    ln_hdr = (IL_EGLEN_W'(ln1_aad_len) < ln_n) ? IL_EGLEN_W'(ln1_aad_len) : ln_n;
  end

  always_ff @(posedge clk_i) begin
    if (ln1_valid_q) begin
      ln2_idx_q <= ln1_idx_q;
      ln2_tot_q <= ln_tot;
      ln2_hdr_q <= ln_hdr;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Frame table entries
  // ---------------------------------------------------------------------------------------
  for (genvar f = 0; f < INLINE_FRAMES; f++) begin : g_ft
    logic      wr_adm;
    logic      wr_inc;
    logic      wr_chk;
    logic      wr_rep;
    logic      wr_len;
    logic      wr_rec;
    logic      wr_copy;
    logic      ctx_in_range;
    il_frame_t nx;

    assign wr_adm = adm_valid_i && (tl_q == FI_W'(f));
    assign wr_inc = a1_valid_q && (a1_idx_q == FI_W'(f));
    assign wr_chk = s2_valid_i && (s2_idx_i == FI_W'(f));
    assign wr_rep = c1_valid_i && (c1_idx_i == FI_W'(f));
    assign wr_len = ln2_valid_q && (ln2_idx_q == FI_W'(f));
    assign wr_rec = rec_valid_i && (rec_idx_i == FI_W'(f));
    // RX pushes (a frame's or a raise's) overwrite the copies of the context's checked
    // frames (the check itself takes this cycle's push through rx_copy).
    assign wr_copy = rx_push_i && ft_vld_q[f] && ft_q[f].chk_done && (ft_q[f].ctx == rx_push_ctx_i);
    assign copy_hit[f] = wr_copy;

    // The record as the PN recovery sees it: a frame that may still raise the receive next
    // PN of its context (its verdict not yet taken before this cycle).
    assign view_o[f].chk = ft_vld_q[f] && ft_q[f].chk_done;
    assign view_o[f].cand = ft_vld_q[f] && ft_q[f].chk_done && !ft_q[f].bypass &&
                            (ft_q[f].dir == DIR_DEC) && (ft_q[f].pre_status == ST_OK) &&
                            !ft_q[f].rx_exh && !(hd_vd_q && (hd_q == FI_W'(f)));
    assign view_o[f].ctx = ft_q[f].ctx;
    assign view_o[f].pend = ft_q[f].pn_pend;
    assign view_o[f].pn = ft_q[f].pn;
    assign view_o[f].rx_next = ft_q[f].rx_next;

    always_comb begin
      nx = ft_q[f];
      if (wr_adm) begin
        nx            = '0;
        nx.slot       = adm_slot_i;
        nx.ctx        = adm_i.ctx;
        nx.dir        = adm_i.dir;
        nx.bypass     = adm_i.bypass;
        nx.aad_len    = adm_i.aad_len;
        nx.pn         = adm_i.pn;
        nx.ctx_ok     = adm_ctx_ok_i;
        nx.pre_status = ST_OK;
      end
      if (wr_inc) begin
        nx.pn_inc = {a1_pn_hi_q + PH_W'(a1_inc_lo_q[PN32_W]), a1_inc_lo_q[PN32_W-1:0]};
      end
      if (wr_copy) begin
        nx.rx_next   = rx_push_val_i;
        nx.rx_exh    = rx_push_exh_i;
        nx.rx_raised = ft_q[f].rx_raised || rx_push_raise_i;
      end
      if (wr_chk) begin
        nx.chk_done   = 1'b1;
        nx.pre_status = chk_status_i;
        nx.exhaust    = exhaust_i;
        nx.rx_next    = rx_copy_i;
        nx.rx_exh     = rx_copy_exh_i;
        nx.replay_en  = replay_en_i;
        nx.pn_pend    = xpn_rx_i;
        nx.xpn_rx     = xpn_rx_i;
      end
      if (wr_rep) begin
        nx.rep_sum = {
          {1'b0, c1_pn_hi_i} + (PH_W + 1)'(c1_sum_lo_i[PN32_W]), c1_sum_lo_i[PN32_W-1:0]
        };
      end
      // XPN receive: the recovered PN and its sums replace those of the sideband PN.
      if (wr_rec) begin
        nx.pn      = rec_pn_i;
        nx.pn_inc  = rec_inc_i;
        nx.rep_sum = rec_sum_i;
        nx.pn_max  = rec_max_i;
        nx.pn_pend = 1'b0;
      end
      if (wr_len) begin
        nx.len_done = 1'b1;
        nx.eg_len   = ln2_tot_q;
        nx.fill     = ln2_tot_q - ln2_hdr_q;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ft_vld_q[f] <= 1'b0;
      end else if (wr_adm) begin
        ft_vld_q[f] <= 1'b1;
      end else if (release_i && (hd_q == FI_W'(f))) begin
        ft_vld_q[f] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_adm || wr_inc || wr_chk || wr_rep || wr_rec || wr_len || wr_copy) begin
        ft_q[f] <= nx;
      end
    end

    if (NUM_CTX < MAX_CTX) begin : g_rng
      assign ctx_in_range = ({1'b0, ft_q[f].ctx} < (CTX_W + 1)'(NUM_CTX));
    end else begin : g_all
      assign ctx_in_range = 1'b1;
    end
    assign ft_drain[f] = ft_vld_q[f] && !ft_q[f].bypass && ctx_in_range &&
                         (ft_q[f].ctx == drain_ctx_i);
  end

  assign drain_hit_o = |ft_drain;
  assign empty_o     = (cnt_q == '0);

  // Fields this module does not use: the decoded split fields.
  logic unused_chk;
  assign unused_chk = ^{adm_i.alen, adm_i.a_all, adm_i.conf_ofs, adm_i.mode};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(adm_known_a, adm_valid_i)
  `JICE_ASSERT_KNOWN(rel_known_a, release_i)
  // Admission: slots in order, into a free record.
  `JICE_ASSERT(adm_slot_a, adm_valid_i |-> (adm_slot_i == SLOT_W'(JOB_SLOTS + int'(tl_q))))
  `JICE_ASSERT(cnt_range_a, cnt_q <= FRAMES_FULL)
  `JICE_ASSERT(adm_free_a, adm_valid_i |-> !ft_vld_q[tl_q])
  // The check writes a recorded frame not yet checked.
  `JICE_ASSERT(chk_entry_a, s2_valid_i |-> ft_vld_q[s2_idx_i] && !ft_q[s2_idx_i].chk_done)
  // Length: for a recorded frame; the egress total is known before the end record.
  `JICE_ASSERT(len_slot_a, len_valid_i |-> $onehot(len_match))
  `JICE_ASSERT(len_once_a, len_valid_i && ft_vld_q[len_idx] |-> !ft_q[len_idx].len_done)
  // Release: only of a recorded head frame.
  `JICE_ASSERT(rel_head_a, release_i |-> head_valid_o)
  `JICE_ASSERT(rec_entry_a, rec_valid_i |-> ft_vld_q[rec_idx_i] && ft_q[rec_idx_i].pn_pend)
  `JICE_COVER(rx_copy_c, rx_push_i && (cnt_q > FC_W'(1)))
  // The head's verdict is taken once per recorded frame; a push sets RX_EXH in the copies
  // only with PN 2^64-1.
  `JICE_ASSERT(vd_once_a, vd_take_i |-> head_valid_o && !hd_vd_q)
  `JICE_ASSERT(copy_exh_a, rx_push_i && rx_push_exh_i |-> (rx_push_val_i == '1))
  // A raise's push overwriting the copy of a checked frame of its context.
  logic unused_copy;  // read by the cover point only
  assign unused_copy = ^copy_hit;
  `JICE_COVER(c_raise_copy, rx_push_i && rx_push_raise_i && (|copy_hit))

endmodule : jice_stream_ftab
