// jice_il_gen: builders of inline frames for the top-level bench (no state of its own).
// Function: sideband() packs the sideband word; clear_frame() makes an unprotected frame as
//           the MAC passes it for transmit: DA, SA, a SecTAG of IEEE Std 802.1AE-2018,
//           clause 9 (EtherType 88-E5, TCI/AN, SL, the PN's low 32 bits, the SCI when the
//           header is 28 bytes) or random header bytes for another AAD_LEN, then the secure
//           data (random, an EtherType first); protect() gives the frame a transmitter of the
//           context's key and SCI, or key, SSCI and salt for an XPN context, would send (the
//           reference model's transmit output, used as the ingress of a receive frame);
//           forge() flips one bit in the header, the secure data or the ICV; rand_sec_len()
//           draws a secure-data length with weight on block and beat boundaries;
//           zeroed_egress() is the egress of a frame failing a check made before encryption,
//           written from the specification's rule (a test's expectation beside the model's).
// Usage:    jice_il_seq.frame() calls these; a test may build frames itself and pass them to
//           jice_il_seq.build().
class jice_il_gen;

  localparam int unsigned FORGE_NONE = 0;
  localparam int unsigned FORGE_HDR = 1;
  localparam int unsigned FORGE_DATA = 2;
  localparam int unsigned FORGE_ICV = 3;
  localparam logic [15:0] MACSEC_ETYPE = 16'h88E5;
  localparam int unsigned SECTAG_SL_MAX = 48;  // SL is set for secure data below 48 bytes

  jice_tb_cfg cfg;

  function new(jice_tb_cfg c);
    cfg = c;
  endfunction

  static function il_sideband_t sideband(int unsigned ctx, logic [PN_W-1:0] pn,
                                         int unsigned aad_len, ms_mode_e mode, int unsigned ofs,
                                         dir_e dir);
    il_sideband_t s;
    s          = '0;
    s.ctx      = CTX_W'(ctx);
    s.pn       = pn;
    s.aad_len  = 8'(aad_len);
    s.conf_ofs = 8'(ofs);
    s.mode     = mode;
    s.dir      = dir;
    return s;
  endfunction

  static function bytes_t rand_bytes(int unsigned n);
    return jice_job_gen::rand_bytes(n);
  endfunction

  // The unprotected frame: header of aad_len bytes, then sec_len bytes of secure data.
  static function bytes_t clear_frame(int unsigned aad_len, int unsigned sec_len, logic [63:0] sci,
                                      logic [PN_W-1:0] pn, bit conf);
    bytes_t f;
    logic [7:0] tci;
    f = rand_bytes(12);  // DA, SA
    if (aad_len == 20 || aad_len == 28) begin
      // TCI: V = 0, ES = 0, SC = SCI present, SCB = 0, E = C = confidentiality; AN random.
      tci = {2'b00, (aad_len == 28), 1'b0, conf, conf, 2'($urandom)};
      f.push_back(MACSEC_ETYPE[15:8]);
      f.push_back(MACSEC_ETYPE[7:0]);
      f.push_back(tci);
      f.push_back((sec_len < SECTAG_SL_MAX) ? 8'(sec_len) : 8'h00);
      for (int k = 3; k >= 0; k--) f.push_back(pn[8*k+:8]);
      if (aad_len == 28) for (int k = 7; k >= 0; k--) f.push_back(sci[8*k+:8]);
    end else begin
      f = rand_bytes(aad_len);
    end
    while (f.size() > aad_len) void'(f.pop_back());
    for (int unsigned k = 0; k < sec_len; k++) f.push_back(8'($urandom));
    if (sec_len >= 2) begin
      f[aad_len]   = 8'h08;
      f[aad_len+1] = 8'h00;
    end
    return f;
  endfunction

  // A protected frame of the context's key and SCI (32-bit PN context) or key, SSCI and salt
  // (XPN context) for the PN of the sideband (its low 32 bits, 1 for PN 0), or for
  // true_pn when it is not zero (the full 64-bit PN an XPN transmitter used, of which a
  // receive sideband carries only the low 32 bits): the reference model's transmit output
  // with every check passing (the peer's transmit SA: usage GCM, whatever the usage of the
  // receiving context, so that frames for a KEK context are genuine).
  function bytes_t protect(bytes_t clear, il_sideband_t s, jice_ctx_info_t cx,
                           logic [PN_W-1:0] true_pn = '0);
    jice_macsec_ref m;
    jice_ctx_info_t t;
    il_sideband_t   ts;
    m                 = new();
    t                 = cx;
    t.valid           = 1'b1;
    t.state.policy    = jice_ctx_table::allow_all();
    t.state.usage     = USE_GCM;
    t.state.tx_pn     = '0;
    t.state.pn_thresh = '1;
    ts                = s;
    ts.dir            = DIR_ENC;
    ts.ctx            = '0;
    ts.pn             = (true_pn != '0) ? true_pn : {32'h0, s.pn[31:0]};
    if (ts.pn == '0) ts.pn = PN_W'(1);
    if (ts.mode == MS_BYPASS) return clear;
    m.process(clear, ts, t, eng_cfg(1, 1, 3'b111, 40));
    if (m.status != ST_OK) begin
      jice_tb_log::error($sformatf("jice_il_gen: protect() got %s (%s)", m.status.name(), m.reason
                         ));
    end
    return m.out;
  endfunction

  // One bit flipped: in DA/SA (FORGE_HDR), the secure data (FORGE_DATA) or the ICV
  // (FORGE_ICV) of a received frame. A part the frame does not have leaves it unchanged.
  static function bytes_t forge(bytes_t f, int unsigned where, int unsigned aad_len);
    bytes_t r;
    int unsigned body;
    int unsigned pos;
    r    = f;
    body = (f.size() > 16) ? f.size() - 16 : 0;
    case (where)
      FORGE_HDR: begin
        if (body == 0) return r;
        pos = $urandom_range(((body < 12) ? body : 12) - 1, 0);
      end
      FORGE_DATA: begin
        if (body <= aad_len) return r;
        pos = $urandom_range(body - 1, aad_len);
      end
      FORGE_ICV: begin
        if (f.size() == 0) return r;
        pos = $urandom_range(f.size() - 1, body);
      end
      default: return r;
    endcase
    r[pos] ^= 8'(1 << $urandom_range(7, 0));
    return r;
  endfunction

  // Secure-data length 0..max: weight on 0..2 blocks, block and beat boundaries, long frames.
  function int unsigned rand_sec_len(int unsigned max);
    int unsigned p;
    int unsigned n;
    int unsigned bb;
    bb = cfg.strm_data_w / 8;
    p  = $urandom_range(99, 0);
    if (p < 30) n = $urandom_range(40, 0);
    else if (p < 55) n = 16 * $urandom_range(8, 1) + $urandom_range(2, 0) - 1;
    else if (p < 70) n = bb * $urandom_range(12, 1) + $urandom_range(2, 0) - 1;
    else if (p < 90) n = $urandom_range(600, 41);
    else n = $urandom_range(1500, 600);
    return (n > max) ? max : n;
  endfunction

  // Egress of a frame failing a check made before encryption ("Inline stream unit", the check
  // list; the model page's "Inline frame semantics"): the first min(AAD_LEN, N) bytes
  // unchanged, every later byte up to N zero (N: the frame length on transmit, the length
  // less the 16-byte ICV on receive), then on transmit a zero ICV of 16 bytes.
  static function bytes_t zeroed_egress(bytes_t ing, il_sideband_t s);
    bytes_t      r;
    int unsigned n;
    int unsigned hdr;
    n = ing.size();
    if (s.dir == DIR_DEC) n = (ing.size() > 16) ? ing.size() - 16 : 0;
    hdr = (int'(s.aad_len) < n) ? int'(s.aad_len) : n;
    for (int unsigned k = 0; k < n; k++) r.push_back((k < hdr) ? ing[k] : 8'h00);
    if (s.dir == DIR_ENC) for (int k = 0; k < 16; k++) r.push_back(8'h00);
    return r;
  endfunction

endclass : jice_il_gen
