// jice_macsec_ref: MACsec framing of the inline port (IEEE 802.1AE with GCM-AES, 32-bit PN in
//                  64-bit PN fields) as the specification defines it ("Inline stream
//                  sideband", "Inline MACsec", context attributes).
// Function: process() takes an ingress frame (the bytes the MAC streams in, DA, SA and
//           SecTAG included), its sideband word, the context (validity, key, key size,
//           policy, SCI, transmit PN and threshold, receive next PN, replay window and
//           enable) and the configuration, and gives the egress frame, the egress status,
//           the context state after the frame, the PN threshold event and the inline
//           statistics increments.
//           IV = SCI || PN[31:0] (SCI bits [63:56] first, PN most significant byte first).
//           A and P: integrity only: A = the frame (transmit) or the frame less the ICV
//           (receive), P empty; confidentiality: A = the first AAD_LEN bytes; with offset:
//           the first AAD_LEN + CONF_OFS bytes; P = the rest. Transmit appends the 16-byte
//           ICV; receive strips the last 16 bytes as the ICV and compares all 16.
//           Checks and their order: bypass mode passes the frame unchanged with no check;
//           then context valid and in range (CTX_INVALID), policy and key size
//           (POLICY_DENIED), a PN of 0 or above 2^32-1 in either direction, or on transmit
//           a PN not above the last transmitted PN (64-bit compare) (PN_INVALID). A frame
//           failing these leaves with every byte after the AAD_LEN header zeroed (and a
//           zero ICV on transmit). Receive: the replay check (REPLAY, when enabled: PN +
//           window below next PN, a 65-bit sum) ranks above the ICV compare (AUTH_FAIL);
//           both are made at frame end, so the decrypted payload leaves either way. Next PN
//           becomes PN + 1 on 64 bits (no modulo) after a good frame whose PN is at or above
//           it. Transmit stores PN as the last transmitted PN; a PN at or above the threshold
//           counts as exhausted, and crossing the threshold pushes the PN event.
class jice_macsec_ref;

  localparam int unsigned ICV_BYTES = 16;
  // Largest PN of a context without extended packet numbers (every context of this release).
  localparam logic [PN_W-1:0] PN32_MAX = {{(PN_W - PN32_W) {1'b0}}, {PN32_W{1'b1}}};

  // Statistics increments, one bit per inline counter in register order.
  localparam int unsigned STAT_TX_FRAMES = 0;
  localparam int unsigned STAT_RX_FRAMES = 1;
  localparam int unsigned STAT_AUTH_FAIL = 2;
  localparam int unsigned STAT_REPLAY = 3;
  localparam int unsigned STAT_BYPASS = 4;
  localparam int unsigned STAT_DROP = 5;
  localparam int unsigned STAT_PN_EXHAUST = 6;

  // Inputs of the last process().
  bytes_t               frame;
  il_sideband_t         sb;
  jice_ctx_info_t       ctx;
  jice_eng_cfg_t        cfg;

  // Results.
  status_e              status;
  string                reason;
  bytes_t               a;  // authenticated-only bytes
  bytes_t               p;  // plaintext (transmit input, receive output)
  bytes_t               c;  // ciphertext (transmit output, receive input)
  bytes_t               icv;  // ICV computed over (A, C)
  bytes_t               icv_rx;  // ICV received (receive)
  bytes_t               out;  // egress frame
  ctx_state_t           state;  // context state after the frame
  bit                   state_changed;
  bit                   pn_event;  // transmit PN at or above the threshold (IL_PN_EXHAUST)
  // ... and the previous last transmitted PN was below it: the frame crosses the threshold,
  // the only case that pushes the PN event FIFO.
  bit                   pn_crossed;
  logic           [6:0] stat_inc;

  // IV of a 32-bit PN: SCI || PN[31:0].
  static function bytes_t iv(logic [63:0] sci, logic [PN_W-1:0] pn);
    bytes_t b;
    for (int k = 7; k >= 0; k--) b.push_back(sci[8*k+:8]);
    for (int k = 3; k >= 0; k--) b.push_back(pn[8*k+:8]);
    return b;
  endfunction

  // A PN a context without extended packet numbers may use: 1 .. 2^32-1.
  static function bit pn_valid(logic [PN_W-1:0] pn);
    return (pn != '0) && (pn <= PN32_MAX);
  endfunction

  // Replay check of IEEE 802.1AE: a PN below (next PN - window), floored at 0, fails; made
  // as PN + window < next PN on 65 bits, so neither side wraps.
  static function bit replay_ok(logic [PN_W-1:0] pn, logic [PN_W-1:0] next_pn,
                                logic [WINDOW_W-1:0] window, bit enabled);
    logic [PN_W:0] sum;
    if (!enabled) return 1'b1;
    sum = {1'b0, pn} + (PN_W + 1)'(window);
    return sum >= {1'b0, next_pn};
  endfunction

  static function bytes_t slice(bytes_t b, int unsigned from, int unsigned n);
    bytes_t r;
    for (int unsigned k = from; k < from + n && k < b.size(); k++) r.push_back(b[k]);
    return r;
  endfunction

  static function bytes_t cat(bytes_t x, bytes_t y);
    bytes_t r;
    r = x;
    foreach (y[k]) r.push_back(y[k]);
    return r;
  endfunction

  static function bytes_t zeros(int unsigned n);
    bytes_t r;
    for (int unsigned k = 0; k < n; k++) r.push_back(8'h00);
    return r;
  endfunction

  // Bytes of the frame body (receive: without the ICV) protected as A.
  function int unsigned a_len(int unsigned body);
    int unsigned n;
    case (sb.mode)
      MS_INTEGRITY: n = body;
      MS_CONF:      n = int'(sb.aad_len);
      default:      n = int'(sb.aad_len) + int'(sb.conf_ofs);
    endcase
    return (n > body) ? body : n;
  endfunction

  // Egress frame of a frame failing a check made before the crypto: the header unchanged,
  // every later byte zero, and on transmit a zero ICV.
  function void zero_out(int unsigned body_len);
    int unsigned hdr;
    hdr = (int'(sb.aad_len) > body_len) ? body_len : int'(sb.aad_len);
    out = cat(slice(frame, 0, hdr), zeros(body_len - hdr));
    if (sb.dir == DIR_ENC) out = cat(out, zeros(ICV_BYTES));
  endfunction

  function void process(bytes_t frm, il_sideband_t side, jice_ctx_info_t cx, jice_eng_cfg_t ecfg);
    int unsigned body_len;
    int unsigned alen;
    bit match;
    frame         = frm;
    sb            = side;
    ctx           = cx;
    cfg           = ecfg;
    state         = cx.state;
    state_changed = 1'b0;
    pn_event      = 1'b0;
    pn_crossed    = 1'b0;
    stat_inc      = '0;
    reason        = "";
    a             = {};
    p             = {};
    c             = {};
    icv           = {};
    icv_rx        = {};
    out           = {};
    if (sb.mode == MS_BYPASS) begin
      status                = ST_OK;
      out                   = frame;
      stat_inc[STAT_BYPASS] = 1'b1;
      return;
    end
    body_len = frame.size();
    if (sb.dir == DIR_DEC) body_len = (frame.size() > ICV_BYTES) ? frame.size() - ICV_BYTES : 0;
    alen = a_len(body_len);
    // Checks before the crypto.
    if (int'(sb.ctx) >= cfg.num_ctx || !ctx.valid) begin
      fail_early(ST_CTX_INVALID, "context not valid", body_len);
      return;
    end
    if (!ctx.state.policy.allow_il || (sb.dir == DIR_ENC && !ctx.state.policy.allow_enc) ||
        (sb.dir == DIR_DEC && !ctx.state.policy.allow_dec) || ctx.state.key_size == 2'd3 ||
        !cfg.ks_mask[ctx.state.key_size]) begin
      fail_early(ST_POLICY_DENIED, "policy or key size", body_len);
      return;
    end
    if (!pn_valid(sb.pn)) begin
      fail_early(ST_PN_INVALID, "PN 0 or above 2^32-1", body_len);
      return;
    end
    if (sb.dir == DIR_ENC && sb.pn <= ctx.state.tx_pn) begin
      fail_early(ST_PN_INVALID, "PN not above the last transmitted PN", body_len);
      return;
    end
    a = slice(frame, 0, alen);
    if (sb.dir == DIR_ENC) begin
      p = slice(frame, alen, body_len - alen);
      jice_gcm_ref::encrypt(ctx.key, ctx.state.key_size, iv(ctx.state.sci, sb.pn), a, p, ICV_BYTES,
                            c, icv);
      out                       = cat(cat(a, c), icv);
      status                    = ST_OK;
      pn_event                  = (sb.pn >= ctx.state.pn_thresh);
      pn_crossed                = pn_event && (ctx.state.tx_pn < ctx.state.pn_thresh);
      state.tx_pn               = sb.pn;
      state_changed             = 1'b1;
      stat_inc[STAT_TX_FRAMES]  = 1'b1;
      stat_inc[STAT_PN_EXHAUST] = pn_event;
      return;
    end
    c = slice(frame, alen, body_len - alen);
    icv_rx = slice(frame, body_len, ICV_BYTES);
    match = (icv_rx.size() == ICV_BYTES) && jice_gcm_ref::decrypt(
        ctx.key, ctx.state.key_size, iv(ctx.state.sci, sb.pn), a, c, icv_rx, p);
    if (icv_rx.size() != ICV_BYTES) p = c;
    icv = full_icv();
    out = cat(a, p);
    if (!replay_ok(sb.pn, ctx.state.rx_next_pn, ctx.state.replay_win, ctx.state.replay_en)) begin
      status                = ST_REPLAY;
      reason                = "PN below the replay window";
      stat_inc[STAT_REPLAY] = 1'b1;
    end else if (!match) begin
      status                   = ST_AUTH_FAIL;
      reason                   = "ICV mismatch";
      stat_inc[STAT_AUTH_FAIL] = 1'b1;
    end else begin
      status                   = ST_OK;
      stat_inc[STAT_RX_FRAMES] = 1'b1;
      if (sb.pn >= ctx.state.rx_next_pn) begin
        state.rx_next_pn = sb.pn + PN_W'(1);  // 64 bits: after 2^32-1 comes 2^32
        state_changed    = 1'b1;
      end
    end
  endfunction

  function void fail_early(status_e st, string why, int unsigned body_len);
    status              = st;
    reason              = why;
    stat_inc[STAT_DROP] = 1'b1;
    zero_out(body_len);
  endfunction

  // The ICV the engine computes over (A, C) of a received frame.
  function bytes_t full_icv();
    logic [31:0] w[$];
    logic [127:0] h;
    bytes_t r;
    jice_aes_ref::expand_key(ctx.key, ctx.state.key_size, w);
    h = jice_aes_ref::cipher(w, '0);
    jice_bytes::put_blk(r, jice_gcm_ref::full_tag(w, h, iv(ctx.state.sci, sb.pn), a, c), 16);
    return r;
  endfunction

  // Egress tuser of the last beat.
  function il_egress_t egress_user();
    il_egress_t e;
    e        = '0;
    e.ctx    = sb.ctx;
    e.status = status;
    return e;
  endfunction

endclass : jice_macsec_ref
