// jice_ctx_table: the bench's view of the key contexts.
// Function: what software and the HSM know about each context: valid, key, key size,
//           policy, usage, XPN flag, salt word (SSCI and salt) and, for an XTS context, Key2
//           (Key1 is the key), as the models take them
//           (jice_ctx_info_t), and the receive PN-exhausted flag RX_EXH of the state word as
//           the frames predicted in arrival order left it (set_rx_exh(); cleared by every
//           install and zeroize, unchanged by attribute writes, so it lives here and not
//           with the attributes). Updated by the key sequences after each DONE response and
//           by the scoreboard when a key import's completion says it installed its target
//           (imported()); a core reset or zeroize-all makes every context invalid. Also
//           keeps every key (Key2 included) and every XPN salt word ever installed, for the
//           register
//           read-back check (no register word equals a key or H word) and the remanence
//           scan.
class jice_ctx_table;

  jice_ctx_info_t         info[int unsigned];
  logic           [255:0] keys_seen          [$];
  key_size_e              sizes_seen         [$];
  ctx_salt_t              salts_seen         [$];  // salt words of the XPN installs

  static function policy_t allow_all();
    policy_t p;
    p             = '0;
    p.allow_enc   = 1'b1;
    p.allow_dec   = 1'b1;
    p.allow_la    = 1'b1;
    p.allow_il    = 1'b1;
    p.allow_queue = 8'hFF;
    return p;
  endfunction

  // Key field with the bits beyond the key size zero.
  static function logic [255:0] mask_key(logic [255:0] key, key_size_e ks);
    case (ks)
      KS_128:  return {key[255:128], 128'h0};
      KS_192:  return {key[255:64], 64'h0};
      default: return key;
    endcase
  endfunction

  static function logic [255:0] rand_key();
    logic [255:0] k;
    for (int i = 0; i < 8; i++) k[32*i+:32] = $urandom;
    return k;
  endfunction

  // A random SSCI and salt (the salt word of an XPN install).
  static function ctx_salt_t rand_salt();
    ctx_salt_t s;
    s.ssci = $urandom;
    for (int i = 0; i < SALT_W / 32; i++) s.salt[32*i+:32] = $urandom;
    return s;
  endfunction

  function jice_ctx_info_t get(int unsigned c);
    if (info.exists(c)) return info[c];
    return none();
  endfunction

  // The entry of a context never installed or zeroized: invalid, every field zero.
  static function jice_ctx_info_t none();
    jice_ctx_info_t x;
    x.valid = 1'b0;
    x.key   = '0;
    x.state = '0;
    x.salt  = '0;
    x.key2  = '0;
    return x;
  endfunction

  // An install: xpn and salt as the key-load request carried them (the salt word is zero
  // for a context without extended packet numbers); key2: Key2 of an XTS install (kept only
  // for usage XTS).
  function void installed(int unsigned c, key_size_e ks, logic [255:0] key, policy_t pol,
                          bit xpn = 1'b0, ctx_salt_t salt = '0, usage_e usage = USE_GCM,
                          logic [255:0] key2 = '0);
    jice_ctx_info_t x;
    x.valid          = 1'b1;
    x.key            = mask_key(key, ks);
    x.state          = '0;
    x.state.key_size = ks;
    x.state.policy   = pol;
    x.state.has_key  = 1'b1;
    x.state.xpn      = xpn;
    x.state.usage    = usage;
    x.salt           = xpn ? salt : '0;
    x.key2           = (usage == USE_XTS) ? mask_key(key2, ks) : '0;
    info[c]          = x;
    keys_seen.push_back(x.key);
    sizes_seen.push_back(ks);
    if (usage == USE_XTS) begin
      keys_seen.push_back(x.key2);
      sizes_seen.push_back(ks);
    end
    if (xpn) salts_seen.push_back(salt);
  endfunction

  // The target of a key import that passed, as the model's prediction of the completed
  // import gives it (jice_job_ref::target_after of the table's entry).
  function void imported(int unsigned c, jice_ctx_info_t x);
    info[c] = x;
    keys_seen.push_back(x.key);
    sizes_seen.push_back(x.state.key_size);
    if (x.state.usage == USE_XTS) begin
      keys_seen.push_back(x.key2);
      sizes_seen.push_back(x.state.key_size);
    end
    if (x.state.xpn) salts_seen.push_back(x.salt);
  endfunction

  // Valid contexts of a usage, in index order.
  function void usage_list(usage_e u, ref int unsigned l[$]);
    l = {};
    foreach (info[c]) if (info[c].valid && info[c].state.usage == u) l.push_back(c);
  endfunction

  function void zeroized(int unsigned c);
    info.delete(c);
  endfunction

  // RX_EXH of context c after a frame (jice_il_seq.set_state()); an install clears it (its
  // state word starts at zero), a zeroize with the context.
  function void set_rx_exh(int unsigned c, bit v);
    if (info.exists(c)) info[c].state = jice_macsec_ref::with_rx_exh(info[c].state, v);
  endfunction

  function bit rx_exh(int unsigned c);
    return info.exists(c) && jice_macsec_ref::rx_exh(info[c].state);
  endfunction

  function void clear();
    info.delete();
  endfunction

  function bit is_xpn(int unsigned c);
    return info.exists(c) && info[c].state.xpn;
  endfunction

  function int unsigned num_valid();
    return info.num();
  endfunction

  // Valid contexts, in index order.
  function void valid_list(ref int unsigned l[$]);
    l = {};
    foreach (info[c]) if (info[c].valid) l.push_back(c);
  endfunction

endclass : jice_ctx_table
