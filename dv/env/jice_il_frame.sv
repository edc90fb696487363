// jice_il_frame: one inline frame of the top-level bench, from its build to its check.
// Function: the ingress bytes and sideband word, and one or more predictions (jice_macsec_ref
//           objects after process(): egress bytes, status, egress TUSER, statistics
//           increments, PN threshold event, context state after the frame). pred[0] is the
//           prediction from the context as the bench knows it in arrival order; a test that
//           cannot know which of several states a frame meets (a key command racing the
//           frame) adds more with add_pred(), and the scoreboard accepts any one of them
//           entirely (matched gives which). An independent expectation (a vector file line)
//           may be set with has_exp, exp_out and exp_status. Times (link edge counts): the
//           first and last ingress handshakes, set by the sequence; the egress record, set
//           by the scoreboard, which also lists every prediction that matched (match_all:
//           a test that predicts a frame for each place an event may have taken finds the
//           places that explain all its frames).
// Usage:    built by jice_il_seq.build() (or jice_il_seq.frame()), submitted with
//           jice_il_seq.submit(); after the check, egress and matched are set.
class jice_il_frame;

  int unsigned     id;
  string           name;
  bytes_t          ingress;
  il_sideband_t    sb;
  jice_macsec_ref  pred       [$];
  // Independent expectation (vector file), compared as well when has_exp is set.
  bit              has_exp;
  bytes_t          exp_out;
  status_e         exp_status;
  // Idle cycles the sequence leaves on the ingress before this frame (-1: its own choice).
  int              gap;
  // Timing and result.
  longint unsigned t_in_first;
  longint unsigned t_in_last;
  bit              sent;
  bit              checked;
  int              matched;
  // Every prediction the egress matched entirely (matched is the first of them).
  int              match_all  [$];
  jice_il_egress   egress;

  function new(int unsigned i, string n, bytes_t frame, il_sideband_t side);
    id         = i;
    name       = n;
    ingress    = frame;
    sb         = side;
    has_exp    = 1'b0;
    exp_out    = {};
    exp_status = ST_OK;
    gap        = -1;
    t_in_first = 0;
    t_in_last  = 0;
    sent       = 1'b0;
    checked    = 1'b0;
    matched    = -1;
    egress     = null;
  endfunction

  // Predicts the frame from a context with the model and adds the prediction.
  function jice_macsec_ref add_pred(jice_ctx_info_t cx, jice_eng_cfg_t ecfg);
    jice_macsec_ref m;
    m = new();
    m.process(ingress, sb, cx, ecfg);
    pred.push_back(m);
    return m;
  endfunction

  // The prediction that matched the egress, else the first one.
  function jice_macsec_ref result();
    if (matched >= 0 && matched < pred.size()) return pred[matched];
    return pred[0];
  endfunction

  function bit is_tx();
    return sb.dir == DIR_ENC;
  endfunction

  // Bytes of the frame's payload at the egress: every byte before the ICV on a protected
  // transmit frame (the count of egress bytes before its last 16), else all of them.
  function int unsigned eg_payload_bytes();
    jice_macsec_ref m;
    m = result();
    if (sb.dir == DIR_ENC && sb.mode != MS_BYPASS && m.out.size() >= 16) return m.out.size() - 16;
    return m.out.size();
  endfunction

  function string describe();
    jice_macsec_ref m;
    m = pred[0];
    return $sformatf(
        "frame %0d %s: ctx %0d %s %s ofs %0d aad_len %0d pn %h, %0d bytes in, %0d out, %s",
        id,
        name,
        sb.ctx,
        (sb.dir == DIR_ENC) ? "tx" : "rx",
        sb.mode.name(),
        sb.conf_ofs,
        sb.aad_len,
        sb.pn,
        ingress.size(),
        m.out.size(),
        m.status.name()
    );
  endfunction

endclass : jice_il_frame
