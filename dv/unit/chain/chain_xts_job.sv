// chain_xts_job: one XTS job as the chain unit sees it: the open record of the J0 stage
// (xopen_t: slot, Key2, key size, i_0, number of units), the plan of the bench (an early
// release, the stealing return of the token generator's XC1 token) and what the bench saw.
// Expected values are the specification's (doc "AES-XTS: tweak chains and ciphertext
// stealing", "Tweak chains"): tweak token u carries the block of the tweak value i_0 + u
// modulo 2^128 (jice_xts_ref::value_to_blk: internal block order, the value's least
// significant byte in bits [127:120]); its returned word is T_0 of unit u, E(Key2, i_0 + u),
// from the reference model (jice_xts_ref::block_tweak), never from the design.
class chain_xts_job;

  static int unsigned next_id = 0;

  int unsigned id;
  logic [SLOT_W-1:0] slot;
  logic [255:0] key2;  // the layout of a key: byte 0 in [255:248], AES-128 in [255:128]
  key_size_e ks;
  logic [127:0] i0;  // the tweak value of unit 0 (a 128-bit number)
  int unsigned nunits;
  // Plan of the bench (the token generator).
  int rel_after_pops;  // release after this many pops (-1: after the job's last pop)
  int rel_delay;  // cycles from the condition to the release pulse
  bit cts;  // the job ends in a stolen block: one XC1 return after the last tweak pop
  logic [255:0] key1;  // the XC1 token's key (Key1)
  aes_dir_e cts_dir;
  logic [127:0] cts_block;  // the XC1 token's block (item XOR T1)
  logic [127:0] cts_data;  // its comp.data (T1)
  // What the bench saw.
  int chain;  // -1 before the open
  int buf_idx;
  longint open_cycle;
  longint rel_cycle;  // -1 before the release
  longint cond_cycle;  // the cycle the release condition held (-1: not yet)
  int unsigned issued;  // tweak tokens taken by the arbiter
  int unsigned popped;  // words popped from the buffer (tweaks and the XC1 return)
  int unsigned returned;  // returns written into the buffer (by the model)
  bit cts_issued;
  longint cts_cycle;
  bit cts_popped;
  longint last_take;  // cycle of the last tweak token take
  int unsigned last_carry;  // words the last increment carried into (0 .. 3)
  longint last_room;  // cycle the chain became eligible for its next token
  longint offer_since;  // cycle the current candidate of the chain was first offered
  bit done;  // released and freed

  function new();
    id             = next_id++;
    chain          = -1;
    buf_idx        = -1;
    open_cycle     = -1;
    rel_cycle      = -1;
    cond_cycle     = -1;
    rel_after_pops = -1;
    rel_delay      = 0;
    cts            = 1'b0;
    issued         = 0;
    popped         = 0;
    returned       = 0;
    cts_issued     = 1'b0;
    cts_cycle      = -1;
    cts_popped     = 1'b0;
    last_take      = -1;
    last_carry     = 0;
    last_room      = -1;
    offer_since    = -1;
    done           = 1'b0;
  endfunction

  // The tweak value of unit u, i_0 + u modulo 2^128.
  function logic [127:0] value(int unsigned u);
    return jice_xts_ref::unit_tweak(i0, longint'(u));
  endfunction

  // The block of tweak token u (the AES input): the value's little-endian byte array.
  function logic [127:0] tok_block(int unsigned u);
    return jice_xts_ref::value_to_blk(value(u));
  endfunction

  // T_0 of unit u, E(Key2, i_0 + u), from the reference model.
  function logic [127:0] tweak(int unsigned u);
    return jice_xts_ref::block_tweak(key2, ks, value(u), 0);
  endfunction

  // The returned block of the XC1 token: the AES output XOR comp.data (the route stage).
  function logic [127:0] cts_ret();
    if (cts_dir == AES_INV) begin
      return jice_aes_ref::decrypt_inv(jice_aes_ref::inv_key(key1, ks), ks, cts_block) ^ cts_data;
    end
    return jice_aes_ref::encrypt(key1, ks, cts_block) ^ cts_data;
  endfunction

  // The 32-bit words of the value that the increment after token u carries into (0 when
  // word 0 does not wrap): the specification's increment takes one cycle plus one per carry.
  function int unsigned carries(int unsigned u);
    logic [127:0] v;
    int unsigned n;
    v = value(u);
    n = 0;
    for (int w = 0; w < 3; w++) begin
      if (v[32*w+:32] != 32'hffff_ffff) break;
      n++;
    end
    return n;
  endfunction

  // The open record of the J0 stage.
  function jice_fmt_pkg::xopen_t xopen();
    jice_fmt_pkg::xopen_t x;
    x          = '0;
    x.slot     = slot;
    x.key      = key2;
    x.key_size = ks;
    x.tweak    = jice_xts_ref::value_to_blk(i0);
    x.nunits   = jice_fmt_pkg::XUNITS_W'(nunits);
    return x;
  endfunction

  function string describe();
    return $sformatf(
        "XTS job %0d (slot %0d, %s, i0 %h, %0d units, chain %0d, buffer %0d%s%s)",
        id,
        slot,
        ks == KS_128 ? "XTS-AES-128" : "XTS-AES-256",
        i0,
        nunits,
        chain,
        buf_idx,
        cts ? ", stealing" : "",
        rel_after_pops >= 0 ? $sformatf(
            ", released after %0d pops", rel_after_pops
        ) : ""
    );
  endfunction

endclass : chain_xts_job
