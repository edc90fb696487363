Reference model
===============

The transaction-level reference model is the SystemVerilog package ``jice_model_pkg`` in
``dv/model/`` (file list ``dv/model/model.f``, paths relative to the repository root; it
needs ``rtl/pkg/jice_pkg.sv`` listed before it, as ``rtl/jice.f`` does). It is
written from the standards and from this specification, not from the RTL, and shares only
``jice_pkg`` with the design. Every unit and top-level testbench takes its expected values
from it. It is untimed: it predicts what a job, a frame or a block gives, not when.

The section "CMAC and XTS semantics" is built in the model: its CMAC part in
``jice_cmac_ref`` and the CMAC jobs of ``jice_job_ref``, checked by the model self-test and
run against the RTL by the top-level CMAC tests; its XTS part in ``jice_xts_ref`` and the
XTS jobs of ``jice_job_ref``, checked by the model self-test and run against the RTL by the
top-level XTS tests at zonal-gateway. The other sections, "Key import semantics" among them,
describe the model as it is.

.. contents::
   :local:

Conventions
-----------

* Byte strings are ``bytes_t`` (``byte unsigned`` queues, index 0 first).
* A 128-bit block holds byte 0 of its string in bits ``[127:120]``, the bit order of NIST
  SP 800-38D; ``jice_bytes`` converts between strings and blocks.
* A key field is 256 bits with key byte 0 in bits ``[255:248]``: AES-128 in ``[255:128]``,
  AES-192 in ``[255:64]``; lower bits are ignored.
* Tag lengths are in bytes (4, 8, 12..16 for the engine); a shorter tag is the leading bytes
  of the 16-byte tag (NIST SP 800-38D, section 5.2.1.2).
* Memory records are little-endian, as :doc:`formats` defines them.

Classes and API
---------------

``jice_bytes``
   ``to_blk(b, off)``, ``put_blk(b, blk, n)``, ``to_blks(b, blks)``, ``key_bytes``,
   ``to_key``, ``from_hex``/``to_hex`` (``-`` is the empty string), ``equal``, ``head``.

``jice_aes_ref`` (FIPS-197)
   ``encrypt(key, ks, blk)``: one block through the forward cipher (section 5.1).
   ``expand_key(key, ks, w)`` and ``cipher(w, blk)`` cipher many blocks under one key.
   ``sbox(x)``: the S-box, computed from its definition (multiplicative inverse in GF(2^8),
   then the affine transformation, FIPS-197 section 5.1.1), not typed in.
   ``decrypt(key, ks, blk)`` and ``inv_cipher(w, blk)``: the inverse cipher of section 5.3
   (figure 12: AddRoundKey with round key Nr, rounds Nr-1 down to 1 of InvShiftRows,
   InvSubBytes, AddRoundKey and InvMixColumns, then the final round without InvMixColumns).
   ``inv_sbox(x)``: the inverse S-box of section 5.3.2, computed on its own (inverse affine
   transformation with the constant {05}, then the multiplicative inverse), not by inverting
   the S-box table. ``inv_key(key, ks)``: the inverse-cipher key of the AES unit, the last Nk
   words w[4(Nr+1)-Nk] .. w[4(Nr+1)-1] of the key expansion placed as a key field (first word
   in ``[255:224]``, zero below the key size). ``key_from_inv_key(ik, ks)``: the key expansion
   of section 5.2 run backwards from those words to the cipher key (w[i-Nk] = w[i] ^
   temp(w[i-1])). ``decrypt_inv(ik, ks, blk)``: the inverse cipher under an inverse-cipher
   key, as an inverse token of the AES unit carries it. ``to_key_size(key, ks)``: the key
   field with the bits below the key size cleared.

``jice_keywrap_ref`` (NIST SP 800-38F)
   AES key wrap of "Recommendation for Block Cipher Modes of Operation: Methods for Key
   Wrapping". Byte strings in and out; the KEK is a key field with its key size; each function
   returns 1 on success. ``wrap_w(kek, ks, s, c)`` and ``unwrap_w(kek, ks, c, s)``: the wrapping
   function W and its inverse W^-1 of section 6.1 (algorithms 1 and 2), written as the
   recommendation states them, with the semiblock register R2..Rn shifted at each of the 6(n-1)
   steps and the step count t XORed into A. ``kw_ae``/``kw_ad``: KW-AE and KW-AD of section 6.2
   (algorithms 3 and 4; ICV1 = A6A6A6A6A6A6A6A6; plaintexts of at least two whole semiblocks, blobs
   of at least three). ``kwp_ae``/``kwp_ad``: KWP-AE and KWP-AD of section 6.3 (algorithms 5 and 6;
   ICV2 = A65959A6 with the 32-bit plaintext length, zero padding to a multiple of 8 bytes, one
   cipher call when the padded plaintext is one semiblock; the unwrap checks ICV2, that the length
   indicator leaves 0 to 7 padding bytes, and that they are zero). An unwrap fails (returns 0) on a
   blob length the mode does not allow, a wrong integrity value or a failed padding check, and then
   returns no byte: its output is empty and its copy of the unwrapped string is cleared, as the
   engine must clear every unwrapped bit (architecture, "Next release", key import).

``jice_xts_ref`` (IEEE Std 1619-2018)
   AES-XTS of "IEEE Standard for Cryptographic Protection of Data on Block-Oriented Storage
   Devices", XTS-AES-128 and XTS-AES-256; static functions. ``value_to_blk(v)`` and
   ``blk_to_value(b)``: a 128-bit tweak value and its 16-byte little-endian array as a
   block (array byte 0, the value's least significant byte, in bits [127:120]; the
   descriptor's IV field holds the value itself, byte 24 in bits [7:0]). ``unit_tweak(i0,
   u)``: i0 + *u* modulo 2^128. ``mul_alpha(blk)``: multiplication by alpha, written as the
   standard states it on the value of the array (shift left by one; a bit out of bit 127
   adds 135), not as the per-byte wiring of the XTS unit page. ``block_tweak(key2, ks, i,
   j)``: E(Key2, i) times alpha^j. ``block_enc``/``block_dec``: the single-block procedures
   (the block XOR T through the cipher or the inverse cipher of ``jice_aes_ref``, XOR T).
   ``encrypt_unit``/``decrypt_unit(key1, key2, ks, i, in, out)``: one data unit of at least
   16 bytes, ciphertext stealing for a last partial block (encryption: the last full
   block's output CC gives the first b bytes of the partial block's output and fills the
   partial plaintext block, which is encrypted with the next tweak; decryption with the
   two tweaks swapped), output in the standard's order; 0 and no bytes for a unit under
   16 bytes. ``unit_bytes(du)``, ``num_units(n, du)``, ``length_reason(n, du)`` (the
   length rule: every unit at least 16 bytes, only the last shorter or not a multiple of
   16; DU_SIZE 3 reserved). ``crypt(dir, key1, key2, ks, i0, du, in, out)``: a payload of
   consecutive units with consecutive tweak values. ``desc_tweak(d)``,
   ``malformed_reason(d, cfg)`` (the XTS checks at dispatch), ``policy_reason(d, q, ctx,
   cfg)``, ``keys_equal(key1, key2, ks)`` (over the key size) and ``install_status(ks,
   key1, key2)``: the key-load port's answer to an XTS INSTALL that passed the index, key
   size and usage-enable checks (``BAD_USAGE`` for AES-192, then ``BAD_KEY2`` for Key1 =
   Key2, else ``DONE``); the bench's key driver takes its expected response from it.

``jice_gf128_ref`` (NIST SP 800-38D, section 6.3)
   ``mul(x, y)``: Algorithm 1 in the bit order of the recommendation, R = 11100001 || 0^120.
   ``pow(x, n)``.

``jice_ghash_ref`` (NIST SP 800-38D, sections 6.4 and 7.1)
   ``ghash_blocks(h, blocks)``; ``ghash(h, aad, c)`` with padding and the length block;
   ``j0(h, iv)`` (IV || 0^31 || 1 for a 96-bit IV, else GHASH of the padded IV and its
   length block); ``len_blk``; ``hpow(h, n)`` = H^n; ``ghash_qway(h, blocks, q)``: the
   q-way modified Horner form of the architecture (groups of q blocks times H^q..H, a last
   group of n blocks times H^n..H), for the GHASH unit's bench.

``jice_gcm_ref`` (NIST SP 800-38D, sections 7.1 and 7.2)
   ``encrypt(key, ks, iv, aad, pt, tag_len, ct, tag)``;
   ``decrypt(key, ks, iv, aad, ct, tag, pt)`` returns 1 when the tag (its length is the tag
   length) matches and always gives the plaintext, since the engine writes it before the tag
   is known. Helpers: ``hash_key`` (H), ``inc32``, ``gctr``, ``full_tag``. GMAC is the case
   of an empty plaintext.

``jice_mem_model``
   Sparse byte memory (associative array on a 64-bit address; unwritten bytes read as the
   fill value given to ``new``): ``write_byte``/``read_byte``, ``write_bytes``/
   ``read_bytes``, ``write64``/``read64``, ``write128``/``read128``, ``write_le``/``read_le``
   (up to 64 bytes), ``write_desc``/``read_desc``, ``write_sg``/``read_sg``,
   ``write_cpl``/``read_cpl``, AXI beat access ``read_beat(addr, nbytes)`` and
   ``write_beat(addr, data, strb, nbytes)`` (lane *i* is byte ``addr + i``), ``written``,
   ``clear``, ``copy``.

``jice_job_ref`` (look-aside jobs)
   ``predict(desc, qid, ctx, cfg, mem, err)``; results in the object: ``status``, ``phase``,
   ``reason``, ``err_applied``, ``has_cpl``, ``cpl_exact``, ``halts_queue``,
   ``halt_status``/``halt_phase``, ``bw_min``/``bw_max`` (range of the completion's BYTES),
   ``dst`` (expected destination bytes by address), the inputs it read (``iv``, ``aad``,
   ``pld``, ``etag``) and the outputs it computed (``out``, ``tag``, ``tag_match``).
   ``cpl(phase_bit)`` gives the completion record; ``check_cpl(got, phase_bit, why)`` and
   ``check_dst(mem, msgs)`` compare a record and the memory after the job.
   ``allow_abort()`` widens the prediction for a job in flight during a flush of its queue;
   ``allow_kill()`` that of a CMAC job in flight during a zeroize of its context.
   ``access_phases(ph)`` lists the phases in which the job makes a bus access, for error
   injection. Static checks for other benches: ``malformed_reason``, ``policy_reason``,
   ``src_bytes``, ``dst_bytes``, ``is_import``, ``alg_built``. Key import (ALG 3 and 4):
   ``is_imp``, ``imp_attr`` (the descriptor's ``imp_attr_t``), ``imp_plen`` (the plaintext
   length *P* the attributes need), ``blob`` (the bytes read), ``imp_install`` (the unwrap
   passed and the target is installed), ``imp_key``, ``imp_salt`` (SSCI and salt with XPN,
   else zero) and ``imp_key2`` (usage XTS); ``target()`` is the target context index and
   ``target_after(old)`` the target context after the import's completion, given the
   target as it was before (``old`` itself when nothing was installed; Key2 set for usage
   XTS and cleared otherwise). XTS (ALG 2): ``is_xts_desc``, ``xts`` (the job is one), the
   output in ``out`` and no tag (section "CMAC and XTS semantics").

``jice_import_ref`` (key import, static)
   ``plain_len(a)`` (*P*), ``blob_len(alg, a)`` (the blob-length table, 0 where it says
   "not allowed"), ``key_bytes(ks)``, ``malformed_reason(d, cfg)`` (the import checks at
   dispatch), ``policy_reason(q, kek, cfg)`` (the KEK context after its read),
   ``unwrap(alg, kek, ks, blob, plen, pt)`` (KW-AD or KWP-AD of ``jice_keywrap_ref`` and
   the length rule), ``split(a, pt, key, salt, key2)``, ``installed(old, a, key, salt)``
   (the target after the install), ``ssci_word``/``ssci_field`` (the SSCI of the
   attributes, byte 28 its first byte, and as the salt word holds it), and for benches
   ``attr(...)`` and ``desc(...)``, which build the attributes and the descriptor of an
   import from their fields.

``jice_cmac_ref`` (AES-CMAC, NIST SP 800-38B; static)
   ``dbl``, ``subkeys(key, ks, k1, k2)``, ``mac_full(key, ks, msg)`` (the 16-byte C_n),
   ``mac(key, ks, msg, tag_len)``, ``verify(key, ks, msg, t)``; for the job model
   ``is_cmac``, ``src_total``, ``dst_total``, ``malformed_reason(d, cfg)`` (the CMAC checks
   at dispatch), ``policy_reason(d, q, ctx, cfg)`` (the context after its read); for benches
   ``desc(ctx, dir, tag_len, src, len, dst, sg_cnt, cookie, irq)``. "CMAC and XTS
   semantics" below.

``jice_macsec_ref`` (inline frames)
   ``process(frame, sideband, ctx, cfg)``; results: ``out`` (egress frame), ``status``,
   ``egress_user()`` (egress tuser of the last beat), ``state`` (context state after the
   frame) and ``state_changed``, ``pn_event``, ``pn_crossed``, ``stat_inc`` (one bit per
   inline statistics counter, register order IL_TX_FRAMES .. IL_PN_EXHAUST), and the split
   ``a``, ``p``, ``c``, ``icv``, ``icv_rx`` (``icv_rx`` stays empty for a frame failing a
   check made before the crypto); the frame's packet number: ``xpn`` (the context's XPN
   flag), ``pn_full`` (the 64-bit PN of the IV and of the PN state: the sideband PN, or the
   recovered PN on an XPN receive frame; the sideband PN for a bypassed frame or one failing
   a check made before the crypto), ``pn_recovered`` (``pn_full`` was recovered), ``lpn``
   (the lowest acceptable PN the recovery used, else 0) and ``iv_used`` (the 12-byte IV of
   the crypto, empty when none ran). Static: ``iv(sci, pn)``, ``iv_xpn(salt_word, pn)``,
   ``frame_iv(ctx, pn)`` (the IV of either context kind), ``pn_valid`` (1 .. 2^32-1),
   ``pn_ok(xpn, dir, pn)`` (the sideband PN rule of either context kind), ``lowest_pn(next_pn,
   window)``, ``recover_pn(x, next_pn, window)``, ``next_after(pn)`` (PN + 1, saturating at
   2^64-1) and ``replay_ok``.

Package types: ``jice_eng_cfg_t`` (NUM_CTX, NUM_QUEUES, AES_KS_MASK, AXI_ADDR_W, and the
algorithm enables CMAC_EN, XTS_EN, KWRAP_EN; built with ``eng_cfg``, whose enables default
to 0, the first release's engine), ``jice_ctx_info_t`` (valid, key, ``ctx_state_t`` with
the usage and the XPN flag, the salt word ``ctx_salt_t``: SSCI and salt of an XPN
context, zero otherwise, and ``key2``: Key2 of an XTS context, whose key is Key1),
``jice_err_inj_t`` (phase and AXI response), ``jice_exp_byte_t`` (value, old value, kind,
tag flag), the kinds ``EXP_EXACT`` (must equal the value), ``EXP_EITHER`` (the value or the
byte before the job: output that may or may not have been written) and ``EXP_ANY`` (not
defined; never produced by ``predict``, available to benches), and ``AXI_OKAY`` ..
``AXI_DECERR``.

Look-aside job semantics
------------------------

``predict`` follows the engine's order and reports the job's first error:

1. Descriptor read error (``PH_DESC``): no completion, the queue halts.
2. Descriptor checks (:doc:`formats`, "Descriptor checks"), in the order listed there:
   ``DESC_MALFORMED``, phase ``DISPATCH``; then a context that is not valid:
   ``CTX_INVALID``; then the policy (look-aside path, direction, queue) and the key size
   against AES_KS_MASK: ``POLICY_DENIED``. No output; a policy-denied job ignores its read
   errors and SG mismatches (the formatter drops its items).
3. SG lists (AAD, source, destination, each only with its flag set and a non-zero total;
   list pointer bits [3:0] ignored, entry addresses cut to AXI_ADDR_W bits): a read error
   gives ``RD_SLVERR``/``RD_DECERR``, phase ``SG``; lengths that do not add up give
   ``SG_MISMATCH``, phase ``SG``. The lists run ahead of the data, so the payload output
   whose input was gathered may or may not be written (``EXP_EITHER``), along the
   destination segments as far as they reach; the tag only when the destination list is the
   one in error (a read error is taken as possibly on any list).
4. IV read error, AAD read error (phases ``IV``, ``AAD``): nothing written.
5. Payload read error (``PLD``): a prefix of the output payload may be written
   (``EXP_EITHER``), no tag; BYTES 0 .. PLDLEN-1.
6. Expected-tag read error (``ETAG``, decryption): the plaintext is written
   (``EXP_EXACT``), BYTES = PLDLEN.
7. Otherwise ``OK``, or ``AUTH_FAIL`` on a decryption tag mismatch with the plaintext
   written; BYTES = PLDLEN plus the tag length on encryption.
8. Write errors replace ``OK`` and ``AUTH_FAIL``; the job runs to its end. A write burst
   holding a tag byte reports ``TAG_WR``, so a bench injecting ``DATA_WR`` fails a burst
   without tag bytes (``jice_exp_byte_t.is_tag`` marks them). ``DATA_WR``: payload bytes
   ``EXP_EITHER``, tag exact, BYTES tag length .. total-1. ``TAG_WR``: tag ``EXP_EITHER``,
   and payload bytes that can share a burst with a tag byte (same destination segment and
   same 256-byte window, since the write DMA splits bursts at spans of at most 256 bytes)
   ``EXP_EITHER``, the others exact; BYTES from the exact payload bytes to total-1.
9. Completion write error (``CPL_WR``): the job's prediction is unchanged, the record in
   memory is not reliable (``cpl_exact = 0``) and the queue halts.
10. Flush: with ``allow_abort()`` the completion may be the clean one or ``ABORTED`` with
    phase ``NONE`` and any BYTES up to the total; every output byte becomes
    ``EXP_EITHER``.

An injected error whose phase has no access in the job (an IV read with an inline IV, an
expected-tag read on an encryption, a payload error with no payload, a tag write on a
decryption) is not applied (``err_applied = 0``). The model takes one error per job: with a
mismatching SG list no other error is injected, since which is found first depends on timing.
For a job that fails before any output the destination bytes (along the destination SG list
when it adds up) are predicted unchanged, for destinations up to 64 KiB.

Inline frame semantics
----------------------

The PN fields are 64 bits wide (the sideband PN, the last transmitted PN, the PN threshold
and the receive next PN). A context is one of two kinds, by the XPN flag of its state word
(set by its install): a context with 32-bit packet numbers, whose valid PN is 1 .. 2^32-1,
and a context with extended packet numbers (XPN), whose differences are in "Extended packet
numbers" below. A test asks for an XPN frame by giving ``process`` an XPN context: state
XPN flag set and the salt word as the install carried it; with the flag clear the salt word
is ignored.

IV of a 32-bit PN context = SCI || PN[31:0], SCI bits [63:56] first, PN most significant
byte first. Integrity
only: A = the frame (transmit) or the frame less its last 16 bytes (receive), no P;
confidentiality: A = the first AAD_LEN bytes; with offset: the first AAD_LEN + CONF_OFS
bytes; P = the rest (A never extends past the frame body: a secure data shorter than the
offset is authenticated only). Transmit appends the 16-byte ICV; receive strips the last 16
bytes and compares all 16. A receive frame of fewer than 16 bytes has no body and no complete
ICV: it fails the ICV compare.

Order of the checks made before the crypto:

#. Bypass passes the frame unchanged with no check (``IL_BYPASS``).
#. A context at or above NUM_CTX or not valid: ``CTX_INVALID``.
#. A context usage other than GCM (:doc:`formats`, "Context usage": a KEK serves key
   import only), the policy (inline path, direction) or a key size outside AES_KS_MASK:
   ``POLICY_DENIED`` (``reason`` "context usage not GCM" for the first, checked before the
   policy bits; all three give the same status and egress).
#. A PN of 0 or above 2^32-1, in either direction: ``PN_INVALID``.
#. On transmit, a PN not above the last transmitted PN (a 64-bit compare): ``PN_INVALID``.

A frame failing one of them leaves with its first min(AAD_LEN, *N*) bytes unchanged and every
later byte up to *N* zeroed (*N*: the frame length on transmit, the length less 16 on
receive) and, on transmit, a zero ICV; it counts in ``IL_DROP`` and changes no state.

Transmit: a frame that passes stores its PN as the last transmitted PN. ``pn_event`` is set
when the PN is at or above the threshold (a 64-bit compare; the frame counts in
``IL_PN_EXHAUST``); ``pn_crossed`` is set when, in addition, the previous last transmitted PN
was below the threshold: the frame crosses it, and only then is the context index pushed
into the PN event FIFO (and the interrupt cause raised).

Receive: when replay protection is enabled, the frame is a replay (``REPLAY``) when
PN + window < next PN, a 65-bit sum (the same as PN below next PN minus the window, floored
at 0, IEEE Std 802.1AE-2018, clause 10.6, without a subtraction). ``REPLAY`` ranks above the
ICV compare (``AUTH_FAIL``); both are made at frame end, so the decrypted payload leaves
either way. A good frame (no replay, ICV equal) counts in ``IL_RX_FRAMES``, and when its PN
is at or above next PN it sets next PN to PN + 1 on 64 bits, without modulo: after a frame
with PN 2^32-1 next PN is 2^32, the security association is used up, and with replay
protection on every later 32-bit PN is a replay unless the window reaches back to it.

Static helpers: ``iv(sci, pn)``, ``pn_valid(pn)`` (1 .. 2^32-1) and
``replay_ok(pn, next_pn, window, enabled)``.

Extended packet numbers
-----------------------

A context with the XPN flag set follows the GCM-AES-XPN cipher suites of IEEE Std
802.1AE-2018, clause 14, and the packet-number rules of an XPN context in :doc:`formats`;
the checks and their order are those above, with these differences:

* IV = ({SSCI, PN[63:0]}) XOR salt, 96 bits, bits [95:88] first (``iv_xpn``): the SSCI's
  first byte XORed with the salt's first byte is the IV's first byte. The SCI is not part
  of it. PN is ``pn_full``.
* The PN check made before the crypto (``pn_ok``): on transmit any PN of 1 .. 2^64-1; on
  receive the sideband PN must have bits [63:32] zero (else ``PN_INVALID``, with the header
  kept and the rest zeroed as for the other failures of these checks); a SecTAG PN of 0 is
  not refused, the ICV decides.
* Transmit: the PN must be above the last transmitted PN (64-bit compare); after a frame
  with PN 2^64-1 no PN is above it, so every later frame fails with ``PN_INVALID``
  (exhaustion). The threshold event and count are compared on 64 bits, as for every
  context.
* Receive: the model recovers the PN (``recover_pn``) from x = sideband PN[31:0] and the
  lowest acceptable PN, LPN = next PN - window, or 0 when the window is at or above next
  PN (``lowest_pn``; IEEE Std 802.1AE-2018, 10.6.2): PN[63:32] = LPN[63:32] + 1 when LPN
  bit 31 is set and x bit 31 is clear, else LPN[63:32] (a 32-bit add: when LPN[63:32] is
  2^32-1 and the rule adds one it wraps to 0, a case the specification does not name);
  PN[31:0] = x.
  ``pn_full`` is the recovered PN, ``pn_recovered`` is set and ``lpn`` is the LPN used. The
  IV, the replay check (PN + window below next PN, 65-bit sum) and the next-PN update use
  the recovered PN; a good frame with PN at or above next PN sets next PN = PN + 1,
  saturating at 2^64-1 (``next_after``; such a frame sets ``state_changed`` even when the
  saturated value is the one already stored, as the engine writes it).
* Receive PN exhaustion: a good receive frame with PN 2^64-1 (at or above next PN) also
  sets the context's RX_EXH bit, bit 309 of the state word (:doc:`formats`, "Context state
  word"; ``RX_EXH_BIT``: ``rx_exh(st)`` reads it and ``with_rx_exh(st, v)`` sets it, so the
  model names the bit by the specification's position). While RX_EXH is set and replay
  protection is on, every receive frame of the context is ``REPLAY`` (``IL_REPLAY``),
  whatever its PN, the window and next PN, after the checks made before the crypto and
  above the ICV compare; with replay protection off the replay check is not applied and
  the ICV decides. In both cases next PN and RX_EXH no longer change. RX_EXH is an input of
  ``process`` like the rest of the state word: the bench clears it on every install and
  zeroize and keeps it over attribute writes of next PN, as the engine does
  (:doc:`registers`, CTX_STATUS[7]).

The model is untimed and processes frames one at a time in arrival order, so its LPN is
that of the context after the verdicts of every earlier frame: the result of IEEE Std
802.1AE-2018, 10.6.2. The engine gives the same result with frames of one XPN context in
flight: a frame whose recovered PN an earlier frame still in flight could change waits for
that frame's verdict and is recovered again (:doc:`formats`, packet-number rules of an XPN
context; :doc:`units/stream`, "Check stage and frame table"). The wait changes only the
timing, never a frame's egress or status, so tests predict every frame from the model in
arrival order, also across multiples of 2^31; ``top_il_xpn_inflight`` generates that case
on purpose.

Key import semantics
--------------------

The semantics the model implements for the algorithm field, context usage and key import,
written from :doc:`formats` ("Descriptor", "Key import descriptor", "Context usage",
"Key-load port"), :doc:`units/chain` ("Key unwrap") and the standards (``jice_import_ref``,
``jice_job_ref``). The model stays untimed.

AES (FIPS-197):

* The inverse cipher (FIPS-197, section 5.3): ``decrypt(key, ks, blk)`` with the cipher key,
  and the same from the inverse-cipher key, so a bench can drive the AES unit's inverse
  tokens.
* The inverse-cipher key of a key: the last Nk words of its expansion, w[4(Nr+1)-Nk] first,
  placed from bit 255 down (AES-128 in [255:128], AES-192 in [255:64], lower bits zero);
  the model computes it from the expansion of section 5.2, not from the RTL's window.

Context usage and the install:

* ``jice_ctx_info_t`` carries the usage in its state word (``ctx_state_t.usage``, usage GCM
  for every first-release install). The model holds no H powers, inverse-cipher key or
  Key2 of a context: it computes what a job needs from the key (H, and the inverse cipher
  of an unwrap from the KEK's key).
* The key-load port's responses are the bench's (``jice_key_driver``, :doc:`formats`,
  "Key-load port"): ``BAD_USAGE``, checked after ``BAD_KEY_SIZE``, for an INSTALL with a
  usage whose enable is 0 (CMAC and XTS, built by no configuration of this release; KEK
  without KWRAP_EN), XTS with AES-192, or xpn with a usage other than GCM; nothing changes
  then. Zeroize clears the usage with the rest of the context (the bench's table drops
  the context).
* Inline frames (``jice_macsec_ref``, "Inline frame semantics" above, check 3): a frame of
  a context whose usage is not GCM ends ``POLICY_DENIED`` after ``CTX_INVALID`` and above
  the PN checks, zeroed like every check before the crypto; a bypass frame passes with no
  check. The bench's context table (``jice_ctx_table``) carries the usage of each install
  and of each import's target, so the frames of a KEK context are predicted refused.

Look-aside jobs, added to "Look-aside job semantics" (step numbers there):

* Step 2, the algorithm first (it decides the descriptor's layout): ALG 5..7
  (``ALG reserved``), or an algorithm whose enable is 0 in the configuration (``ALG not
  built``; ``jice_eng_cfg_t`` gives ``CMAC_EN``, ``XTS_EN``, ``KWRAP_EN``):
  ``DESC_MALFORMED``, phase ``DISPATCH``. An XTS descriptor of a configuration that
  enables them stops the model with a fatal error (not modelled; no configuration of this
  release builds them). An ALG 0 descriptor then has the first release's checks, with
  ``DU_SIZE not zero`` in place of the reserved CTRL bits it replaces; an import has the
  checks of "Key import descriptor" in the order listed there (DIR; IV_INLINE and the SG
  flags; TAG_LEN; IV_LEN; SGCNT; AADLEN; AADPTR; DSTPTR; the reserved CTRL bits with
  DU_SIZE; the reserved fields of IMP_ATTR, byte 25 [7:5] and bytes 32..39; BLOB_LEN
  [31:24]; CTX below NUM_CTX; TGT_CTX not CTX and below NUM_CTX; KEY_SIZE in AES_KS_MASK;
  XTS not with AES-192; the usage built; XPN only with usage GCM; SSCI zero without XPN;
  BLOB_LEN the table's; BLOB_PTR below 2^AXI_ADDR_W), each with its own ``reason``. The
  reserved bits [7:4] of the target's POLICY are not an IMP_ATTR reserved field and are not
  checked (the install stores the policy as given, as a key-load INSTALL does). Then the
  context not valid: ``CTX_INVALID``. Then ``POLICY_DENIED``: an ALG 0 job on a context
  whose usage is not GCM (``context usage not GCM``, before the first release's policy
  checks); an import whose KEK context's usage is not KEK, or whose policy lacks ALLOW_LA,
  ALLOW_DEC or the queue's ALLOW_QUEUE bit, or whose key size is not in AES_KS_MASK
  (ALLOW_ENC and ALLOW_IL are not needed). A first-release descriptor (ALG 0) on a context
  of usage GCM predicts exactly what it did before.
* Import, no error before it: the blob is read, one contiguous read of BLOB_LEN bytes at
  BLOB_PTR (an injected error of phase ``BLOB`` gives ``RD_SLVERR``/``RD_DECERR``, phase
  ``BLOB``; no other phase has an access in an import, so ``access_phases`` gives
  ``DESC``, ``CPL_WR`` and ``BLOB``). The unwrap is KW-AD or KWP-AD of
  ``jice_keywrap_ref`` under the KEK context's key (W^-1 in the rotating form of the
  recommendation; the engine's indexed form gives the same S), and the unwrapped plaintext
  must be *P* bytes, the length the attributes need: a KWP blob that KWP-AD accepts with
  another length indicator fails. Any failure gives ``UNWRAP_FAIL``, phase ``NONE``, and
  no key. A pass: the plaintext's first ``KEY_SIZE`` bytes are the key (``imp_key``), then
  with XPN the 12 salt bytes (``imp_salt.salt``, the first in bits [95:88], with
  ``imp_salt.ssci`` the attributes' SSCI, byte 28 its first byte), then with usage XTS Key2
  (``imp_key2``); usage XTS with Key2 equal to the key gives ``KEY_REFUSED``, phase
  ``NONE``, and no install (reached only with XTS_EN); otherwise ``OK`` and
  ``imp_install``.
* The effect of an import is on the target context only: ``target_after(old)`` gives the
  target after an import that passed as a key-load INSTALL of the same key, key size,
  usage, policy, xpn, SSCI and salt leaves it (valid, has_key set, RX_EXH cleared, the
  salt word zero without XPN; SCI, PN, threshold and replay attributes of ``old`` kept),
  and ``old`` unchanged for every other status. The bench's scoreboard applies it to the
  context table when the import's completion is checked, which is after the install in
  the engine; jobs built after that are predicted with the imported key.
* An import writes no destination byte: BYTES is 0, ``dst`` is empty and the memory is
  unchanged for every status.
* Flush with ``allow_abort()``: the completion may be the clean one or ``ABORTED`` with phase
  ``NONE``. An import ended ``ABORTED`` installed nothing (the chain unit takes an abort
  only before the install, :doc:`units/chain`, "Ends of a chain"), so the bench keeps the
  target as it was; no test of this release flushes a queue with an import in flight.
* Completion: COOKIE, STATUS, ERR_PHASE, QUEUE, CTX = the descriptor's CTX (the KEK), BYTES
  0, PHASE as for every job.

Checked against, by the model bench (``tb_model_import.svh``): the KW example of the "AES
Key Wrap Algorithm" (RFC 3394, section 4.6) as a KW import of an AES-256 GCM key, with one
byte of its blob changed at three places and under the wrong key size; the KWP example of
the "AES Key Wrap with Padding Algorithm" (RFC 5649, section 6, 20 bytes under a 192-bit
KEK), which KWP-AD accepts and the length rule of an AES-192 import refuses; every case of
``dv/tests/cases/keywrap_vectors.txt`` (the Python cryptography package): each pass case
with each attribute row of its plaintext length (usage GCM and KEK for keys of 16, 24 and
32 bytes, GCM with XPN for 28, 36 and 44, XTS-AES-256 for 64 under a configuration with
XTS_EN) installs the case's plaintext as key, salt and Key2, and gives ``UNWRAP_FAIL`` with
the other mode (or ``DESC_MALFORMED`` where the other mode has no such blob length); each
corrupted blob whose length is in the table gives ``UNWRAP_FAIL`` and every other length
``DESC_MALFORMED``. Directed: every import check at dispatch alone with its reason, in
both a 256-context 40-bit and a 16-context 32-bit configuration, near misses (TGT_CTX 255,
the policy's reserved bits, an address just below 2^40), the ALG field (5..7 reserved, 1
and 2 without CMAC_EN and XTS_EN, 3 without KWRAP_EN), the order DESC_MALFORMED, CTX_INVALID,
POLICY_DENIED, each KEK policy check, ALLOW_ENC and ALLOW_IL not needed, blob read
errors of both kinds and an error of another phase not applied, the completion record and
``check_cpl``, an XPN import (SSCI byte order, salt), XPN with KW, XTS Key2 and the
refusal of equal keys, XTS with AES-192, GCM jobs on KEK and CMAC contexts, and ABORTED
after ``allow_abort()``; the installed target keeps its SCI and PN attributes and clears
RX_EXH.

CMAC and XTS semantics
----------------------

AES-CMAC: built in the model (``jice_cmac_ref``, ``jice_job_ref``) and in the RTL. AES-XTS:
built in the model (``jice_xts_ref``, and ``jice_job_ref`` for the job), not in the RTL.
The semantics the model implements for AES-CMAC and AES-XTS jobs, written from
:doc:`formats` ("CMAC descriptor
(ALG 1)", "XTS descriptor (ALG 2)", "Key-load port") and the standards; class and function
names are the model's to choose, the behaviour is fixed here. The model stays untimed.

AES-CMAC (NIST SP 800-38B):

* Subkeys by section 6.1 from L = CIPH_K(0^128) (computed by the model from the key, not
  taken from the context's H), MAC by section 6.2 with the padding 10^j and K2 for an
  incomplete or empty last block, K1 for a complete one; T = the first TAG_LEN bytes;
  verify by section 6.3.
* Job semantics, added to "Look-aside job semantics" (step numbers there): step 2 adds the
  CMAC checks of "CMAC descriptor (ALG 1)" in the listed order (``DESC_MALFORMED``), the
  usage (CMAC) and the policy (ALLOW_LA, ALLOW_QUEUE, ALLOW_ENC for generate, ALLOW_DEC for
  verify, key size): ``POLICY_DENIED``. Step 3: a source SG list (read error ``SG``,
  ``SG_MISMATCH``); no AAD or destination list. Steps 4 and 5: the message read (phase
  ``PLD``); step 6: the expected MAC (``ETAG``, verify). A read error or mismatch: nothing
  written, BYTES 0. Otherwise generate: ``OK``, the MAC written at DSTPTR (``EXP_EXACT``),
  BYTES = TAG_LEN; verify: ``OK`` or ``AUTH_FAIL``, nothing written, BYTES 0. A write error
  of the MAC: ``WR_SLVERR``/``WR_DECERR``, phase ``TAG_WR``, MAC bytes ``EXP_EITHER``,
  BYTES 0 .. TAG_LEN - 1. Flush with ``allow_abort()``: the clean completion or
  ``ABORTED``, the MAC ``EXP_EITHER``.
* A zeroize of the context while the job is in flight (a bench option, as for the inline
  context tests): the clean completion or ``CTX_INVALID``, phase ``NONE``, with the MAC
  ``EXP_EITHER``; the bench accepts either.
* Access phases for error injection: ``SG`` (with SRC_SG), ``PLD`` (PLDLEN > 0), ``ETAG``
  (verify), ``TAG_WR`` (generate).

What the model does for CMAC (``jice_cmac_ref``, static; ``jice_job_ref`` for the job):

* ``dbl(x)`` (section 6.1, R_128 = 8'h87 in bits [7:0]), ``subkeys(key, ks, k1, k2)`` from
  L = CIPH_K(0^128) through ``jice_aes_ref``, ``mac_full(key, ks, msg)`` (C_n: n = max(1,
  ceil(PLDLEN / 16)), the last block XORed with K1 when it is complete, else padded with
  8'h80 and zeros and XORed with K2, C_i = CIPH_K(C_(i-1) XOR M_i)), ``mac(key, ks, msg,
  tag_len)`` (its first ``tag_len`` bytes) and ``verify(key, ks, msg, t)`` (a T' of 4 to 16
  bytes equal to the MAC of its length).
* ``malformed_reason(d, cfg)``, after the ALG checks of ``jice_job_ref`` (ALG reserved, ALG
  not built): IV_INLINE, AAD_SG, DST_SG; IV_LEN, AADLEN (all 32 bits), SGCNT[9:0],
  SGCNT[29:20]; a bit of the IV field, AADPTR; DU_SIZE; TAG_LEN outside 4 .. 16; DSTPTR not
  zero on verify; then the reserved fields of "Descriptor checks" (CTRL bit 23, SGCNT
  [31:30], PLDLEN [31:24]) and CTX below NUM_CTX; then SRC_SG with count 0 and a non-zero
  source total, SRCPTR (source total not zero) and DSTPTR (generate) at or above
  AXI_ADDR_W. Each check has its own ``reason``. ``policy_reason(d, q, ctx, cfg)``: usage
  not CMAC (``context usage not CMAC``), ALLOW_LA, the queue's ALLOW_QUEUE bit, ALLOW_ENC
  (generate), ALLOW_DEC (verify), the key size; ALLOW_IL is not needed. A GCM descriptor on
  a CMAC context is ``POLICY_DENIED`` (``context usage not GCM``).
* ``src_total`` = PLDLEN (+ TAG_LEN on verify), ``dst_total`` = TAG_LEN on generate, 0 on
  verify (``jice_job_ref::dst_bytes``); the destination is one extent at DSTPTR whatever
  DST_SG says, so the bytes a malformed or failed job must leave unchanged are the TAG_LEN
  bytes at DSTPTR. ``desc(...)`` builds a CMAC descriptor from its fields for the benches.
* ``predict``: the source SG list is read (``read_list``, pointer bits [3:0] ignored,
  entry addresses cut to AXI_ADDR_W); an injected ``SG`` error (with SRC_SG and a non-zero
  source total), a mismatch, an injected ``PLD`` error (PLDLEN > 0) or ``ETAG`` error
  (verify) ends the job with nothing written and BYTES 0, in that order; then the message
  and the expected MAC are gathered along the source segments and the MAC computed
  (``tag``; ``tag_match`` on verify). ``TAG_WR`` on generate gives the write status, the MAC
  bytes ``EXP_EITHER``, BYTES 0 .. TAG_LEN - 1 (the MAC is one burst). ``DATA_WR``, ``IV``,
  ``AAD``, ``TAG_WR`` on verify and ``ETAG`` on generate are not applied.
  ``access_phases`` gives ``DESC``, ``CPL_WR`` and the phases above.
* ``allow_kill()``: a job in flight during a zeroize of its context may end
  ``CTX_INVALID`` with phase ``NONE`` and BYTES 0, or cleanly; its MAC bytes become
  ``EXP_EITHER``. ``check_cpl`` refuses ``CTX_INVALID`` with another phase or BYTES, and
  refuses it without ``allow_kill()``. A job dispatched after the zeroize is predicted with
  the context invalid (``CTX_INVALID``, phase ``DISPATCH``), as the bench's second
  candidate.

AES-XTS (IEEE Std 1619-2018):

* The data units, tweak values (TWEAK + *u*, 128-bit little-endian increment), the
  multiplication by alpha, the block encryption and decryption and the ciphertext stealing
  of both directions exactly as :doc:`units/xts`, "What an XTS job does", states them,
  written from the standard's procedures; Key1 from the context key, Key2 from the
  context's Key2.
* Job semantics: step 2 adds the XTS checks of "XTS descriptor (ALG 2)" (``DESC_MALFORMED``),
  then ``CTX_INVALID``, the usage (XTS) and the policy (direction, ALLOW_LA, ALLOW_QUEUE,
  key size): ``POLICY_DENIED``. Then as a GCM job without AAD, IV and tag: SG lists of
  source and destination, payload read (``PLD``), data write (``DATA_WR``). A payload read
  error: a prefix of the output may be written (``EXP_EITHER``), BYTES 0 .. PLDLEN - 1; on
  ``OK`` every output byte is exact and BYTES = PLDLEN.
* A zeroize of the context while an XTS job is in flight does not change that job's
  result (the engine drains it); a job dispatched after it is ``CTX_INVALID``.

As built in the model: the XTS checks at dispatch in this order, each with its ``reason``:
the reserved bits of CTRL, SGCNT, AADLEN and PLDLEN; IV_INLINE clear; AAD_SG set; TAG_LEN,
AADLEN, SGCNT[9:0], AADPTR not zero; IV_LEN not 16; DU_SIZE 3; PLDLEN below 16; the last
unit below 16 bytes; CTX out of range; a source or destination SG flag with a count of 0;
SRCPTR or DSTPTR above AXI_ADDR_W. ``POLICY_DENIED`` reasons in the order of "XTS
descriptor (ALG 2)": the usage, ALLOW_LA, ALLOW_QUEUE, ALLOW_ENC or ALLOW_DEC, the key size;
a GCM job on an XTS context is ``POLICY_DENIED`` by the usage rule of ALG 0. The source and
destination totals are PLDLEN; access phases ``DESC``, ``CPL_WR``, ``SG`` (with a list),
``PLD`` and ``DATA_WR``; an injected error of the IV, expected-tag or tag-write phase is not
applied. A payload gathered only in part (a source SG list that does not add up) may have
output only for its whole blocks, less the last unit's stealing pair (``EXP_EITHER``); every
other output byte keeps its value. A flush: the clean completion or ``ABORTED`` with any
part of the output. The model computes every block's tweak from E(Key2, i) and alpha^j and
keeps no tweak between units or jobs.

Key-load port and import, added to "Key import semantics":

* ``BAD_KEY2`` (response 5, after ``BAD_USAGE``): an INSTALL with usage XTS whose Key2 equals
  Key1 over the key size; nothing changes.
* An import whose unwrap passes with usage XTS and Key1 equal to Key2: ``KEY_REFUSED``
  (status 14), phase ``NONE``, the target unchanged.

Checked against (for the model bench; CMAC and XTS built and checked): the
CMAC examples of SP 800-38B (its appendix D, AES-128, -192 and -256, messages of 0, 16, 40
and 64 bytes) and the Python cryptography package's ``cmac.CMAC`` with ``algorithms.AES``
for random keys, lengths 0 .. 9 KiB and every TAG_LEN (the truncation taken from the full
MAC; see "What each part is checked against"); the XTS-AES test vectors of IEEE Std 1619-2018, annex
B (vectors with full blocks and with a partial last block), and OpenSSL's libcrypto
(``EVP_aes_128_xts``, ``EVP_aes_256_xts``, which steal ciphertext for a last partial block) for
random data units of 16 .. 4,096 bytes, each unit encrypted separately with its tweak value, in both
directions; the vectors file in ``dv/tests/cases/``, its generator ``dv/tests/gen_xts.py``. A
vector with Key1 = Key2 comes from the model alone (libraries refuse it): it is the refusal case.
As built for XTS: the
independent implementation is the Python cryptography package's XTS mode (``algorithms.AES`` with
``modes.XTS``, which runs OpenSSL's XTS), not libcrypto called directly, and the generated units go
up to 9 KiB; the annex B vector with Key1 = Key2 (vector 1) is typed in from the annex, computed by
the model and refused by ``install_status`` (section "What each part is checked against").

What each part is checked against
---------------------------------

The self-test bench ``tb_model`` (``dv/model/test/tb_model.sv``, file list
``dv/model/test/model_test.f``, top ``tb_model``) prints ``TEST PASSED`` only when every check
ran and passed, and has a time watchdog.

* AES: FIPS-197, appendix C (C.1, C.2, C.3) and the S-box values of section 5.1.1.
* AES inverse cipher (``tb_model_aes.svh``): the inverse cipher examples of FIPS-197
  appendix C (C.1, C.2, C.3, each ciphertext to the plaintext), the first round key of each
  of those examples' inverse cipher (round[0].ik_sch, the last four words of
  ``inv_key``), the last words of the key expansion examples of appendix A (A.1 w[40..43],
  A.2 w[46..51], A.3 w[52..59]) as ``inv_key`` of the appendix A keys and back through
  ``key_from_inv_key`` (bits below the key size ignored), the inverse S-box against the
  S-box on every byte and InvS-box({63}) = {00}, and on 60 random keys and blocks of every
  size D(E(x)) = x, E(D(x)) = x, ``decrypt_inv`` under ``inv_key`` and the backward key
  expansion inverting the forward one.
* AES key wrap (``tb_model_keywrap.svh``): the published examples of "Advanced Encryption
  Standard (AES) Key Wrap Algorithm" (RFC 3394), sections 4.1 and 4.6, and "Advanced
  Encryption Standard (AES) Key Wrap with Padding Algorithm" (RFC 5649), section 6 (20 and
  7 bytes under a 192-bit KEK), wrapped and unwrapped; lengths each mode refuses; every case
  of ``dv/tests/cases/keywrap_vectors.txt`` (``+keywrap_vectors=<path>``): a pass line must
  unwrap to its plaintext and wrap back to its blob, a fail line must fail and leave the
  output empty. A missing file, an unparsed line or a file without pass and fail lines of
  both modes fails.
* The inverse cipher and key-wrap checks were shown to fail on faults planted in a scratch
  copy of the model, one at a time (see :doc:`verification`, "What was run").
* AES-XTS (``tb_model_xts.svh``): multiplication by alpha on values worked out by hand
  (carry between bytes, the reduction by 135 from byte 15 bit 7, 2^128 - 1) and the tweak
  value's byte order (the annex's data unit sequence number 9a78563412 is the value
  0x123456789a); tweak increments carrying into bytes and words and 2^128 - 1 wrapping to
  0; the number of units and the length rule; the key-load port rule (XTS-AES-192
  ``BAD_USAGE`` before the key comparison, ``BAD_KEY2`` for keys equal over the key size
  with different bits below it, keys differing in the first or last bit accepted). Every
  vector of ``dv/tests/fixtures/xts_ieee1619.txt`` (``+xts_ieee=<path>``; IEEE Std 1619-2018,
  annex B, vectors 1, 2, 3, 10, 11 and 15 to 18, typed in: XTS-AES-128 and -256, 32 and
  512 bytes, and 17 to 20 bytes with ciphertext stealing) and of
  ``dv/tests/cases/xts_vectors.txt`` (``+xts_vectors=<path>``, the Python cryptography
  package) encrypted and decrypted through ``crypt`` (and ``encrypt_unit``/
  ``decrypt_unit`` for one-unit vectors); vector 1 (Key1 = Key2) refused by
  ``install_status``, every other pair accepted. A missing file, an unparsed line, an
  annex file without both key sizes, a stealing vector and the equal-key vector, or a
  generated file without every length residue modulo 16, every unit size, both key sizes
  and a multi-unit job with stealing fails. XTS jobs of ``jice_job_ref`` on a vector of
  several 512-byte units with stealing (from the file), both directions, one buffer and SG
  lists: the destination is the vector's output, ``check_dst`` and ``check_cpl`` find a
  wrong byte and a wrong status; ALG 2 without XTS_EN; every XTS check at dispatch with its
  reason and near misses that pass; ``CTX_INVALID``; every ``POLICY_DENIED`` reason (usage
  GCM and KEK, ALLOW_LA, the queue, each direction, the key size) and a GCM job on an XTS
  context; the access phases; payload read, data write and SG list errors of both kinds;
  the IV, expected-tag and tag-write errors not applied; a source list that does not add
  up (whole gathered blocks ``EXP_EITHER``, the rest kept); a flush. A KW import of a
  vector's XTS key pair installs Key1 and Key2 (an XTS job on the target decrypts the
  vector) and a later GCM import clears Key2.
* The XTS checks were shown to fail on faults planted one at a time in scratch copies of
  ``jice_xts_ref`` (not committed; the self-test built and run on each with Verilator
  5.052): the reduction constant of alpha 135 changed to 134 (354 failing checks); the
  tweak value's array put into the block in the wrong byte order (446); no increment of
  the tweak value between units (75); decryption's stealing without the swap of the two
  tweaks (187); encryption's stealing with tweak m for the last full block (191); Key1 in
  place of Key2 for the tweaks of full blocks (152); the key-load rule refusing AES-128 in
  place of AES-192 (67); the length rule of the last data unit left out (3).
* Key import (``tb_model_import.svh``): the cases listed at the end of "Key import
  semantics", with ``+keywrap_vectors=<path>`` as for the key-wrap test.
* AES-CMAC (``tb_model_cmac.svh``): ``dbl`` on four values worked out by hand; every
  example of ``dv/tests/fixtures/cmac_sp800_38b.txt`` (``+cmac_sp800_38b=<path>``: the twelve
  examples of "Recommendation for Block Cipher Modes of Operation: The CMAC Mode for
  Authentication", NIST SP 800-38B, appendix D, typed in: key, K1, K2, message of 0, 16,
  40 or 64 bytes, MAC), its subkeys, MAC, every truncation 4 .. 16 as the MAC's prefix,
  verify of each and its refusal with a bit changed in the first, a middle and the last
  byte, and of a message one byte longer; every case of ``dv/tests/cases/cmac_vectors.txt``
  (``+cmac_vectors=<path>``, the Python cryptography package, ``dv/tests/gen_cmac.py``): a
  pass line's MAC and verify, a fail line's refusal; a missing file, an unparsed line, a
  file without pass and fail lines, without every key size, every MAC length 4 .. 16,
  every residue of the length modulo 16 or a 9 KiB message fails. Job semantics, directed,
  with the expected MACs of the SP 800-38B examples (AES-128 examples 1 to 3, AES-192
  example 7, AES-256 example 11): generate with every TAG_LEN (MAC bytes at DSTPTR,
  BYTES), the empty message and one complete block, verify pass and fail per TAG_LEN, a
  source SG list split between the message and the MAC with a zero-length entry, a short
  list and a trailing non-empty entry (``SG_MISMATCH``), SG, PLD and ETAG read errors and
  the MAC write error, phases that have no access, a completion write error, ABORTED after
  ``allow_abort()``, CTX_INVALID in flight after ``allow_kill()`` (and its refusal with
  another phase, BYTES or without it), every check at dispatch alone with its reason in a
  256-context 40-bit and a 16-context 32-bit configuration, near misses that pass, ALG 1
  without CMAC_EN, CTX_INVALID ranked after the checks and before the usage, the usage
  (GCM, XTS and KEK contexts), each policy bit both ways, the key size, a policy-denied job
  ignoring a read error, and a GCM job on a CMAC context; ``check_cpl`` and ``check_dst``
  shown to refuse a wrong BYTES and a memory without the MAC.
* GCM, GHASH, H: "The Galois/Counter Mode of Operation (GCM)", McGrew and Viega, appendix
  B, test cases 1 to 18 (96-bit, 64-bit and 480-bit IVs; AES-128, -192, -256): H, GHASH(H,
  A, C), ciphertext, tag, every allowed tag length, decryption and a flipped tag bit.
* q-way GHASH against the serial GHASH for q = 1..4 and 0..13 blocks.
* GCM against independent implementations: every vector of
  ``dv/tests/cases/gcm_vectors.txt`` (``+vectors=<path>`` selects another file; a missing
  file, an unparsed line or an empty file fails).
* Job semantics: directed cases built on the GCM test cases 1, 4 and 5 and on the IEEE Std
  802.1AE-2018 annex C GMAC frame, with the expected bytes taken from the published values
  and scattered along SG lists whose mapping the bench computes itself; every descriptor
  check, context and policy check, SG mismatch of each list, every injected error phase with
  SLVERR and DECERR, and the checks ``check_cpl``/``check_dst`` shown to fail on wrong data.
* MACsec framing: IEEE Std 802.1AE-2018, annex C (MACsec test vectors): the 54-octet frame
  with integrity protection (GCM-AES-128 and GCM-AES-256) and the 60-octet frame with
  confidentiality protection (GCM-AES-128); receive round trips, forged and replayed frames,
  PN check and threshold, context and policy checks, bypass and the confidentiality offset;
  the PN rules of the 64-bit fields (PN 0 and PNs above 2^32-1 in both directions and their
  rank behind the context and policy checks, a last transmitted PN above 2^32-1, the
  threshold compared on 64 bits, a received PN of 2^32-1 setting next PN to 2^32 and the
  replays that follow, the replay sum that does not wrap); every frame of
  ``dv/tests/cases/macsec_vectors.txt``.
* Extended packet numbers, directed (``tb_model_xpn.svh``): the IV ({SSCI, PN}) XOR salt
  against a value worked out by hand in the bench, and frames protected by the GCM model
  under IVs that the bench builds itself from byte strings, so an IV without the salt, the
  SSCI or a PN byte fails; PN recovery with LPN just below and just above a multiple of
  2^32, SecTAG PN bit 31 set and clear, window 0, a window of 2^32-1, next PN below and
  equal to the window, a SecTAG PN of 0 recovered as 2^32, a recovered PN below LPN (a
  replay, and verified with replay protection off), a sender on the old high half (the ICV
  fails), a sequence of frames across 2^32 with late frames inside the window, and next PN
  saturating at 2^64-1; frame order: a frame after one that moves LPN across a multiple of
  2^31 recovers from the new LPN, after a forged one from the old LPN; the receive PN
  exhaustion RX_EXH set by a good frame with PN 2^64-1 (not by a forged one nor one refused
  before the crypto), then REPLAY for every frame with replay protection on for windows 0,
  1 and 2^32-1 and a next PN written lower, frames verified by their ICV with it off (next
  PN kept), transmit unaffected, the receive PN_INVALID rule ranked above it;
  each expected PN, LPN, status, next PN and RX_EXH is written in the bench with the rule
  worked out beside it. The receive rule for sideband PN[63:32] and its rank
  behind the context and policy checks and above the replay check; transmit PNs above
  2^32, the 64-bit compare with the last transmitted PN, PN 0, PNs 2^64-2 and 2^64-1 then
  exhaustion, the threshold 2^33; a 32-bit PN context with a salt word gives the annex C
  frame, an XPN context ignores the SCI.
* Extended packet numbers against scapy: every frame of
  ``dv/tests/cases/macsec_xpn_vectors.txt`` (``+macsec_xpn_vectors=<path>``; scapy's MACsec
  layer with an XPN secure association, ``dv/tests/gen_macsec.py``): status, egress, the
  PN of the IV (the recovered PN on receive) and the IV built by the bench from the line's
  SSCI, PN and salt, the ICV, the PN state after the frame and the PN event; a transmitted
  frame that passes is received back with its SecTAG PN only (the model recovers the PN),
  and a received frame that passes is transmitted again under its recovered PN, each
  giving the line's other frame. A missing file, an unparsed line or a file without frames
  fails.
* The XPN checks were shown to fail on faults planted in a scratch copy of the model, one
  at a time: the salt or the SSCI left out of the IV, the + 1 of the recovery left out or
  taken on the wrong bit of x, the recovery made by a full compare of the low halves, no
  saturation of next PN, no receive check of PN[63:32], no floor of LPN at 0, the window
  left out of LPN, PN 0 allowed on transmit, the sideband PN instead of the recovered PN in
  the IV, the replay check or the next-PN update, and the XPN IV taken by a 32-bit PN
  context that has a salt word.

Build and run from the repository root::

   verilator --binary --timing -f dv/model/test/model_test.f --top-module tb_model \
     -Mdir build/model/obj -o tb_model
   build/model/obj/tb_model

Independent vectors
-------------------

``dv/tests/gen_vectors.py`` writes ``dv/tests/cases/gcm_vectors.txt``: 200 jobs fixed by a
seed, all three key sizes, every IV length 1..64, AAD and payload 0..600 bytes with nine jobs
up to 9 KiB, empty and GMAC-only jobs, AAD and payload lengths around block boundaries, and
every tag length. Vectors with IVs of 8 bytes or more come from the Python cryptography
package's AESGCM and are cross-checked with OpenSSL's libcrypto; IVs under 8 bytes (which
AESGCM refuses) come from OpenSSL through ctypes (``EVP_aes_*_gcm`` with
``EVP_CTRL_GCM_SET_IVLEN``). Every vector is decrypted by OpenSSL. One vector a line:
``key_size key iv aad pt ct tag`` in hexadecimal, ``-`` for an empty string; the header says
so. Rerun::

   python3 -m venv build/venv && build/venv/bin/pip install cryptography
   build/venv/bin/python dv/tests/gen_vectors.py            # writes the file
   build/venv/bin/python dv/tests/gen_vectors.py --check    # compares with the file

``dv/tests/gen_xts.py`` writes ``dv/tests/cases/xts_vectors.txt``: XTS-AES-128 and
XTS-AES-256 of IEEE Std 1619-2018 by the Python cryptography package (``algorithms.AES``
with ``modes.XTS``), 113 jobs fixed by a seed, each data unit encrypted alone with its own
tweak value (the job's tweak + *u*, 128-bit little-endian) and decrypted again by the
package: one unit of every length 16 .. 47 under each key size, one unit per residue
modulo 16 up to 4 KiB, 9,215 and 9,216 bytes, jobs of 512-byte units (every residue modulo
16, a short last unit, stealing in the last unit) and of 4 KiB units up to 9 KiB, with
tweak values whose increments carry across bytes and words and 2^128 - 1. One vector a
line: ``name key_bits key1 key2 tweak du_size pt ct``; the header says so. Rerun with the
virtual environment below: ``build/venv/bin/python dv/tests/gen_xts.py`` writes the file,
``--check`` compares it. ``dv/tests/fixtures/xts_ieee1619.txt`` is typed in from IEEE Std
1619-2018, annex B (``name key_bits key1 key2 tweak pt ct``); when it was typed in, its
ciphertexts were compared once with the package's XTS (every vector but vector 1, whose
equal keys the package refuses), which gave the same bytes; that comparison is not a
committed check.

``dv/tests/gen_cmac.py`` writes ``dv/tests/cases/cmac_vectors.txt``: AES-CMAC MACs of NIST
SP 800-38B by the Python cryptography package (``cmac.CMAC`` with ``algorithms.AES``, each
checked by ``CMAC.verify``), fixed by a seed: every residue of the message length modulo 16
under AES-128, -192 and -256 (zero to four whole blocks before the last), the empty message
under each key size with MACs of 4, 8 and 16 bytes, 48 random lengths of 1 to 600 bytes,
and eight long messages of 1,023 to 9,216 bytes; every MAC length 4 .. 16 in turn (the
first TAG_LEN bytes of the MAC); and verify fail cases made from two pass cases in three:
the MAC with one bit flipped, or the message with one bit flipped under the MAC of the
original (the generator checks that each differs from the true MAC). One case a line:
``name key_bits key msg mac result``; the header says so. ``dv/tests/fixtures/
cmac_sp800_38b.txt`` holds the twelve examples of SP 800-38B, appendix D, typed in (not
generated). Rerun from the repository root with the same virtual environment:
``build/venv/bin/python dv/tests/gen_cmac.py`` writes the file, ``--check`` compares it.
The top-level CMAC tests (``top_cmac``) use both files.

``dv/tests/gen_keywrap.py`` writes ``dv/tests/cases/keywrap_vectors.txt``: key wraps of
NIST SP 800-38F by the Python cryptography package (``aes_key_wrap``,
``aes_key_wrap_with_padding``, each unwrapped again by ``aes_key_unwrap`` and
``aes_key_unwrap_with_padding``), fixed by a seed: KW and KWP under AES-128, -192 and -256
KEKs of 128-, 192- and 256-bit keys and of Key1 || Key2 of XTS-AES-256 (512 bits), KWP of a
key with its 96-bit salt for extended packet numbers (128+96, 192+96 and 256+96 bits; KW
takes only whole semiblocks; the 192+96 cases, with a bit flipped in each semiblock of the
first, come from a second seed after every other case, so that adding them kept the other
lines) and of short plaintexts of 1, 7, 8, 9 and 15 bytes, three seeds each
(one for the short ones); and corrupted blobs that the package must refuse, or the generator
stops: one bit flipped in each semiblock, blobs cut by 8 and by 1 byte or lengthened by 8,
KW blobs of two semiblocks and of none, another KEK, the other mode, and KWP blobs with a
non-zero padding byte, a length indicator too long, 8 below the padded length or zero, the
plaintext followed by 8 more zero bytes under its own length (and a zero length over eight
zero bytes in one semiblock), which only the range check of the length indicator refuses,
and a wrong ICV2 (built with W over the package's AES, its W checked against
``aes_key_wrap`` on every genuine KW vector). One case a line: ``name mode kek_bits kek blob result
plaintext``; the header says so. Rerun from the repository root with the same virtual environment:
``build/venv/bin/python dv/tests/gen_keywrap.py`` writes the file, ``--check`` compares it. The
top-level key-import tests (``top_import``, ``top_import_fail``) use the same file.

Lint
----

The model and its bench are clean under ``verilator --lint-only -Wall`` with two warning
classes off, and under ``slang`` with no warning:

* ``-Wno-UNUSEDSIGNAL``: the model's result properties are read by the testbenches that use
  the classes, which Verilator's analysis of one file list does not see, and records such as
  ``desc_t`` are passed whole while a function reads a few fields.
* ``-Wno-UNUSEDPARAM``: the model imports ``jice_pkg`` and uses a few of its constants.

Limits
------

* Untimed: no cycle, ordering between queues, WRR, prefetch, interrupt coalescing, ring
  index or key-install timing. Which output bytes a failed job wrote before it ended depends
  on timing; the model gives the set that may be written, not which.
* One injected error per job; a write error is given by phase, not by burst, so BYTES is a
  range.
* The context is given per job: key rotation, zeroize and the drain interlock are the
  bench's to sequence.
* Inline: no SecTAG parsing (the sideband gives the lengths); the frame is the byte string
  of one frame; the bench gives each frame the context state that the frames before it in
  arrival order leave.
