// gh_job: one job of the GHASH token stream, as the route stage delivers it.
// Holds the job's channel, slot, hash key H with the powers H^1 .. H^LANES the formatter
// writes into the job-slot RAM, the AAD and text byte strings, an optional IV to hash on the
// IV-hash port, and an optional NULL that ends the job early. build() forms the masked GHASH
// tokens (AAD blocks, TEXT blocks, LEN; pad bytes zero) and the expected result from the
// reference model: GHASH_H(A, C) (jice_ghash_ref::ghash), or for a NULL-ended job the NULL's
// status and phase with the aborted flag.
class gh_job;

  static int unsigned next_id = 0;

  int unsigned id;
  chan_e chan;
  logic [SLOT_W-1:0] slot;
  logic [127:0] h;
  logic [HPOW_W-1:0] hpow;
  bytes_t aad;
  bytes_t txt;
  bytes_t iv;  // empty: no IV hash
  int null_at;  // -1: ends with LEN; else GHASH tokens before NULL
  status_e null_status;
  phase_e null_phase;
  gh_in_t toks[$];
  logic [127:0] exp_sum;
  logic [127:0] exp_j0;
  bit exp_aborted;
  int unsigned n_blocks;  // GHASH blocks of the complete job (AAD, TEXT, LEN)

  // Progress, kept by the stream generator and the agents (cycle numbers).
  bit hp_written;
  longint hp_cycle;
  bit j0_done;
  longint j0_cycle;
  longint first_cycle;
  longint last_tok_cycle;
  longint end_cycle;
  bit consecutive;  // every token one cycle after the previous one
  int exp_lat;  // exact latency expected, or -1 (bounds only)

  function new(chan_e chan);
    this.id          = next_id++;
    this.chan        = chan;
    this.null_at     = -1;
    this.null_status = ST_OK;
    this.null_phase  = PH_NONE;
    this.exp_lat     = -1;
    this.consecutive = 1'b1;
    this.hp_written  = 1'b0;
    this.j0_done     = 1'b0;
  endfunction

  static function bytes_t rand_bytes(int unsigned n);
    bytes_t b;
    for (int unsigned k = 0; k < n; k++) b.push_back(8'($urandom()));
    return b;
  endfunction

  static function logic [127:0] rand_blk();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // A random hash key: mostly random, sometimes 0 or the multiplicative identity.
  function void rand_key();
    int unsigned r;
    r = $urandom_range(99);
    if (r == 0) h = '0;
    else if (r == 1) h = {1'b1, 127'h0};
    else h = rand_blk();
  endfunction

  function bit has_iv();
    return iv.size() != 0;
  endfunction

  function bit ends_null();
    return null_at >= 0;
  endfunction

  // The job needs its H powers in the RAM (every job but a NULL as its first token).
  function bit needs_h();
    return !(ends_null() && null_at == 0);
  endfunction

  // Tokens, H powers and expected results; call after slot, key and strings are set.
  function void build(int unsigned lanes);
    logic        [127:0] blks  [$];
    gh_in_t              t;
    int unsigned         n_aad;
    // H^1 .. H^lanes; the unused part of the RAM word is filled with noise, which the unit
    // must ignore (only LANES*128 bits are used).
    for (int unsigned k = 0; k < MAX_LANES; k++) begin
      hpow[128*k+:128] = (k < lanes) ? jice_ghash_ref::hpow(h, k + 1) : rand_blk();
    end
    blks = {};
    jice_bytes::to_blks(aad, blks);
    n_aad = blks.size();
    jice_bytes::to_blks(txt, blks);
    blks.push_back(jice_ghash_ref::len_blk(aad.size(), txt.size()));
    n_blocks = blks.size();
    toks = {};
    foreach (blks[k]) begin
      t.kind  = (k == n_blocks - 1) ? GH_LEN : (k < n_aad) ? GH_AAD : GH_TEXT;
      t.chan  = chan;
      t.slot  = slot;
      t.first = (k == 0);
      t.data  = blks[k];
      toks.push_back(t);
    end
    exp_sum     = jice_ghash_ref::ghash(h, aad, txt);
    exp_aborted = 1'b0;
    if (ends_null()) begin
      while (toks.size() > null_at) void'(toks.pop_back());
      t.kind  = GH_NULL;
      t.chan  = chan;
      t.slot  = slot;
      t.first = (null_at == 0);
      t.data  = {116'h0, 4'(null_phase), 8'(null_status)};
      toks.push_back(t);
      exp_sum     = {116'h0, 4'(null_phase), 8'(null_status)};
      exp_aborted = 1'b1;
    end
    if (has_iv()) exp_j0 = jice_ghash_ref::j0(h, iv);
  endfunction

  // Tokens in the group closed by the job's LEN (1 .. lanes), when the job ends with LEN.
  function int unsigned tail_blocks(int unsigned lanes);
    return ((n_blocks - 1) % lanes) + 1;
  endfunction

  function string describe();
    return $sformatf(
        "job %0d (%s slot %0d, AAD %0d B, text %0d B, %0d tokens%s%s)",
        id,
        chan == CH_LA ? "LA" : "IL",
        slot,
        aad.size(),
        txt.size(),
        toks.size(),
        ends_null() ? $sformatf(
            ", NULL after %0d", null_at
        ) : "",
        has_iv() ? $sformatf(
            ", IV %0d B", iv.size()
        ) : ""
    );
  endfunction

endclass : gh_job
