AES-XTS: tweak chains and ciphertext stealing
=============================================

Built in RTL (zonal-gateway, ``XTS_EN`` = 1): the chain unit's part, "Tweak chains" below
(``rtl/fmt/jice_fmt_chain_xts.sv`` and its hooks in ``jice_fmt_chain``); the formatter's
job side: the intake's key choice, the J0 stage's XTS open, the token generator's XTS
states (``jice_fmt_la_xts``) and the wiring of ``xopen_*``, ``xtw_*`` and ``xrel_*`` inside
``jice_fmt``; the route stage's part ("Route stage for XTS tokens" below); the context
store's XTS install and Key1 = Key2 refusal and the scheduler's XTS descriptor checks
(:doc:`ctx`, :doc:`sched`); the ``jice_top`` parameter ``XTS_EN`` and the driver's
``jice_xts_post`` (:doc:`../integration`). "As built" notes where the RTL differs in
detail. Tested through ``jice_top`` by ``top_xts``, ``top_xts_err``, ``top_xts_key``,
``top_xts_dispatch``, the ``top_perf_xts_*`` targets and the XTS jobs of ``top_random`` and
``top_accept``, and in the chain unit bench by ``chain_xts``, ``chain_xts_rel``,
``chain_xts_carry`` and ``chain_xts_cts`` (:doc:`../verification`).

AES-XTS jobs (descriptor ALG 2, ``ALG_XTS``) encrypt or decrypt a payload of one or more
data units with XTS-AES-128 or XTS-AES-256 as IEEE Std 1619-2018, "IEEE Standard for
Cryptographic Protection of Data on Block-Oriented Storage Devices", defines them
(XTS-AES encryption of a data unit, section 5.3; decryption, section 5.4; multiplication
by the primitive element alpha, section 5.2; the key as Key1 || Key2 and the tweak value as
a little-endian byte array, sections 5.1 and 5.3.1). The configuration parameter
``XTS_EN`` builds it (zonal-gateway 1; body-controller 0, which ends an XTS descriptor with
``DESC_MALFORMED``). Descriptor fields: :doc:`../formats`, "XTS descriptor (ALG 2)".

An XTS job is a look-aside job of the token generator (``jice_fmt_la``) like a GCM job: its
payload comes through the in-order field stream, one TEXT token per block at one block per
cycle, and its output goes through the look-aside output buffer in job order. The chain
unit (:doc:`chain`) computes the tweaks T = E(Key2, i) of its data units through the return
path, ahead of the data, and returns the output block that ciphertext stealing needs.

.. contents::
   :local:

What an XTS job does
--------------------

Notation: the payload of ``PLDLEN`` bytes is cut into data units of *U* bytes (``DU_SIZE``:
512, 4,096, or the whole payload as one unit); unit *u* = 0, 1, .. has the tweak value
i_u = i_0 + *u* modulo 2^128, i_0 being the descriptor's 16-byte tweak (IV field, bytes
24..39, byte 24 the least significant byte of the value: the standard's little-endian byte
array, which is also the AES input's byte order, byte 24 in bits [127:120] of the block).
Only the last unit may be shorter than *U* or not a multiple of 16 bytes; every unit has at
least 16 bytes.

Per unit *u* with blocks P_0 .. P_(m-1) (full) and P_m (b bytes, 0 <= b < 16):

1. T_0 = E(Key2, i_u) (forward cipher, Key2); T_(j+1) = T_j (x) alpha.
2. Each full block j (but the last one when b > 0): encryption C_j = E(Key1, P_j XOR T_j)
   XOR T_j; decryption P_j = D(Key1, C_j XOR T_j) XOR T_j (inverse cipher with Key1's
   inverse-cipher key).
3. Ciphertext stealing when b > 0 (sections 5.3.2 and 5.4.2). Encryption: CC =
   E(Key1, P_(m-1) XOR T_(m-1)) XOR T_(m-1); C_m = the first b bytes of CC; PP = P_m ||
   (the last 16 - b bytes of CC); C_(m-1) = E(Key1, PP XOR T_m) XOR T_m. Decryption, the
   two tweaks swapped: PP = D(Key1, C_(m-1) XOR T_m) XOR T_m; P_m = the first b bytes of
   PP; CC = C_m || (the last 16 - b bytes of PP); P_(m-1) = D(Key1, CC XOR T_(m-1)) XOR
   T_(m-1). Output order (the standard's): block m-1 (16 bytes), then the b bytes of block
   m.

Multiplication by alpha (section 5.2), in internal block order (byte *k* of the 16-byte
value in bits [127-8k -: 8], byte 0 the least significant): for each byte *k*, new byte *k*
= (byte *k* << 1) | (byte *k*-1 >> 7) for *k* = 1 .. 15, and new byte 0 = (byte 0 << 1)
XOR (byte 15 bit 7 ? 8'h87 : 8'h00). One level of wiring and an 8-bit XOR, in the cycle
of each TEXT token (``xts_alpha`` in ``jice_fmt_pkg``).

Tweak value increment: i_(u+1) = i_u + 1 modulo 2^128 on the little-endian value: word 0 =
bytes 0..3 (byte 0 its low byte), word *k* = bytes 4k .. 4k+3. In internal block order
word 0 is {bits [103:96], [111:104], [119:112], [127:120]}, and so on.

Where each step is done:

=========================  ==============================================================
Step                       Place
=========================  ==============================================================
T_0 = E(Key2, i_u)         chain unit: one tweak token per unit through the return path,
                           up to ``XTW_DEPTH`` units ahead, into the job's tweak buffer
i_(u+1) = i_u + 1          chain unit, ``ctwk[c]``, four 32-bit steps with registered
                           carries
T_j (x) alpha              token generator, ``tw_q``, one step per TEXT token
P XOR T_j, output XOR T_j  token generator (AES input block); route stage (the
                           companion's ``data`` = T_j XOR-ed into the AES output)
stealing                   token generator, with the last full block's output returned
                           through the chain unit into the job's tweak buffer
=========================  ==============================================================

Keys and context
----------------

An XTS context (usage ``USE_XTS``) holds Key1 in its key record with Key1's inverse-cipher
key in the ``ikey`` array, and Key2 in the H-power word (bits [255:0], the layout of a key:
Key2 byte 0 in bits [255:248]; XTS-AES-128 in [255:128]) (:doc:`ctx`, "Next release:
usage, inverse-cipher key and key import"). Key2 has the key size of Key1. The formatter
keeps, for an XTS job, ``fmt_ctx_t.key`` = Key1 (encryption) or Key1's inverse-cipher key
(decryption) and ``fmt_ctx_t.aux`` = Key2 from ``ctx_rsp_t.hpow[255:0]`` (:doc:`fmt`,
"Next release: CMAC and XTS jobs"). ``XTS_EN`` needs ``GHASH_LANES`` >= 2 (the H-power word
must hold 256 bits; checked at elaboration).

Tweak chains
------------

Every XTS job that reaches the J0 stage with ``ST_OK`` and its policy passed takes one chain
of the chain unit, an *XTS chain*, and one of the chain unit's ``XTW_BUFS`` = 2 tweak
buffers, each ``XTW_DEPTH`` = 4 words of 128 bits (flops). The chain is opened by the J0
stage (``jice_fmt_iv``) as soon as the job is in it, over the XTS open port (a second open
port; when the token generator opens a chain in the same cycle, the token generator goes
first and the J0 stage waits a cycle), so the job's first tweak is computed while the job
ahead of it streams. At most two XTS chains are open: that of the current job and that of
the job in the J0 stage.

``xopen_t`` (``jice_fmt_pkg``): ``slot``, ``key`` (Key2, 256), ``key_size``, ``tweak``
(i_0, 128, internal block order), ``nunits`` (16 bits: the number of units, 1 .. 32,768);
the chain unit answers with the chain index and the buffer index (``xopen_chain_o``,
``xopen_buf_o``, flops, valid with ``xopen_ready_o``: a chain and a buffer are free).

Number of units: ``DU_SIZE`` whole: 1; 512 B: ``PLDLEN`` >> 9, plus 1 when ``PLDLEN[8:0]``
is not zero; 4 KiB: ``PLDLEN`` >> 12, plus 1 when ``PLDLEN[11:0]`` is not zero (computed in
the J0 stage, registered; no divide).

XTS chain fields (chain table, :doc:`chain`): ``alg`` = ``ALG_XTS``, ``aes_dir`` =
``AES_FWD``, ``ckey[c]`` = Key2, ``ctwk[c]`` = the next tweak value to encrypt (i_0 at the
open), ``cnt`` = tweak tokens still to issue (``nunits`` at the open), ``xbuf`` (1 bit: the
buffer), ``tok_out`` (3 bits for XTS chains: tweak tokens in flight), ``inc`` (2 bits: the
word of ``ctwk[c]`` that the increment works on; 0 when idle).

Issue of tweak tokens:

* An XTS chain is ready when ``cnt`` > 0, the increment is idle, and ``tok_out`` + the
  words held in its buffer is below ``XTW_DEPTH``. It is pushed into the ready FIFO
  (:doc:`chain`, "Issue path") like every ready chain, at most once at a time.
* Token: block = ``ctwk[c]``, key = ``ckey[c]``, ``AES_FWD``, ``comp.ret`` = 1,
  ``comp.chain`` = *c*, ``comp.data`` = 0, no credit (it writes no output entry).
  ``tok_out`` rises, ``cnt`` falls.
* Increment of ``ctwk[c]`` after each issue: word 0 plus one in the next cycle; when it
  carries, word 1 plus one in the cycle after, and so on: one cycle normally, at most four.
  The chain is not ready while the increment runs.
* Return (*a+L+2*): the block T = E(Key2, i_u) is written into the chain's tweak buffer
  (its write pointer); ``tok_out`` falls. Returns of one chain come in issue order (one
  AES), so the buffer holds the units' tweaks in unit order.

So up to four tweaks of a job are in flight or waiting, and the next ones are issued as the
token generator takes them: at the start of each unit the generator pops T_0 of the unit,
and the chain issues the tweak of the unit four ahead.

As built (``jice_fmt_chain_xts``): the XTS fields ``cnt``, ``xbuf``, ``inc`` and the tweak
value ``ctwk`` are registers of the tweak buffer that the chain holds (one XTS chain per
buffer), not per-chain arrays; the chain table keeps ``ckey[c]`` (Key2), the key size,
``tok_out`` and the state (:doc:`chain`, "Chain table"). The J0 stage's open gets the
highest free chain (the token generator's gets the lowest) and the lower free buffer. The
chain is in ``RUN`` from the open; the ready condition is read from flops, and a ready
chain is pushed into the ready FIFO through the chain unit's lowest-priority push (after a
return, a fold and an import's first step): with nothing else pushing, a pop in cycle *s*
gives the push in *s+1* and the token in the formatter output register in *s+2*, as the
cycle table below. The increment runs in the cycles after the token is taken: word 0 in
the first, each carry (word all ones) into the next word in the one after; a carry out of
word 3 wraps the value to 0. The buffer is a shift FIFO of flops: ``xtw_o[x]`` is word 0,
a pop shifts the words down and zeroes the top word, a return is written at the first
free word after that cycle's pop, and a pop and a return may come in the same cycle. The
return register's cycle writes the buffer, so ``xtw_valid_o`` rises in the next cycle
(*a+L+3*). The tweak token carries ``comp.dir`` = ``DIR_ENC`` (``xopen_t`` has no
direction; the return path does not use it).

As built, release rule: the chain unit does not see the token generator's XC1 token; a
return of the chain with no tweak token in flight is the stealing return (written into the
buffer while the chain runs), and a released chain is freed once its own tweak tokens
have returned. The token generator therefore releases a job whose stealing return is due
only once that return is in the buffer (``xtw_valid_o[xbuf]``), also after an abort or a
read error in XC2 ("Token generator: XTS states"): the return then comes into the buffer
and is dropped by the release, as specified. A stealing return after the release would
reach a freed chain, possibly reopened: the chain unit's assertions catch it for a free
chain or for a running XTS chain that still has tweak tokens due, not for a chain
reopened by another job with tokens in flight.

Tweak port to the token generator (``xtw_*``): per buffer *x*, ``xtw_valid_o[x]``
(its head holds a word), ``xtw_o[x]`` (the head word, flops), ``xtw_pop_i[x]`` (the
generator takes the head; the word is zeroed as it is popped); the generator reads the
buffer its current job was given (``xbuf`` in the current-job registers). ``xrel_i`` with
``xrel_buf_i``: the generator releases the job's chain (its end, an error or an abort).

As built on the J0 stage's side (``jice_fmt_iv``): the job waits in a state ``S_XOPEN``
from its entry until the open; the ``xopen_t`` record is a register loaded at the entry
(``nunits`` by the shifts and carry-in above) and Key2 in it is cleared at the open.
``xopen_valid`` is the open itself: it is high only in a cycle with ``xopen_ready`` and no
``copen_valid`` of the token generator, so the chain unit takes it in that cycle
(``xopen_valid`` only with ``xopen_ready``). The chain index and buffer go from
``xopen_chain_o`` and ``xopen_buf_o`` into the prepared record (``xchain``, ``xbuf``),
which also carries ``du_size``.

End of an XTS chain: on ``xrel`` the chain stops issuing, enters ``ENDW`` until
``tok_out`` = 0 (returns that still come are dropped), zeroes its buffer, ``ckey[c]`` and
``ctwk[c]``, and is ``FREE``; the buffer is free with it. An XTS chain gives no result
(``cres``) and is not ended by ``abort_slot`` or by a zeroize kill: the token generator
ends the job (abort) and releases the chain; a zeroize of an XTS context waits for the XTS
jobs in flight as it waits for GCM jobs (:doc:`ctx`, drain interlock), and jobs dispatched
after it end with ``CTX_INVALID`` at dispatch.

Token generator: XTS states
---------------------------

An XTS job's current-job registers hold Key1 (or its inverse-cipher key), the key size,
the direction, ``xbuf``, the chain index, the unit size, ``PLDLEN``, and:

=========  ======  ========================================================================
Register   Width   Meaning
=========  ======  ========================================================================
``tw_q``   128     T_j of the next block
``ublk``   8       blocks left in the current unit (no use with ``DU_SIZE`` whole)
``xrem``   20      payload items still to take
``cts``    1       ``PLDLEN[3:0]`` not zero: the last unit ends with a stolen block
``tw2_q``  128     stealing: the tweak of the stolen block (T_m on encryption, T_(m-1) on
                   decryption)
``pm_q``   128     stealing: the partial item P_m (or C_m), then the tail bytes; ``nb`` (5
                   bits) its byte count b
=========  ======  ========================================================================

States (added to the table of :doc:`fmt`, "Token generator"):

=========  ==================================================================================
State      Action
=========  ==================================================================================
XT0        waits for ``xtw_valid_o[xbuf]``; pops T_0 of unit 0 into ``tw_q``; then XDATA
           (no token in this cycle; the tweak was computed during the job ahead, so the
           wait is zero cycles at full rate)
XDATA      one XTS TEXT token per head payload item: block = item XOR ``tw_q``, key = the
           job's key, ``aes_dir`` = ``AES_FWD`` (encryption) or ``AES_INV`` (decryption),
           ``comp.kind`` = TEXT, ``comp.xts`` = 1, ``comp.data`` = ``tw_q``, ``nbytes`` =
           16, a look-aside credit; ``tw_q`` <= alpha(``tw_q``). At the unit's last block
           (``ublk`` = 1, not the payload's last) ``tw_q`` <= the popped T_0 of the next
           unit instead: the token issues only when ``xtw_valid_o[xbuf]`` is high. When the
           head item is the last full block and ``cts`` is set (``xrem`` = 2): XC1. After the
           payload's last item without stealing: XEND.
XC1        the last full block as a return token: block = item XOR T1, ``comp.ret`` = 1,
           ``comp.xts`` = 1, ``comp.chain`` = the job's chain, ``comp.data`` = T1, no
           credit; where encryption T1 = ``tw_q`` (T_(m-1)) and ``tw2_q`` <= alpha(``tw_q``)
           (T_m), decryption T1 = alpha(``tw_q``) (T_m) and ``tw2_q`` <= ``tw_q``
           (T_(m-1)). Then XC2.
XC2        takes the partial item (the head, ``nbytes`` = b) into ``pm_q`` (no token); then
           waits for the return: ``xtw_valid_o[xbuf]`` with the returned block R (CC on
           encryption, PP on decryption; the route stage has XOR-ed T1 into it). Then XC3.
XC3        the stolen block: pops R; block = ((``pm_q`` AND mask_b) OR (R AND NOT mask_b))
           XOR ``tw2_q``, ``comp.kind`` = TEXT, ``comp.xts`` = 1, ``comp.data`` =
           ``tw2_q``, ``nbytes`` = 16, a credit; ``pm_q`` <= R AND mask_b (the first b
           bytes: C_m on encryption, P_m on decryption); mask_b keeps bytes 0 .. b-1.
           Then XC4.
XC4        the tail token: ``comp.kind`` = FILL, ``comp.xts`` = 1, ``comp.data`` =
           ``pm_q``, ``nbytes`` = b, no cipher, a credit: the route stage writes the b bytes
           into the output buffer. Then XEND.
XEND       the XTS end marker: ``comp.kind`` = FILL, ``comp.last`` = 1, ``comp.sres`` = 1,
           ``comp.data[7:0]`` = the job's status (``ST_OK``), ``[11:8]`` the phase, a
           credit; ``xrel`` pulses; ``tw_q``, ``tw2_q``, ``pm_q`` and the key are zeroed;
           the job ends.
=========  ==================================================================================

A read error item or an abort (``abort_slot`` for the job's slot) in XT0, XDATA, XC1 or XC2
ends the job with the XTS end marker carrying the error's status and phase (``ST_ABORTED``,
``PH_NONE`` for an abort), then drops the job's remaining items as in state DROP; a return
still due for XC1 comes into the buffer and is dropped by the chain's release. In XC3, XC4
and XEND the payload has been read completely and the job finishes (past the point of
abort, as a GCM job after its LEN token). An XTS job that fails at dispatch or by its
policy opens no chain and ends with its NULL token like every NULL job. XTS tokens are not
GHASH-bound: an XTS job has no ``comp.first`` token, and the GHASH spacing tracker takes
its end marker as no job's last token (:doc:`fmt`, "GHASH spacing rule").

As built (``jice_fmt_la_xts``, instantiated by ``jice_fmt_la`` with ``XTS_EN``; ``jice_fmt_la``
runs it in its state ``LA_XTS`` and keeps the job's key, ``items_due``, the drop after an
abort and the job end as for every job):

* ``xrem`` holds the *full-block* items still to take (``PLDLEN`` >> 4 at the job's start,
  no add), so the specification's ``xrem`` is this count plus ``cts``: XDATA goes to XC1
  after the token with ``xrem`` = 2 and ``cts`` (XT0 goes straight to XC1 when ``xrem`` =
  1 and ``cts``, a last unit of 17 .. 31 bytes), to XEND after the token with ``xrem`` = 1
  without ``cts``.
* ``ublk`` is 9 bits (a 4 KiB unit has 256 blocks), loaded with 32 or 256 at each T_0
  pop; a unit boundary is ``ublk`` = 1 with ``DU_SIZE`` not whole and ``xrem`` not 1.
* b (``nb``, 5 bits) and mask_b (128 bits) are registered at the job's start from
  ``PLDLEN[3:0]``.
* XC2 takes the partial item and goes to XC3; XC3 waits there for
  ``xtw_valid_o[xbuf]`` (the return R) and issues the stolen block in the cycle it is seen,
  the timing of the cycle table. An abort while XC3 waits is ignored, as specified.
* A read error item at the head in XT0 also ends the job at once (no wait for T_0);
  with an abort and an error item in one cycle the abort wins, and the error item is then
  dropped with the job's remaining items.
* In XC2 an abort or a read error item ends the job only once the stealing return is at
  the head of the buffer (``xtw_valid_o[xbuf]``): the end marker and ``xrel`` wait for it,
  which is the chain unit's release rule ("Tweak chains", as built); the release then
  drops the return. The end marker of an abort waits for the return's round trip at
  most (about *L* + 3 cycles after XC1), and it still carries ``ST_ABORTED``, ``PH_NONE``
  (or the error item's status and phase). Asserted: no ``xrel`` in XC2 without the return
  at the head.
* The return token of XC1 has ``comp.kind`` = TEXT; the tail token (XC4) and the end marker
  carry no key and ``AES_FWD``; the end marker has ``comp.xts`` = 0 and ``nbytes`` = 0.
  XTS TEXT, return and stolen-block tokens carry ``aes_dir`` = ``AES_INV`` on decryption;
  the formatter's arbiter forces ``AES_FWD`` only on inline and HKEY tokens.
* ``xrel`` pulses with every end marker (normal, error, abort), with ``xrel_buf`` = the
  job's buffer; ``tw_q``, ``tw2_q`` and ``pm_q`` are zeroed in that cycle, the key by
  ``jice_fmt_la`` when the job ends or enters its drop.

Route stage for XTS tokens (:doc:`route`, "Next release: return path"; built): an XTS
TEXT token's output is AES output XOR ``comp.data`` (T_j), 16 bytes, to the look-aside
output buffer, nothing to GHASH; the XC1 return token's returned block is AES output XOR
``comp.data``; the tail token writes ``comp.data`` masked to ``nbytes``; the end marker
writes a job-end marker with ``sres`` = 1 (its data: status and phase, bits [11:0], the
rest zero), whose end record the output sequencer emits at once with the marker's status
and phase, ``nbytes`` 0 and ``data`` 0 (no tag unit result, no tag write: the write DMA's
packer writes a tag only with ``nbytes`` above 0). The route side of "Assertions" below is
built in ``jice_route`` (``xts_no_gh_a``, ``sres_kind_a``, with ``xts_kind_a``,
``xts_flags_a``, ``xts_text_bytes_a`` and ``xts_tail_bytes_a``), with the cover points
``xts_text_c`` (an XTS TEXT token's output), ``xts_ret_c`` (the XC1 return with T1),
``xts_tail_c`` (a tail) and ``sres_c`` (an XTS end marker written), and ``sres_out_c`` of
``jice_outseq`` (its end record emitted); they are not yet in the coverage plan.

Tweak pipeline cycle table
--------------------------

Unit *u* of 512 bytes (32 blocks) streaming at one block per cycle, the unrolled AES,
*L* = 57, no inline token or HKEY request; *s* = the cycle the generator pops T_0 of unit
*u*:

===============  ==============================  ==========================================
Cycle            Where                           What
===============  ==============================  ==========================================
*s*              token generator                 T_0 of unit *u* popped; a buffer word
                                                 free: the chain is ready for the tweak of
                                                 unit *u* + 4
*s+1*            chain unit                      chain pushed into the ready FIFO
*s+2*            token arbiter (input 3)         tweak token of unit *u* + 4 into the
                                                 formatter output register; the look-aside
                                                 TEXT token of that cycle waits one cycle
*s+3*            AES input                       tweak token accepted; ``ctwk`` word 0
                                                 incremented
*s+3+L+1*        route stage output              ``ret_o`` = {c, T}
*s+3+L+2*        chain return register           T written into the tweak buffer (unit
                                                 *u* + 4 is needed at about *s* + 4 x 33)
*s+33*           token generator                 T_0 of unit *u* + 1 popped (it was
                                                 returned about 100 cycles earlier)
===============  ==============================  ==========================================

So a unit's tweak is in the buffer about 4 x 33 - 62 = 70 cycles before the generator needs
it, and units follow each other without a bubble; the one cycle that each tweak token takes
from the look-aside candidate is the only cost (33 token cycles per 32 output beats). With
4 KiB units the margin is larger. The first tweak of a job: the J0 stage opens the chain
when the job enters it, which is when the job ahead becomes current; the tweak returns
*L* + 6 cycles later, within the job ahead's stream when that job is at least 64 blocks
long. Jobs shorter than that, back to back, wait for their first tweak in XT0.

Ciphertext stealing cycle table
-------------------------------

Encryption or decryption of a last unit with b > 0, the item of block m-1 at the head at
cycle *t*, the partial item behind it, no other token in the arbiter:

=============  ============================  ===================================================
Cycle          Where                         What
=============  ============================  ===================================================
*t*            token generator, XC1          return token of block m-1 into the output
                                             register
*t+1*          AES input; XC2                accepted; the partial item taken into ``pm_q``
*t+L+1*        AES output                    CC (or PP) before the XOR
*t+L+2*        route stage output            ``ret_o`` = {c, AES output XOR T1}
*t+L+3*        chain return register         R written into the job's tweak buffer
*t+L+4*        token generator, XC3          ``xtw_valid_o[xbuf]`` seen; stolen token formed
                                             into the output register
*t+L+5*        AES input; XC4                stolen token accepted; tail token into the
                                             output register
*t+L+6*        XEND                          end marker into the output register
=============  ============================  ===================================================

The same job without stealing (``PLDLEN`` 4,096 against 4,095) issues its last block at
*t* + 1 and its end marker at *t* + 2; with stealing the end marker is issued at
*t* + *L* + 6, so the job's last output entries and its end record reach the write DMA
*L* + 4 = 61 cycles later, and the completion as much later: both jobs write the same
number of beats in the same bursts (the 15-byte tail is the last beat's strobes). Target:
at most *L* + 8 = 65 cycles added.

Budget at zonal-gateway
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Target (make target)
     - Limit
     - Budget
   * - XTS-AES-256, 4 KiB jobs of 512-byte data units, encryption
       (``make test CONFIG=zonal-gateway TESTS='^top_perf_xts_4k_enc$'``) and decryption
       (``TESTS='^top_perf_xts_4k_dec$'``)
     - at least 0.92 output beats per cycle each
     - tokens per job: 256 XTS TEXT, 8 tweak tokens (chain candidate, ahead of the
       look-aside candidate), 1 end marker: 265 cycles for 256 output beats, 0.966 when
       nothing else waits. Reads: 4 descriptor and 256 payload beats per job, 260 R beats
       per 265 cycles (98 %): the R channel and the read IDs are as for 4 KiB GCM jobs
       (``top_perf_la_4k`` measured 0.974 on release 1.0, 262 R beats per 260 tokens); the
       field
       ring of 256 beats covers the read latency. Credits: 64 output-buffer entries
       against a credit round trip of about 61 cycles, as for GCM. Job to job: the next
       job's first tweak is computed during the current job (its J0 stage), so XT0 waits
       0 cycles; the end marker needs no tag result. The inverse cipher has the forward
       cipher's latency.
   * - a job of one 4 KiB unit ending in a stolen block (``PLDLEN`` 4,095, ``DU_SIZE``
       4 KiB) against the same job without stealing (``PLDLEN`` 4,096), doorbell to
       completion, each direction (``TESTS='^top_perf_xts_cts$'``)
     - at most *L* + 8 = 65 cycles more
     - *L* + 4 = 61 cycles ("Ciphertext stealing cycle table"), 4 cycles of margin
   * - the GCM targets with XTS built in (``TESTS='^top_perf_la_64b$'`` and
       ``TESTS='^top_perf_la_4k$'`` at zonal-gateway, which has ``XTS_EN`` = 1)
     - the GCM targets
     - a GCM job uses no XTS resource: no chain, no tweak token, the same tokens and the
       same reads; the added logic is the companion field's ``xts``, ``sres`` and
       ``mac`` bits and multiplexers beside the paths, not in them (the route stage's XOR
       is the one GCM TEXT uses)

Key material
------------

T_j is derived from Key2 and is key material; the tweak values i_u are not. Rows for
:doc:`ctx`, "Key material outside the context store":

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Structure (unit)
     - Holds
     - Cleared
   * - formatter response FIFO ``aux``, J0-stage prepared record, current-job key (fmt)
     - Key2; Key1 or its inverse-cipher key
     - at the pop; when the job is handed on or ends
   * - ``ckey[c]`` of an XTS chain, tweak buffers (fmt)
     - Key2; T_0 of units, the stealing return R
     - at the release; each word at its pop
   * - ``tw_q``, ``tw2_q``, ``pm_q`` (fmt)
     - T_j; stolen-block inputs
     - at XEND
   * - AES companion FIFO (aes)
     - T_j of recent XTS blocks (``comp.data``)
     - overwritten by later tokens; the zeroize flush writes every entry ("Zeroize and
       the companion FIFO" below)
   * - route stage data and side registers (top)
     - T_j XOR-ed outputs, R
     - flush

Zeroize and the companion FIFO: the companion FIFO has 64 entries and the flush of a
zeroize pushes ``FLUSH_TOKENS`` tokens; with ``XTS_EN`` = 1 ``FLUSH_TOKENS`` is the larger
of ``AES_UNROLLED_LAT`` and the companion FIFO depth (64 at zonal-gateway), so that every
entry is written with a flush token's companion (``data`` = 1) before the response
(:doc:`ctx`, "Next release: CMAC and XTS").

Assertions
----------

* At most ``XTW_BUFS`` XTS chains open; a buffer used by one chain at a time; ``tok_out``
  plus the buffer's words at most ``XTW_DEPTH``; no return into a full buffer; a pop only
  of a valid head.
* An XTS chain issues exactly ``nunits`` tweak tokens unless released early; no tweak
  token while the increment runs.
* The generator: one T_0 popped per unit; the XC1 return only when ``cts`` and ``xrem`` =
  2; the stolen token only after the return; XTS TEXT tokens carry ``nbytes`` = 16 and
  ``comp.data`` = the tweak XOR-ed into the block (the block XOR the item equals
  ``comp.data``).
* ``comp.xts`` tokens never GHASH-bound; ``sres`` only on a FILL with ``last``.

As built, the chain side (the first two items) in ``jice_fmt_chain_xts`` and
``jice_fmt_chain``, listed in :doc:`chain`, "Assertions" (XTS, as built): "exactly
``nunits`` unless released early" is checked as tokens issued plus ``cnt`` equal to
``nunits`` while the chain runs, with no token while ``cnt`` is zero.

As built on the generator side (``jice_fmt_la_xts``, ``jice_fmt_la``, ``jice_fmt_iv``,
``jice_fmt``): one T_0 popped per unit (the pops of a job that ends with ``ST_OK`` equal its
unit count, recomputed from ``PLDLEN`` in the assertion); a pop only of a valid head, one
per cycle, only in ``LA_XTS``; no XTS TEXT token in XT0; the return token only with ``cts``
and one full block left, without a credit; the stolen block only in XC3 with the return at
the head; TEXT and return tokens of 16 bytes whose block XOR their item is ``comp.data``,
the stolen block's block XOR its merged input is ``comp.data``; taken items are the job's
payload items, full blocks of 16 bytes, the partial one its job's last of b bytes; no
``comp.first`` on any XTS token; ``sres`` only on a FILL with ``last`` (and without
``cend``, only from the look-aside candidate, in ``jice_fmt``); ``xrel`` only with the
end marker; ``tw_q``, ``tw2_q`` and ``pm_q`` zero after it; ``AES_FWD`` on every token that
is neither a return nor an XTS token; XTS tokens only with ``XTS_EN``; the XTS open only
for an XTS job of the configuration, with ``xopen_ready`` and without ``copen_valid``, its
record stable while it waits.

Cover points
------------

* Encryption and decryption for XTS-AES-128 and -256; each ``DU_SIZE``; a payload of
  exactly one unit, of several units, and a last unit shorter than the unit size.
* Stealing with b = 1, 8 and 15, in a last unit of 17 bytes (block m-1 is the unit's first
  block) and of 4,095 bytes; each direction.
* A tweak value whose increment carries across words 0, 1 and 2, and 2^128 - 1 wrapping to 0.
* A job waiting in XT0; a unit boundary waiting for its tweak; the J0 stage waiting for a
  tweak buffer.
* A read error in XDATA and in XC2; an abort in XT0, XDATA, XC2 and (ignored) XC3.

As built, the chain side in ``jice_fmt_chain_xts``: ``c_xt_carry0``, ``c_xt_carry1``,
``c_xt_carry2`` (the increment carrying across words 0, 1 and 2), ``c_xt_wrap``
(2^128 - 1 wrapping to 0), ``c_xt_full`` (a buffer full), ``c_xt_rel_tok`` (a release
with tweak tokens in flight), ``c_xt_steal`` (the stealing return), ``c_xt_two`` (both
buffers in use); in ``jice_fmt_chain_kw``: ``c_pass_xts`` (an import of an XTS key pair
passing). The J0 stage waiting for a tweak buffer is the J0 stage's point. The
``jice_fmt_chain_xts`` points are listed in the coverage plan at zonal-gateway;
``c_pass_xts`` is not listed.

As built on the generator side: ``c_st_t0`` .. ``c_st_end`` (each XTS state reached),
``c_t0_wait``, ``c_unit_wait`` (a unit boundary waiting for its tweak), ``c_unit_next``,
``c_err_data``, ``c_err_c2``, ``c_abort_t0``, ``c_abort_data``, ``c_abort_c2``,
``c_abort_c3`` in ``jice_fmt_la_xts``; ``c_xopen_wait`` (the J0 stage waiting for a chain
or tweak buffer) and ``c_xopen_copen`` (its open deferred a cycle for the token
generator's) in ``jice_fmt_iv``.

Known limitations
-----------------

* Ciphertext stealing holds the look-aside token generator for one round trip (about 61
  cycles) at the end of such a job: jobs behind it, of any queue, wait.
* XTS jobs shorter than about 64 blocks back to back wait for their first tweak (XT0), and
  a third XTS job waits in the J0 stage while two tweak buffers are held.
* The tweak values T_j ride the AES companion FIFO (the architecture's choice for the
  output XOR), which is why the zeroize flush covers its depth with ``XTS_EN``.
* The section numbers of IEEE Std 1619-2018 cited on this page follow the clause layout of
  the standard's data-unit procedures; they are to be checked against the standard's text
  when the model is written.
* The budget's figures are estimates from the specified pipelines, not measurements.
