// jice_stream_pkg: records and constants internal to the inline stream unit (jice_stream):
//           decoded sideband, ingress beat, split item, check result, frame record and PN
//           update, and the sideband decode function.
// Function: definitions only; the formats are those of the specification, "Inline stream
//           unit", section "Unit-internal records".
// Latency:  none (definitions only).
// Handshakes: none (definitions only).
// Byte order: a 16-byte block or beat holds its byte 0 in bits [127:120], as every internal
//           block of the engine.
package jice_stream_pkg;

  import jice_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------------------
  localparam int unsigned IL_LEN_W = 14;  // ingress frame length in bytes, 1..IL_MAX_FRAME
  localparam int unsigned IL_MAX_FRAME = 16383;
  localparam int unsigned IL_EGLEN_W = 15;  // egress length: up to IL_MAX_FRAME + 16
  localparam int unsigned IL_ALEN_W = 9;  // AAD_LEN + CONF_OFS, 0..510
  localparam int unsigned IL_ICV_BYTES = 16;
  localparam int unsigned IL_CHK_DEPTH = 2;  // check FIFO entries
  localparam int unsigned IL_LOG_DEPTH = 4;  // entries of each PN update log
  localparam int unsigned IL_STAT_W = 7;  // inline statistics counters

  // Statistics event bits, in the order of the register file's inline counters.
  localparam int unsigned IL_STAT_TX_FRAMES = 0;
  localparam int unsigned IL_STAT_RX_FRAMES = 1;
  localparam int unsigned IL_STAT_AUTH_FAIL = 2;
  localparam int unsigned IL_STAT_REPLAY = 3;
  localparam int unsigned IL_STAT_BYPASS = 4;
  localparam int unsigned IL_STAT_DROP = 5;
  localparam int unsigned IL_STAT_PN_EXHAUST = 6;

  // Largest PN of a context without extended packet numbers.
  localparam logic [PN_W-1:0] IL_PN32_MAX = {{(PN_W - PN32_W) {1'b0}}, {PN32_W{1'b1}}};

  // ---------------------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------------------
  // Decoded sideband of a frame's first beat.
  typedef struct packed {
    logic [CTX_W-1:0]     ctx;
    logic [PN_W-1:0]      pn;
    logic [7:0]           aad_len;   // H: DA, SA, SecTAG
    logic [7:0]           conf_ofs;  // O: CONF_OFS in mode 3, zero otherwise
    ms_mode_e             mode;
    dir_e                 dir;
    logic [IL_ALEN_W-1:0] alen;      // H + O
    logic                 a_all;     // integrity only or bypass: the whole body is A
    logic                 bypass;
  } il_dec_t;

  // One ingress beat in internal byte order.
  typedef struct packed {
    logic [BLK_W-1:0]     data;    // beat byte k at [127-8k -: 8], zero beyond nbytes;
                                   // 64-bit stream: bytes 0..7
    logic [NBYTES_W-1:0]  nbytes;  // 1..16
    logic                 first;   // first beat of a frame
    logic                 last;    // tlast
    il_sideband_t         sb;      // meaningful with first
    logic [IL_ALEN_W-1:0] alen;    // with first: AAD_LEN + CONF_OFS (mode 3), AAD_LEN else
  } il_beat_t;

  // Kinds of split items.
  typedef enum logic [1:0] {
    IT_A   = 2'd0,  // block of A (header, offset bytes; all of the body in integrity mode)
    IT_P   = 2'd1,  // block of P (C on receive)
    IT_ICV = 2'd2   // the received ICV (receive only; fewer than 16 bytes in a runt frame)
  } il_item_kind_e;

  // One split item, split to token generator.
  typedef struct packed {
    il_item_kind_e       kind;
    logic [SLOT_W-1:0]   slot;     // inline slot of the frame
    logic [BLK_W-1:0]    data;     // block order, zero beyond nbytes; a short ICV item
                                   // (receive frame under 16 bytes) carries zero data
    logic [NBYTES_W-1:0] nbytes;   // 1..16 (ICV item of a short frame: its length)
    logic                fin;      // the frame's last item
    logic [IL_LEN_W-1:0] a_bytes;  // len(A), with fin
    logic [IL_LEN_W-1:0] p_bytes;  // len(P), with fin
  } il_item_t;

  // Check result, check stage to token generator, one per frame in arrival order.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    dir_e              dir;
    logic              bypass;
    status_e           status;    // ST_OK or the pre-check failure
    logic [7:0]        aad_len;   // H
    logic [KEY_W-1:0]  key;       // zero unless status is ST_OK and not bypass
    key_size_e         key_size;
    logic              iv_pend;   // XPN receive: IV[63:32] waits for the recovered PN[63:32]
    logic [95:0]       iv;        // the 96-bit IV, J0 = IV || 0^31 || 1, zero unless status
                                  // is ST_OK and not bypass: SCI || PN[31:0], or for an XPN
                                  // context (SSCI || PN[63:0]) XOR salt, with PN[63:32] zero
                                  // while iv_pend
  } il_chk_t;

  // Frame record (frame table entry), indexed by inline slot. Owned by jice_stream_state.
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [CTX_W-1:0]      ctx;
    dir_e                  dir;
    logic                  bypass;
    logic [7:0]            aad_len;
    logic [PN_W-1:0]       pn;          // XPN receive: the recovered PN once pn_pend clears
    logic [PN_W-1:0]       pn_inc;      // PN + 1 (high half written a cycle after the rest;
                                        // XPN receive: of the recovered PN, saturating)
    logic                  pn_max;      // the recovered PN is 2^64-1: the push sets RX_EXH
    logic                  pn_pend;     // XPN receive: final recovered PN not yet written
    logic                  xpn_rx;      // receive frame of an XPN context
    logic                  ctx_ok;
    logic                  chk_done;
    status_e               pre_status;  // ST_OK or the pre-check failure
    logic                  exhaust;     // transmit PN at or above the threshold
    logic [PN_W-1:0]       rx_next;     // copy of the context's receive next PN
    logic                  rx_exh;      // copy of the context's RX_EXH (with rx_next)
    logic                  rx_raised;   // a raise overwrote the copy after the check
    logic [PN_W:0]         rep_sum;     // PN + replay window (a cycle after the check; XPN
                                        // receive: three cycles after it)
    logic                  replay_en;
    logic                  len_done;    // eg_len and fill are known (the last beat was taken)
    logic [IL_EGLEN_W-1:0] eg_len;      // egress bytes of the frame, ICV or zero ICV included
    logic [IL_EGLEN_W-1:0] fill;        // zero bytes after the header if the check fails
  } il_frame_t;

  // What the PN recovery of XPN receive frames sees of one frame record (jice_stream_ftab to
  // jice_stream_pnrec): the earlier frames whose verdicts can still raise next PN.
  typedef struct packed {
    logic             chk;      // recorded and checked
    logic             cand;     // checked receive frame, not bypass, passed its pre-crypto
                                // check, RX_EXH clear in its copy, verdict not yet taken
    logic [CTX_W-1:0] ctx;
    logic             pend;     // pn_pend: no final recovered PN yet
    logic [PN_W-1:0]  pn;       // recovered PN once pend is clear
    logic [PN_W-1:0]  rx_next;  // the frame's copy of next PN
  } il_pnview_t;

  // States of the receive next-PN raise (jice_stream_raise), one cycle each unless waiting.
  typedef enum logic [2:0] {
    RS_IDLE = 3'd0,  // free: takes a request
    RS_WAIT = 3'd1,  // the context's hold flop is set (install or zeroize)
    RS_ARM  = 3'd2,  // verdicts and admission held; waits for the read port and log room
    RS_READ = 3'd3,  // context read request until accepted
    RS_LOOK = 3'd4,  // RX log lookup of the context
    RS_ANS  = 3'd5,  // context answer: N, the compare with W
    RS_PUSH = 3'd6   // the raise's RX push (when W > N); done in the next cycle
  } raise_st_e;

  // PN update log entry. Owned by jice_stream_log.
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [PN_W-1:0]  value;
    logic             exh;     // RX log: the value exhausts the receive PN space (RX_EXH)
    logic             issued;  // loaded into the update port register
    logic             done;    // written; retires after the retire count
    logic [1:0]       retire;  // cycles since the write
  } il_upd_t;

  // ---------------------------------------------------------------------------------------
  // Sideband decode
  // ---------------------------------------------------------------------------------------
  function automatic il_dec_t il_decode(il_sideband_t sb);
    il_dec_t d;
    logic    unused_rsvd;  // reserved sideband bits are ignored
    unused_rsvd = ^sb.rsvd;
    d.ctx       = sb.ctx;
    d.pn        = sb.pn;
    d.aad_len   = sb.aad_len;
    d.conf_ofs  = (sb.mode == MS_CONF_OFS) ? sb.conf_ofs : 8'd0;
    d.mode      = sb.mode;
    d.dir       = sb.dir;
    d.alen      = IL_ALEN_W'(sb.aad_len) + IL_ALEN_W'(d.conf_ofs);
    d.a_all     = (sb.mode == MS_INTEGRITY) || (sb.mode == MS_BYPASS);
    d.bypass    = (sb.mode == MS_BYPASS);
    return d;
  endfunction

endpackage : jice_stream_pkg
