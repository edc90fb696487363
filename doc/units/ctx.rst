Context store, key-load port and H-power unit
=============================================

``rtl/ctx`` holds every key context of the engine: the five context arrays in single-port
SRAM, their port arbiter, the per-context valid and install-pending flops, the key-load port
of the HSM with install and zeroize, the install of key imports, and the H-power unit that
computes H = E(K, 0^128) and H^2..H^q for an install. Ports: ``jice_ctx`` in :doc:`../interfaces`;
formats: the key-load port, ``ctx_state_t`` and the context salt word (``ctx_salt_t``) in
:doc:`../formats` and ``jice_pkg``.

The section "Next release: usage, inverse-cipher key and key import" is built in RTL, with
the XTS parts built in ``jice_ctx`` with its parameter ``XTS_EN`` (default 0). The section
"Next release: CMAC and XTS" is built in RTL for CMAC (usage CMAC with ``CMAC_EN``) and for
XTS (usage XTS, Key2, ``BAD_KEY2``, the refused import and the deeper flush, with
``XTS_EN``); its "As built" paragraph says where the RTL differs and what was run. The
other sections describe the built unit.

.. contents::
   :local:

Modules
-------

=====================  =====================================================================
Module                 Function
=====================  =====================================================================
``jice_ctx``           unit top: connects the three modules below; cross-module assertions
``jice_ctx_store``     key, inverse-cipher key, H-power, state and salt arrays
                       (``jice_ram_1p``), registered port
                       arbiter, read pipeline of the formatter and the inline unit,
                       internal operation sequencer (read-modify-write of the state word,
                       inline PN updates), APB attribute front end
``jice_ctx_keyport``   key-load command sequencer, request checks, valid and hold flops,
                       drain interlock, zeroize walk, key-material sequence (store scrub,
                       AES flush, GHASH scrub), reset initialization, responses, import
                       reservation and install, zeroize kill
``jice_ctx_hpow``      HKEY and flush tokens towards the formatter's token arbiter, H and
                       inverse-cipher key capture, H^2..H^q through the GHASH multiplier
                       side port
=====================  =====================================================================

Arrays
------

All five arrays share one index (the context) and one address bus; each is its own
``jice_ram_1p`` because the ASAP7 macros have no write mask and the arrays are written
separately (the key, state and salt words of an install in the same cycle, the H-power
and inverse-cipher key words later).

==========  ====================  ============================================================
Array       Word                  Content
==========  ====================  ============================================================
key         256 bits              key bytes from bit 255 down; bits beyond the key size are
                                  stored as zero
ikey        256 bits              the key's inverse-cipher key ("Inverse-cipher key"
                                  below), placed like the key; zero after a zeroize
hpow        LANES x 128 bits      H^1 at [127:0], H^(k+1) at [128k +: 128]
state       312 bits              ``ctx_state_t`` (a 320-bit word, :doc:`../formats`,
                                  "Context state word") without its 8 reserved bits:
                                  attributes (SCI, 64-bit TX PN, PN threshold and RX next
                                  PN, replay window, replay enable), key size, policy,
                                  has_key, xpn, rx_exh, usage; the reserved bits are not
                                  stored and read as zero
salt        128 bits              ``ctx_salt_t`` (the context salt word, :doc:`../formats`):
                                  SSCI at [127:96], salt at [95:0] of a context with
                                  extended packet numbers; zero for a context without them
                                  (state.xpn clear) and after a zeroize
==========  ====================  ============================================================

A context read (formatter or inline unit) returns the five words of one context together
(``ctx_rsp_t``; the ``hpow`` field is zero above ``LANES*128``; ``salt`` is the salt word,
``ikey`` the inverse-cipher key word).

With ``JICE_ASAP7`` the wrapper tiles the state array from the macro of least area
(:doc:`common`): at zonal-gateway 256 x 312 bits as ten ``fakeram7_256x32`` columns (320
bits of macro width), at body-controller 16 x 312 bits as fifteen ``fakeram7_64x21``
columns (315 bits of macro width); the usage bits (310 and 311) fit in both without
another column. The inverse-cipher key array is 256 x 256 bits at zonal-gateway, one
``fakeram7_256x256`` (as the key array), and 16 x 256 bits (4,096 bits, at the wrapper's
flop limit) at body-controller, in flops. The salt array is 256 x 128 bits at zonal-gateway, four
``fakeram7_256x32`` columns, and 16 x 128 bits (2,048 bits, under the wrapper's 4,096-bit
limit) at body-controller, where it stays in flops. ``make lint`` elaborates these
mappings; the macro choices were worked out from the wrapper's area rule
(``jice_ram_macro_pkg``), not printed by a test. Per-context ``valid`` and ``hold``
(install or zeroize pending) are flops (``ctx_valid_o``, ``ctx_hold_o``), so the scheduler's
interlock never reads the SRAM.

Port arbiter and context reads
------------------------------

The RAM port has three users: the inline unit's reads, the formatter's reads and the
internal operation sequencer. The grant is a register, ``int_gnt_q``, computed in the
previous cycle:

* ``il_rd_ready_o = !int_gnt_q``; ``rd_ready_o = !int_gnt_q && !il_rd_valid_i``: the inline
  unit's reads have strict priority over the formatter's (a formatter read waits one cycle
  for an inline read; the inline unit reads once per frame). While the sequencer holds no
  grant, a read is accepted in every cycle it is requested (reads back to back pipeline one
  per cycle), and the RAM address comes straight from ``il_rd_idx_i`` or ``rd_idx_i`` in the
  accepting cycle (a 3:1 multiplexer with the sequencer's index).
* The sequencer asks for the port for one cycle per RAM access. The grant for the next cycle
  is given when the access belongs to a key command (install, zeroize: highest priority), or
  when no context read (formatter or inline) is requested in the current cycle, or when the
  sequencer was refused once already. A context read therefore waits at most one cycle per
  internal access, and an attribute access or inline PN update at most one cycle for the
  readers.
* Internal accesses are rare: an attribute read takes one, an attribute write or an inline
  PN update two, an install three (state read, key, state and salt write, H-power and
  inverse-cipher key write).

Read latency, both requesters: the read accepted in cycle *t*; RAM read in *t*; RAM output
in *t+1*, registered; the answer on ``rd_rsp_o`` in *t+2* with a one-cycle pulse of
``rd_rsp_valid_o`` (formatter) or ``il_rsp_valid_o`` (inline unit): a requester flag goes
through the read pipeline beside the index, so there is at most one answer per cycle and
the GHASH H-power writes of the two requesters (both from this register) never meet.
Answers are in request order. The register that holds the answer is the SRAM output
register, so no logic follows the macros.

Internal operations and the read-modify-write
---------------------------------------------

The sequencer runs one operation at a time, taken from the key-load sequencer first, then
from the inline unit's update port, then from the attribute front end. ``il_upd_ready_o`` is
high while the sequencer is idle, no key operation is requested and no attribute command is
waiting that an IL_PN has already passed over: an attribute command goes before the second
IL_PN that arrives while it waits, so inline traffic delays it by one IL_PN at most.

==============  ===============================================================================
Operation       RAM accesses
==============  ===============================================================================
INSTALL         read state; write, in one access, key (the command's key), state (key
                size, policy, has_key = 1, xpn = the command's xpn, usage = the
                command's usage and rx_exh = 0 merged into the read word; attributes
                kept) and salt (the command's SSCI and salt when xpn = 1, else zero)
HPOW            write, in one access, the H-power word and the inverse-cipher key word
ZERO            write zeros to key, inverse-cipher key, H-power, state and salt
SCRUB           read all five words of the context just zeroed (the last one of a walk)
                into the formatter response register (no ``rd_rsp_valid_o``): clears the
                last key, inverse-cipher key, H powers, SSCI and salt read out of the RAM
                output latches and the response register
ATTR_RD         read state; respond with the word
ATTR_WR         read state; write the word with the fields selected by ``attr_wmask_i``
                replaced (never key size, policy, has_key, xpn, usage or rx_exh);
                respond with the word written
IL_PN           read state; write the word with ``tx_pn`` (``il_upd_rx_i`` = 0) or
                ``rx_next_pn`` (1) replaced by ``il_upd_pn_i`` and, for ``rx_next_pn``,
                ``rx_exh`` set when ``il_upd_exh_i`` is (both registered at the take;
                ``rx_exh`` = read word's OR ``il_upd_exh_i``, so no IL_PN clears it;
                ``il_upd_exh_i`` is 0 with ``tx_pn``); ``il_upd_done_o`` pulses in the
                write's cycle; no response
==============  ===============================================================================

An IL_PN replaces one field only, so an APB attribute write to any other field of the same
context is never lost, and the inline unit's write never carries a stale copy of the word.
Taken in cycle *t* without port conflicts, the IL_PN reads in *t* + 2 and writes in *t* + 5
(``il_upd_done_o``); the sequencer is idle again in *t* + 6. An IL_PN may run while the
key-load sequencer waits for a drain (it issues no operation then): a zeroize waits for the
pending PN writes of its context (the inline unit's drain answer covers them), which needs
them to run.

A read-modify-write reads the state word into a register (``st_q``), merges in the next
cycle and writes when granted; ``st_q`` holds until the write is granted. Consistency: only
the sequencer writes the RAM and it runs one operation at a time, so no other write can
fall between the read and the write of a merge. A formatter read that falls between them
returns the complete old word; one after the write returns the complete new word. No reader
ever sees a partly merged word, because the word is written in one RAM access.

Attribute window
----------------

``attr_ready_o`` is high while no attribute command is in progress. The command is
registered; the response (``attr_rsp_valid_o``, one-cycle pulse) carries the state word and,
sampled in the response cycle, the context's ``valid`` and ``hold`` flops. The attribute
response register is loaded only from ``st_q`` (the state array's output) or from the
merged state word: no path leads from the key, inverse-cipher key, H-power or salt
arrays, the command key, SSCI or salt or the H-power registers to ``attr_rsp_o``
(``ctx_state_t`` has no key, SSCI or salt field). Writable fields are exactly the six of
``CTX_WMASK`` (SCI, TX PN, PN threshold, RX next PN, replay window, replay enable); key size,
policy, has_key, xpn and usage change only by install and zeroize, rx_exh only by an IL_PN (set),
install and zeroize (cleared), and ATTR_RD returns them (CTX_STATUS, :doc:`regs`). An attribute
write of RX next PN leaves rx_exh as it is. An index at or above ``NUM_CTX`` (the register file
gives PSLVERR and does not send one) is answered with a zero word and no RAM access.

Key-load port
-------------

One command at a time: ``kreq_ready_o`` is high only in the idle state (and not while an
import waiting in idle goes first, "Key import install"), so it is low from acceptance
until the response has been taken. The command is registered at acceptance; the
key is stored masked to its key size (bits beyond the key size zero) and only for INSTALL;
the xpn flag and the usage only for INSTALL (otherwise 0 and ``USE_GCM``), and the SSCI
and salt (``kreq_i.salt``) only for an INSTALL with xpn = 1 (otherwise the register is
loaded with zeros). The key, SSCI and salt registers are key material: they are loaded with
zeros when the response becomes valid or a check fails (every command) and at the end of
the reset initialization, so they hold zeros whenever no command is in progress. Responses do not
depend on xpn: an INSTALL with xpn = 1 is checked exactly as one without. In the cycle after
acceptance the command is checked, in this order:

=================  =============================================================================
Response           Condition (nothing changes)
=================  =============================================================================
``BAD_CMD``        reserved command
``BAD_INDEX``      INSTALL or ZEROIZE with ``ctx`` at or above ``NUM_CTX``
``BAD_KEY_SIZE``   INSTALL with a key size outside ``KS_MASK`` (or the unused code 3)
``BAD_USAGE``      INSTALL with a usage the configuration does not build or xpn = 1 with a
                   usage other than GCM ("Context usage" below)
``BAD_KEY2``       INSTALL with usage XTS whose Key2 equals its key over the key size
                   ("Next release: CMAC and XTS"; only with ``XTS_EN``)
=================  =============================================================================

The response (``krsp_t``, the command's context index) is held until ``krsp_ready_i``;
``key_done_evt_o`` pulses once per response, in the cycle the response becomes valid.
``key_busy_o`` is high whenever the sequencer is not idle (a command or the reset
initialization in progress).

Drain interlock
~~~~~~~~~~~~~~~

``drain_ctx_o`` and the context's ``hold`` (and, for zeroize, ``valid`` = 0) are set at the
same clock edge, the edge after the check cycle. ``drain_busy_i`` is the scheduler's
registered answer, one cycle behind ``drain_ctx_o``, ORed at the top level with the inline
unit's (a frame of the context admitted and not released, its context read pending, or a
PN update of the context not yet written: :doc:`stream`, "MACsec state: logs, forwarding
and order"). The first two samples after the edge are not used (``DRAIN_SETTLE`` = 2: one for
the answer's register, one for a job whose dispatch was decided in the cycle before the hold
was seen); then the context is drained when ``drain_busy_i`` is low in two consecutive
cycles (``DRAIN_STABLE`` = 2). A high sample restarts the two-cycle count. Because hold is
set first, no job of the context can be dispatched after the settle time, so the count of
in-flight jobs only falls and the wait ends.

Install of context *c*
~~~~~~~~~~~~~~~~~~~~~~

1. Check cycle; then ``hold[c]`` = 1 and ``drain_ctx_o`` = *c*. ``valid[c]`` keeps its
   value: a context that was valid stays valid, and its new jobs are held, not failed.
2. Drain wait.
3. INSTALL operation: key, state (with ``xpn`` and usage) and salt words written in one RAM
   access,
   so a context read before it returns the old key, state and salt together and one after
   it the new ones.
4. H-power unit: one HKEY token (``hkey_valid_o``, key and key size of the command,
   ``hkey_flush_o`` = 0) to the formatter's token arbiter; H returns on ``h_valid_i`` after
   the AES latency, with the key's inverse-cipher key on ``h_ikey_i``; both are captured
   (``hp_q[0]``, ``ikey_q``). H^2 = H*H is requested on the multiplier side port; when it returns,
   H^3 = H^2*H and H^4 = H^2*H^2 are requested back to back (``LANES`` = 4; ``LANES`` = 3
   stops after H^3, ``LANES`` = 2 after H^2, ``LANES`` = 1 needs no product). Products
   return in request order.
5. HPOW operation: the H-power word and the inverse-cipher key word written in one RAM
   access.
6. ``valid[c]`` = 1, ``hold[c]`` = 0, response DONE; the command key, SSCI and salt
   registers, the H registers, ``ikey_q`` and the two multiplier operand registers of the
   side port (``mul_a_q``, ``mul_b_q``, which hold H and H^2 after the last request) are
   loaded with zeros.

Jobs of every other context run throughout: the only shared resources are the RAM port (one
cycle per internal access), one token slot of the AES stream and two to three cycles of the
GHASH side port. A second install of the same context is the next command; it is accepted
only after the first one's response.

Zeroize of context *c*
~~~~~~~~~~~~~~~~~~~~~~

Check cycle; then ``valid[c]`` = 0 (new jobs end with CTX_INVALID once released), ``hold[c]``
= 1 (no new job enters, so the drain ends); drain wait; ZERO operation; ``hold[c]`` = 0;
then the key-material sequence below; response DONE.

Zeroize all
~~~~~~~~~~~

Check cycle; then ``valid`` = 0 and ``hold`` = 1 for every context at once. The sequencer
walks the contexts in order with one counter: for each context the drain wait of that context
(``drain_ctx_o`` follows the counter), then its ZERO operation. There is no all-contexts
drain signal; the walk drains each context in turn, and since every context is held from the
start no context already passed can receive a new job. After the last context: the
key-material sequence below, with ``hold`` = 0 for every context at the end of its flush;
response DONE.

Key-material sequence of a zeroize
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both zeroize commands end with the same three steps before the response, after the ZERO
operation of the (last) context:

1. SCRUB operation: the four words of the context just zeroed (the last one of a walk)
   are read into the RAM output latches and the formatter response register, with no
   ``rd_rsp_valid_o``.
2. AES flush: ``FLUSH_TOKENS`` = ``jice_pkg::AES_UNROLLED_LAT`` (57; with ``XTS_EN``
   64, "Next release: CMAC and XTS") zero-key flush
   tokens (``hkey_flush_o`` = 1, key 0, the largest key size of ``KS_MASK``), then a wait
   of ``FLUSH_WAIT`` = ``AES_UNROLLED_LAT`` + 4 cycles.
3. GHASH scrub: a one-cycle ``gh_scrub_o`` request; the sequencer waits for
   ``gh_scrub_done_i`` (:doc:`ghash`, "Zeroize scrub").

Why that many flush tokens: the AES registers are loaded only by cipher tokens
(valid-driven enables), and after the drain no token can carry the zeroized key (zeroize
all: no key at all, since no context is valid). Unrolled pipeline: the first flush token
passes all 57 stages and loads every cipher and key register on its way; the wait after the
last token covers the formatter's output register and the route stage. Iterative unit: at
most four blocks are in the round unit at once and a block leaves only when done, so when
the 57th token is accepted at least 53 flush tokens have passed every round, and every block
slot and its key-expansion registers were last loaded by a flush token or by a token of
another context issued after the drain. The largest configured key size makes every flush
token run every round the configuration has. Flush tokens take the HKEY place of the token
arbiter, ahead of look-aside tokens: during a single-context zeroize other contexts' jobs
keep running, with about 57 token cycles lost to the flush.

Key material outside the context store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every register and RAM word of the engine that can hold a key, the SSCI or salt of an XPN
context, a round key, H or a power of H, E(K,J0), a computed or expected tag, or a GHASH
sum or partial sum, and how it is cleared.
"At last use" means the structure writes zeros into itself (through its normal write or load
path) in the cycle after the job's last read of it, so nothing of a job stays there once the
job has passed; "flush" and "scrub" are the steps above.

=============================  =================================  ==============================
Structure (unit)               Holds                              Cleared
=============================  =================================  ==============================
key, inverse-cipher key,       keys, inverse-cipher keys,         ZERO operation
H-power, salt arrays (ctx)     H^1..H^q, SSCI and salt
RAM output latches, formatter  key, inverse-cipher key, H         SCRUB operation
response register (ctx)        powers, SSCI and salt of the last
                               read
command key, SSCI and salt     the install's key, SSCI and salt   with every response, a failed
registers (ctx)                (a key-load INSTALL's or an        check, the end of an import
                               import's)                          and the end of the reset
                                                                  initialization
H, ``ikey_q`` and operand      H, H^2..H^q, the install's         at the end of every install
registers of the H-power unit  inverse-cipher key
(ctx)
context response FIFO (fmt)    keys of answered jobs              each word as it is popped
J0-stage record, current-job   the job's key; J0 (for an IV that  when the job is handed on
registers (fmt)                is not 96 bits, GHASH of the IV:   with no next job, or at its
                               a function of H)                   NULL when it only drops items;
                                                                  else the next job's values
formatter output register      the last token's key and block     flush
AES cipher and key-expansion   round keys, cipher state           flush
registers (aes)
route stage side register      E(K,J0), H, expected tag           flush (its flush tokens load
(top)                                                             it with E(0, 0^128))
route stage ``h_ikey``         the last HKEY token's inverse-     flush (its flush tokens load
register (top)                 cipher key                         the zero key's value)
job-slot H-power RAM (ghash)   H^1..H^q of each job               entry written with zeros at
                                                                  the job's LEN or NULL
job-slot RAM output (ghash)    the last entry read                a read of a zero entry in the
                                                                  next cycle without a read
slot H and accumulator         H^1..H^q, partial sums             at the slot's last issue
registers (ghash)
lane operand registers and     H powers, block XOR sum, partial   scrub (zeros and a zero pass
multiplier stages (ghash)      products                           through every stage)
sum register (ghash)           GHASH(A, C) of a job               at last use
IV-hash H, running value and   H, GHASH of the IV                 at last use
J0 registers (ghash)
side-port FIFO and product     H, H^2 .. H^q of an install        each word as it is popped;
register (ghash)                                                  product at last use
E(K,J0), expected tag per      E(K,J0), expected tag              at the slot's release (its
slot (tag)                                                        result taken)
result FIFOs (tag)             computed tags                      each word as it is popped
output registers (tag)         the result's tag                   at last use
check FIFO (stream)            keys and IVs of checked inline     each word as it is popped
                               frames
key register (stream)          the frame's key                    at the frame's last token
IV register (stream)           the frame's IV ((SSCI || PN) XOR   at the frame's last token
                               salt on an XPN context)
token register (stream)        the last token's key and block     the frame's last token (LEN,
                                                                  TAG or NULL) has a zero key
                                                                  and block
=============================  =================================  ==============================

Zeroize all. When the walk ends, every context has been drained and is held, so no job that
used a key is in flight anywhere: every job's slot was released, which happens after its
result was taken and its last write response returned, long after its last GHASH token.
Every "at last use" structure has therefore passed its last use for every such job, the
SCRUB, flush and GHASH scrub cover the rest, and the GHASH scrub also waits for every
job-slot entry still marked for its clear (:doc:`ghash`). So when the zeroize-all response
is given, none of the structures above holds a key, H, a power of H, E(K,J0), a tag or a
GHASH sum; the table's list is complete for the registers loaded from a context read, an
install or the token stream's cipher and GHASH paths.

Zeroize of one context *c*. Jobs of other contexts run throughout, so the structures hold
their values, but none holds a copy of *c*'s key or H: after *c*'s drain no job of *c* is
in flight (no job of *c* is dispatched after the settle time, and ``drain_busy_i`` covers
each dispatched job of *c* until its slot is released), so each "at last use" structure has
been cleared or reloaded by another job since *c*'s last use of it; the SCRUB replaces the
RAM output and response registers (which the last read of *c* may have loaded); the flush
reloads every AES, formatter output and route register with a zero-key token or a later
token of another context; and the GHASH scrub reloads every lane operand register and
multiplier stage with zeros or another job's operands, and waits until the job-slot entries
marked at its request (*c*'s included) are zero and the job-slot RAM output holds zeros or a
word read after the request. (When every job-slot entry belongs to a job in flight the scrub
does not wait for the output: it then holds a word read after *c*'s entry was cleared,
because a clear is followed by a read-back of a zero entry in the next cycle without a data
or IV read, and *c*'s slot is written again only after the scheduler has released it,
dozens of cycles later.) No copy of *c*'s key or H outside the context store exists when
the response is given.

What is not listed: data blocks (plaintext, ciphertext, AAD, length blocks, IV blocks) in
the formatter, the AES companion FIFO, the route stage, the GHASH input and collect buffers
and the output buffers (counter blocks, formed from J0, run only in the AES cipher
registers, which the flush reloads); tags after the tag unit (the output sequencer's
end record and the write DMA), which are public (an encryption's tag is written to memory,
a decryption's result carries its expected tag when equal and zero otherwise). No APB
register reads any of the structures above.

Reset initialization
~~~~~~~~~~~~~~~~~~~~

Out of reset every ``hold`` bit is 1 and every ``valid`` bit 0; the sequencer writes zeros
over all contexts (the zeroize walk without drain waits or flush tokens), runs a SCRUB
operation, then releases every ``hold`` bit and becomes idle. The RAM contents are unknown
at power-up; after the initialization every word is zero, so an install keeps defined
attributes and an attribute read never returns power-up contents. No response is given.

Each context takes one RAM write through the store's sequencer: the request, the registered
grant, the write and the done pulse, about four cycles (1,029 cycles for 256 contexts, 69 for
16; see the table below). One word is written per access, so there is no loop over the RAM
in a cycle. Until the walk ends ``kreq_ready_o`` is low, ``key_busy_o`` (STATUS.KEY_BUSY) is
high, every context is held (no job is dispatched) and attribute accesses wait for the
sequencer; nothing in the specification bounds this time, and software sees its end as
STATUS.KEY_BUSY low (about 2.1 us at 500 MHz for 256 contexts). A zeroize-all walk takes
about eight cycles per context: the drain wait (``DRAIN_SETTLE`` + ``DRAIN_STABLE`` = 4
cycles when the context is idle) before each zero write.

Timing and latencies
--------------------

Estimates counted from the RTL's state sequences or measured in a copy of the design (see
below), not by any make target: the AES latency of 57 cycles plus zero to six cycles of
arbitration for the HKEY token, a side-port product of three cycles, formatter reads of
other contexts running. Cycles from the accepting cycle to the response:

==============================  ===========================================================
Event                           Cycles
==============================  ===========================================================
formatter or inline read        2, one per cycle back to back (16 reads in 19 cycles)
attribute read / write          6 / 8 (``attr_valid_i`` accepted to ``attr_rsp_valid_o``)
inline PN update                5 (take to ``il_upd_done_o``), one per 6 cycles
install, context idle           94 to 105 (``LANES`` = 4), 85 to 95 (``LANES`` = 2)
zeroize one, context idle       9 to 10 to the end of its zero write; to the response 140
                                (zonal-gateway), 816 (body-controller)
zeroize all                     2,180 (256 contexts, zonal-gateway), 936 (16 contexts,
                                body-controller)
reset initialization            1,029 (256 contexts), 69 (16 contexts)
==============================  ===========================================================

An install spends about 15 cycles before the HKEY token (check, drain, state read and key
write), the AES latency, about 12 cycles for the products and 5 for the H-power write.
A zeroize-all walk takes about 8 cycles per context (drain wait and zero write); the reset
initialization about 4 (zero write only). Every zeroize then spends 5 cycles on the SCRUB
operation, the flush (57 tokens and the 61-cycle wait: about 120 cycles with the unrolled
AES, which takes a token per cycle; about 796 cycles with the iterative unit of
body-controller, which takes four AES-256 blocks per 56 cycles) and 5 cycles on the GHASH
scrub (``MUL_STAGES`` + 2 with its request and done, when no job-slot entry is still
marked). The zeroize figures were measured with a cycle counter in a copy of the design
(accept to response, ``top_zeroize_remanence``, context idle), not by a make target; the
others are counted from the RTL's state sequences.

Every RAM input is driven by a register or by a reader's request through one 3:1
multiplexer; every RAM output goes into a register before any logic. The merge is an AND-OR
of two registers. The per-context flops are updated from a decode of a registered index.

Next release: usage, inverse-cipher key and key import
------------------------------------------------------

Built in RTL (``jice_ctx``, ``jice_ctx_keyport``, ``jice_ctx_store``, ``jice_ctx_hpow``).
This section changes the unit as described in each part below; where it names an
operation, an array or a register of the sections above, the change applies to it. What
this release builds, and what it does not:

* AES-XTS is built with ``XTS_EN`` (section "Next release: CMAC and XTS"). ``jice_ctx`` has
  the parameters ``KWRAP_EN``, ``CMAC_EN`` and ``XTS_EN``; with ``CMAC_EN`` = 1 (both
  shipped configurations) an INSTALL with usage ``USE_CMAC`` (without xpn) is accepted like
  a GCM install, and without it refused with ``BAD_USAGE``. With ``XTS_EN`` = 0 an INSTALL
  with usage ``USE_XTS`` is a usage the configuration does not build and is refused with
  ``BAD_USAGE``, Key2 (``kreq_t.key2``, ``imp_res_t.key2``) has no register, and
  ``imp_refused_o`` and ``BAD_KEY2`` are never given. ``jice_top`` passes its ``XTS_EN``
  to ``jice_ctx`` (zonal-gateway 1, body-controller 0).
* At ``jice_top`` the import ports are connected to the scheduler (``imp_req``,
  ``imp_gnt``, ``imp_take``) and to the formatter's chain unit (``imp_res_*``,
  ``imp_done``, ``imp_refused``, ``kill_*``).
* The attribute window returns the usage: ATTR_RD gives the state word with its usage
  field, which the register file shows in CTX_STATUS[9:8] (:doc:`../registers`, "The
  context's usage in CTX_STATUS"; checked by ``top_il_usage`` and ``top_regs``).
* Tests: the top-level import tests (``top_import``, ``top_import_fail``,
  ``top_import_traffic``, ``top_import_err``, ``top_perf_import``) exercise the usage
  check (``BAD_USAGE`` for usage CMAC or XTS and for XPN with usage KEK, in
  ``top_import_fail``), the inverse-cipher key array (the KEK's, used by every unwrap) and
  the import install; the zeroize remanence scan reads the inverse-cipher key array and
  registers (``dv/tb/jice_tb_key_scan_imp.sv``). The key tests of the first release run
  unchanged (usage GCM).

Context usage
~~~~~~~~~~~~~

An INSTALL carries the context's usage (``kreq_t.usage``, ``usage_e``, 2 bits:
``USE_GCM`` = 0, ``USE_CMAC`` = 1, ``USE_XTS`` = 2, ``USE_KEK`` = 3; :doc:`../formats`,
"Context usage"). The INSTALL operation writes it into the state word (``ctx_state_t.usage``,
bits [311:310]) with key size, policy and xpn; ATTR_WR never changes it (like key size,
policy, has_key and xpn) and ATTR_RD returns it (CTX_STATUS[9:8], :doc:`../registers`).
ZERO writes it as 0 with the rest of the word, so a zeroized context reads usage GCM and
is invalid. The state array stores bits [311:0] (312 bits); the macro tiling does not
change (zonal-gateway ten ``fakeram7_256x32`` columns, 320 bits; body-controller fifteen
``fakeram7_64x21`` columns, 315 bits).

Check of an INSTALL, after ``BAD_KEY_SIZE`` (``krsp_e`` becomes 3 bits; the new code is
``KRSP_BAD_USAGE`` = 4, nothing changes):

* ``USE_CMAC`` without ``CMAC_EN``, ``USE_XTS`` without ``XTS_EN``, ``USE_KEK`` without
  ``KWRAP_EN`` (parameters of ``jice_top``, passed to ``jice_ctx``): ``USE_CMAC`` is
  refused when the ``jice_top`` parameter ``CMAC_EN`` is 0 and ``USE_KEK`` when
  ``KWRAP_EN`` is 0 (both shipped configurations have 1 for both), ``USE_XTS`` when
  ``jice_ctx``'s ``XTS_EN`` is 0;
* ``USE_XTS`` with ``KS_192`` (XTS-AES has 128- and 256-bit keys only);
* ``xpn`` = 1 with a usage other than ``USE_GCM``.

The usage register of the command is loaded with the request's usage for an INSTALL and
with ``USE_GCM`` for the other commands; the check reads the registered command, like the
others, in the cycle after acceptance.

A ``USE_XTS`` install carries Key2 in ``kreq_t.key2`` (256 bits, bytes from bit 255 down,
the key size of Key1); it is a command register like the key (masked to the key size,
zeroed with every response). Every other usage ignores ``key2`` and loads zeros. Built with
``XTS_EN`` (``key2_q`` of ``jice_ctx_keyport``); with ``XTS_EN`` = 0 ``key2`` is ignored
and has no register.

Inverse-cipher key
~~~~~~~~~~~~~~~~~~

Every install (a key-load INSTALL and an import's install) stores the key's inverse-cipher
key: the last Nk words of the expanded key (FIPS-197, section 5.2), w[4(Nr+1)-Nk] ..
w[4(Nr+1)-1], placed like a cipher key, w[4(Nr+1)-Nk] in bits [255:224] (AES-128 in
[255:128], AES-192 in [255:64], lower bits zero). The AES inverse cipher starts its
backward key expansion from it (:doc:`aes`).

* Source: the install's HKEY token is a forward token; the AES unit gives the key's
  inverse-cipher key on ``out_ikey_o`` with the block; the route stage registers it with H
  (``h_ikey_o``, loaded by every HKEY token, a flush token included, which loads the zero
  key's inverse-cipher key: :doc:`route`) and the H-power unit captures it with H into
  ``ikey_q`` (only an install's token gives ``h_valid_i``).
* Storage: a fifth context array, ``ikey``, 256 bits per context, its own ``jice_ram_1p``
  on the shared index and address bus. It is written in the HPOW operation, in the same
  access as the H-power word (both are known only after the HKEY pass; the macros have no
  write mask, so it cannot share the key array's word, which the INSTALL operation writes
  earlier). ZERO writes it with zeros, SCRUB reads it into the RAM output latch and the
  response register, and every context read returns it (``ctx_rsp_t.ikey``, with the
  key's read timing).
* Sizes: zonal-gateway 256 x 256 bits, one ``fakeram7_256x256`` (279,300 area units,
  against 280,896 for eight ``fakeram7_256x32`` columns: the wrapper's least-area rule);
  body-controller 16 x 256 = 4,096 bits, at the flop limit, so flops.
* No register read returns it: the attribute response register has no path from the
  ``ikey`` array, ``ikey_q``, the route stage's register or the response register
  (``ctx_state_t`` has no such field).
* The formatter keeps it for a job only when the job's tokens need the inverse cipher
  (an import: the KEK's inverse-cipher key; with XTS: decryption) and otherwise drops
  it from the answer (:doc:`fmt`). As built, the formatter keeps it, in place of the key,
  only for an import (the KEK's); the inline unit's context-answer path drops it.

``USE_XTS`` install (built with ``XTS_EN``): the HKEY token carries Key1, and the pass
gives Key1's inverse-cipher key (H is not kept); no H-power product is requested; the HPOW
operation writes Key2 (zero-extended to ``LANES`` x 128 bits) into the H-power word and Key1's
inverse-cipher key into ``ikey``. Every other usage computes and stores H .. H^q as
today (for ``USE_CMAC``, H is the subkey value L = E(K, 0^128) of NIST SP 800-38B; for
``USE_KEK`` the powers are stored unused).

Key material added to the table of "Key material outside the context store" (the rows of
``ctx`` and the route stage are built and also in that table; in this release an import's
key, SSCI and salt go into the same command registers as a key-load INSTALL's, and there
is a ``key2`` register with ``XTS_EN`` only):

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Structure (unit)
     - Holds
     - Cleared
   * - ``ikey`` array (ctx)
     - inverse-cipher keys
     - ZERO operation
   * - RAM output latch and response register, ``ikey`` field (ctx)
     - the last read's ``ikey``
     - SCRUB operation
   * - ``ikey_q`` of the H-power unit (ctx)
     - the install's inverse-cipher key
     - at the end of every install, with H
   * - command ``key2`` register and the import command registers (ctx)
     - Key2; an import's key, salt and Key2
     - with every response or ``imp_done_o``
   * - route stage ``h_ikey`` register (top)
     - the last HKEY token's inverse-cipher key
     - flush (flush tokens load the zero key's value)
   * - chain key and value arrays, R array, return register (fmt)
     - the KEK's inverse-cipher key, unwrap intermediates and plaintext
     - :doc:`chain`, "Ends of a chain" and "Install hand-off and serialization"

The zeroize remanence test (``top_zeroize_remanence``) must scan the ``ikey`` array, its
RAM output and the response register's ``ikey`` field, ``ikey_q`` and the route stage's
``h_ikey`` register with the other rows; the verification plan adds them with the feature.
In the RTL these copies are the storage of ``u_ctx.u_store.u_ikey_ram`` and its read data
(``ik_rdata``), ``u_ctx.u_store.rsp_ikey_q`` (``rd_rsp_o.ikey``), ``u_ctx.u_hpow.ikey_q``
and ``u_route.h_ikey_q``; besides them only the AES unit's key-expansion registers, which
the flush reloads, hold the inverse-cipher key of an installed key.

Key import install
~~~~~~~~~~~~~~~~~~

An import descriptor (:doc:`../formats`, "Key import descriptor") unwraps a key under a KEK
context in the formatter's chain unit (:doc:`chain`) and installs it into its target
context through this sequencer, with the install sequence above. Imports and key-load
commands are serialized by the sequencer: one key command or one import at a time.

New sequencer states (``ks_state_e`` of ``jice_ctx_keyport``), beside idle and the
existing command states, and the import flag ``imp_q`` (set when the import's result is
taken, cleared with ``imp_done_o``). ``IMP_INS`` and ``IMP_FL`` are the install states and
the flush state of the key-load commands run with ``imp_q`` set:

==================  ==========================================================================
State               Action
==================  ==========================================================================
``IMP_RSV``         reserved for an import the scheduler wants to take: ``imp_gnt_o`` = 1;
(``KS_IRSV``)       left for ``IMP_RUN`` on ``imp_take_i``, or back to idle when ``imp_req_i``
                    falls without a take
``IMP_RUN``         the import is in flight in the formatter: the sequencer waits for
(``KS_IRUN``)       ``imp_res_valid_i`` (``imp_res_ready_o`` = 1); no other command is
                    accepted
``IMP_INS``         install of ``imp_res_i.tgt``: the check cycle (``KS_CHECK``) and steps 1
(``KS_CHECK`` ..    to 6 of "Install of context *c*" (``KS_DRAIN``, ``KS_KEYWR``,
``KS_HPWR``,        ``KS_HKEY``, ``KS_HPWR``) with the command registers loaded from
``imp_q`` = 1)      ``imp_res_i`` (key, key size, usage, policy, xpn, SSCI and salt); step 6
                    goes to ``KS_IDONE`` instead of a response
``IMP_FL``          the AES flush of the key-material sequence (step 2 only: ``FLUSH_TOKENS``
(``KS_FLUSH``,      flush tokens and the ``FLUSH_WAIT`` wait), then ``KS_IDONE``; no SCRUB
``imp_q`` = 1)      and no GHASH scrub
``KS_IDONE``        one cycle: ``imp_done_o`` = 1; then idle
==================  ==========================================================================

Sequence:

1. In idle, with ``imp_req_i`` high (the scheduler has an import descriptor at the head of
   an eligible queue), the sequencer enters ``IMP_RSV``. When ``kreq_valid_i`` is also
   high in that cycle, the two alternate: the one that was not taken last goes first, so
   neither starves the other. A flag ``imp_last_q`` is set when idle passes to
   ``IMP_RSV`` and cleared when a key-load request is accepted; in idle
   ``kreq_ready_o`` = ``!(imp_req_i && !imp_last_q)`` (``imp_req_i`` is the scheduler's
   register), so an import goes first unless the last tie went to an import.
2. The scheduler takes the import only while ``imp_gnt_o`` is high and pulses
   ``imp_take_i``; the sequencer enters ``IMP_RUN``.
3. The formatter answers every import taken with exactly one ``imp_res`` (pass, unwrap
   fail, read error, abort, a NULL job). ``imp_res_ready_o`` is high in ``IMP_RUN``; the
   take loads the command registers from ``imp_res_i`` (the key masked to its key size,
   SSCI and salt only with xpn, all of them zero when ``install`` = 0) and sets ``imp_q``.
4. ``install`` = 1: ``IMP_INS``, starting with the check cycle of a key-load INSTALL. The
   attributes were checked at dispatch (:doc:`sched`); the sequencer asserts that they
   pass the INSTALL checks above (an import that failed them would not be installed: the
   command registers are zeroed and the sequencer runs ``IMP_FL``). The target's hold is
   set only after the check cycle (step 1 of the install), so the target's inline frames
   and jobs dispatched before the import use its old key throughout the unwrap, and a
   failed import never touches the target.
5. ``install`` = 0 and ``flush`` = 1: ``IMP_FL``. ``install`` = 0 and ``flush`` = 0:
   ``KS_IDONE`` in the next cycle.
6. ``imp_done_o`` in ``KS_IDONE``, then idle. The command registers are loaded with zeros
   at the edge into ``KS_IDONE``, so they are zero from the ``imp_done_o`` cycle on.

What the key-load port sees: from ``IMP_RSV`` to ``imp_done_o`` ``kreq_ready_o`` is low
and ``key_busy_o`` (STATUS.KEY_BUSY) high, exactly as during a command of its own; a
request waits. No ``krsp`` is given and ``key_done_evt_o`` does not pulse for an import
(software sees its completion record). CTX_STATUS.PENDING of the target is set during
``IMP_INS``. A command waits at most one import, and the sequencer's alternation gives it
the next turn: at zonal-gateway about 1,700 cycles for the import of a 256-bit key (24
round trips of 61 cycles, the blob read, the install) and about 3,100 for the largest
plaintext, an XTS-AES-256 key pair (48 round trips, 2,928 cycles, plus the blob read and
the install).

Why the reservation comes before the take: the look-aside channel completes in dispatch
order, so every look-aside job dispatched after the import completes after it. An install
whose drain waited for such a job while the import waited for the sequencer would never
end. With the sequencer reserved from the take to ``imp_done_o`` no other command can be in
progress while the import runs, so no drain but the import's own can start; the import's
own drain covers only jobs of the target dispatched before it, because the scheduler takes
no job of the target from the import's take until the import's slot is released
(:doc:`sched`, "Key import"). Jobs dispatched before the import do not depend on it, so the
drain ends. The KEK cannot change under the unwrap either: its install or zeroize would
need the sequencer.

New ports of ``jice_ctx`` (:doc:`../interfaces`): ``imp_req_i``, ``imp_gnt_o``,
``imp_take_i`` (scheduler); ``imp_res_valid_i``, ``imp_res_ready_o``, ``imp_res_i``,
``imp_done_o``, ``imp_refused_o`` (formatter; ``imp_refused_o`` 0 without ``XTS_EN``);
``kill_valid_o``, ``kill_all_o``, ``kill_ctx_o`` (formatter: a one-cycle pulse, from a
register, in the first cycle in which a ZEROIZE or ZEROIZE_ALL has cleared ``valid``,
which ends the chains of that context, :doc:`chain`, "Ends of a chain"; ``kill_ctx_o`` is
the command's context, any value with ``kill_all_o``); ``h_ikey_i`` (route stage); the
parameter ``KWRAP_EN`` (``CMAC_EN`` and ``XTS_EN`` came with CMAC and XTS).

Added assertions (built): ``imp_gnt_o`` only in ``IMP_RSV``; ``imp_take_i`` only with
``imp_gnt_o``; ``imp_res_valid_i`` only in ``IMP_RUN``, and its handshake
(``JICE_ASSERT_HS``); no key-load request accepted from ``IMP_RSV`` to ``imp_done_o``;
``imp_done_o`` only for an import, and no key-load response for one; the ``ikey`` array
written only by HPOW and ZERO; the ``ikey`` word of a SCRUB read zero, and every context
answer of a context without a key (has_key clear: zeroized, or not installed since reset)
carries zero ``key`` and ``ikey`` words; ``kill_valid_o`` with every fall of a ``valid``
flag, with the context (or every context) invalid; an import install only of a target
whose attributes pass the INSTALL checks; the command key, SSCI and salt registers zero in
``IMP_RSV``, ``IMP_RUN``, an ``IMP_FL`` without install and ``KS_IDONE``; ``BAD_USAGE``
only for an INSTALL whose usage check fails, and no INSTALL operation with a usage that
fails it; the state word written by an install carries the command's usage, one written
by an attribute write or an inline PN update the read word's usage; ``ikey_q`` zero with
H after every install, and known when captured. Cover points: an import result
with install, with the flush only and with neither; a reservation dropped without a take;
an import request and a key-load request in the same idle cycle; a kill.

Timing: the ``ikey`` array adds a 256-bit RAM output register (``rsp_ikey_q``, loaded with
the other four words); the HPOW access drives two arrays from registers (``hp_q``,
``ikey_q``); ``imp_res_i`` is loaded into the command registers through the same
multiplexer as ``kreq_i`` (a 2:1 select in front of each register, selected by the
registered state ``IMP_RUN``). An import install takes the cycles of a key-load install
("Timing and latencies") from the take of its result; ``imp_done_o`` follows the H-power
write by one cycle. ``kreq_ready_o`` adds one gate on ``imp_req_i``, a register of the
scheduler.

Next release: CMAC and XTS
--------------------------

Built in RTL for AES-CMAC (``CMAC_EN``: the usage and its H) and for AES-XTS (``XTS_EN``
of ``jice_ctx``, default 0; "As built" at the end of this section). Changes for AES-CMAC
(:doc:`cmac`) and AES-XTS
(:doc:`xts`) on top of "Next release: usage, inverse-cipher key and key import".

CMAC use of H. A ``USE_CMAC`` install computes and stores H .. H^q as every usage but XTS;
CMAC jobs use H^1 (``hpow[127:0]``) as L = E(K, 0^128) of NIST SP 800-38B, section 6.1,
from which the formatter derives K1 and K2 per job; the powers above H^1 are stored unused.
No subkey is stored in the context.

XTS install. A ``USE_XTS`` INSTALL carries Key1 in ``kreq_t.key`` and Key2 in
``kreq_t.key2``, both of ``key_size`` (``KS_128`` or ``KS_256``). The install's HKEY token
carries Key1 and gives Key1's inverse-cipher key; the HPOW operation writes Key2 into the
H-power word, bits [255:0] (Key2 byte 0 in bits [255:248], the layout of the key word;
bits beyond the key size and above bit 255 zero), and the inverse-cipher key into
``ikey``. ``XTS_EN`` = 1 needs ``LANES`` >= 2 (checked at elaboration). A key import of an
XTS key pair (``imp_res_t.key2``) installs the same way.

Key1 = Key2 refusal. IEEE Std 1619-2018 requires the two keys of XTS-AES to differ. The
INSTALL check adds, after ``BAD_USAGE``: usage XTS with ``key`` equal to ``key2`` over the
key size (both registers are masked to the key size at acceptance, so a 256-bit compare of
the two command registers, registered in the check cycle) gives ``KRSP_BAD_KEY2`` = 3'd5;
nothing changes: no hold, no write, no flush; the command registers are zeroed with the
response as for every refused command. For an import (``IMP_INS``) the same compare is
made on the command registers loaded from ``imp_res_i`` in the cycle after the take,
before step 1 of the install: when the keys are equal the sequencer sets no hold and
writes nothing, zeroes the import's command registers, runs the AES flush of ``IMP_FL``
(the unwrapped key has passed through the AES) and pulses ``imp_done_o`` with
``imp_refused_o`` = 1; the chain unit then ends the import with ``ST_KEY_REFUSED``
(:doc:`chain`, "Install hand-off and serialization"). The assertion that an import install
passes the INSTALL checks excludes this one check, which the unwrap alone can decide.

New port of ``jice_ctx``: ``imp_refused_o`` (valid with ``imp_done_o``).

Zeroize flush with XTS. XTS tokens carry the tweaks T_j in the companion field, which the
AES unit keeps in its companion FIFO (64 entries). With ``XTS_EN`` = 1 the flush pushes
``FLUSH_TOKENS`` = max(``AES_UNROLLED_LAT``, companion FIFO depth) = 64 zero-key flush
tokens, whose companion words overwrite every entry of the FIFO, before the wait of
``FLUSH_WAIT`` cycles; 7 token cycles more than today per zeroize.

Rows added to "Key material outside the context store": the CMAC rows of :doc:`cmac`, "Key
material", and the XTS rows of :doc:`xts`, "Key material". The zeroize remanence test
adds the chain tweak array, the tweak buffers, the generator's ``tw_q``, ``tw2_q`` and
``pm_q``, the formatter's ``aux`` fields and the tag unit's CMAC result FIFO to its scan,
with the features.

Added assertions: ``BAD_KEY2`` only for usage XTS with equal keys; an import refused only
with usage XTS and equal keys; ``imp_refused_o`` only with ``imp_done_o`` and only after
an ``IMP_FL`` flush; the H-power word of an XTS context zero above bit 255.

As built (``jice_ctx``, ``jice_ctx_keyport``, ``jice_ctx_hpow``, ``jice_ctx_store``, all with
``XTS_EN``):

* Key2 register. ``key2_q`` is loaded with the command registers (from ``kreq_i.key2`` or,
  for an import, ``imp_res_i.key2`` through the same 2:1 select), masked to the key size,
  only for an install of usage XTS (else zero), and zeroed with the key (every response, a
  failed check, ``KS_IDONE``). The equality of ``key_q`` and ``key2_q`` is computed in the
  check cycle from the two registers (a 256-bit XOR and an OR-reduction tree) and decides
  that cycle's next state like the other checks; no separate register holds it. The
  response code is registered as for every check.
* Refused import. The check cycle of an import whose keys are equal sets ``refused_q``,
  the sequencer runs ``IMP_FL`` (``FLUSH_TOKENS`` flush tokens and the wait) and gives
  ``imp_refused_o`` with ``imp_done_o``; no hold is set and no RAM word is written. The
  import's command registers are zero from the cycle after the check.
* Key2 into the H-power word. The H-power unit gets Key2 and the usage with the install
  command; when the HKEY token of an XTS install returns it loads Key2 bits [127:0] into
  ``hp_q[0]``, [255:128] into ``hp_q[1]`` and zeros into the higher H registers (H is
  dropped), captures the inverse-cipher key into ``ikey_q`` as for every install, requests
  no product and ends; the HPOW operation writes the H registers and ``ikey_q`` as today.
  So the RAM inputs stay driven by registers, and the H registers are zeroed at the end of
  the install as for every install.
* Flush depth. ``jice_ctx_hpow`` has the companion FIFO depth as a local constant of 64
  (the AES page's "Companion FIFO" gives 64 entries in both AES variants; the AES unit's
  depth is a local parameter of ``jice_aes_unrolled`` and ``jice_aes_iter``, not a shared
  constant, so the two must be kept equal by hand). ``FLUSH_TOKENS`` is 64 with ``XTS_EN``
  and 57 without; ``FLUSH_WAIT`` stays ``AES_UNROLLED_LAT`` + 4.
* ``XTS_EN`` = 1 with ``LANES`` < 2 fails at elaboration (``jice_ctx``, ``jice_ctx_hpow``).
* Cover points (with ``XTS_EN``): ``xts_install_c`` (a key-load XTS install),
  ``bad_key2_c`` (a ``BAD_KEY2`` response), ``xts_imp_install_c`` (an XTS import install),
  ``xts_imp_refused_c`` (a refused XTS import) in ``jice_ctx_keyport``.
* What was run: ``make lint`` in both shipped configurations (``XTS_EN`` = 0 there);
  Verilator ``-Wall`` and slang on ``jice_ctx`` alone with ``XTS_EN`` = 1 (256 contexts,
  four lanes; 16 contexts, two lanes) and the Yosys elaboration commands of ``make elab``
  on ``jice_ctx`` alone with ``XTS_EN`` = 1 (no latch, loop or undriven net), by hand, not
  by a make target; ``make test`` in both shipped configurations (``XTS_EN`` = 0) with
  ``TESTS='^top_(keys|key_readback|zeroize_remanence|key_latency|import|import_fail|``
  ``import_traffic|import_err|malformed|regs|cmac|il_keys)$'``: 12 passed, 0 failed in
  each. XTS installs, ``BAD_KEY2`` and refused imports are tested at zonal-gateway by the
  top-level XTS tests (``top_xts_key``, :doc:`xts`).

Clock gating
------------

No register of ``rtl/ctx`` sits behind a clock gate. The datapath registers (command key,
SSCI and salt, H and operand registers, RAM output and response registers, the state merge
register) have valid-driven enables, which an integrator's flow can turn into clock gates;
``jice_clk_gate`` (:doc:`common`) is the wrapper for a clock gate placed in the RTL, and no
module instantiates it.

Assertions
----------

Valid/ready handshakes on every port (``JICE_ASSERT_HS``); at most one RAM user per cycle
and the grant only in an access state (arbiter one-hot); one command in progress (no request
accepted outside idle; H, products and key-store completions only when expected); the
response codes; the walk counter, drain counter, product counters and flush counter in
range; ``hold`` one-hot outside zeroize-all and initialization; every zeroize response
after the GHASH scrub, and a scrub done only while waited for; no formatter or inline read
and no inline PN update of a context after its drain and before the end of its install or
zeroize; one read per cycle on the port and one answer per cycle to one requester; an
attribute command passed over by one IL_PN at most; read and update indices in range;
reserved state bits zero on every attribute response (with the structural rule above, no key
or H bit can reach ``attr_rsp_o``). For the salt array and its copies: the salt array is
written only by INSTALL (with the key and state words) and ZERO; an install writes a salt
word other than zero only with xpn = 1, and the state word it writes carries the command's
xpn; attribute writes and inline PN updates keep xpn; every context read answer of a
context with xpn clear carries a zero salt word; the RAM outputs a SCRUB loads into the
response register are zero (key, H powers, salt); the command key, SSCI and salt registers
are zero in the idle and response states, and the SSCI and salt register holds a value
other than zero only for an INSTALL with xpn = 1. For rx_exh: an install writes it clear,
an attribute write keeps it, an IL_PN of ``rx_next_pn`` writes the read word's rx_exh OR
``il_upd_exh_i``, and an IL_PN of ``tx_pn`` never carries ``il_upd_exh_i``.

Limitations
-----------

* The key import path holds the sequencer from the reservation to ``imp_done_o``: a
  key-load command, a zeroize included, waits for the import ("Key import install").
* XTS key pairs are built only with ``XTS_EN`` (zonal-gateway; body-controller builds 0,
  where ``imp_refused_o`` is 0 and ``BAD_KEY2`` is never given).
* The drain interlock relies on ``drain_busy_i`` covering every dispatched job of the context
  until it has finished, and on the scheduler seeing ``ctx_hold_o`` no later than one cycle
  after it rises; a scheduler with a longer dispatch pipeline needs a larger
  ``DRAIN_SETTLE``.
* A zeroize of one context flushes the AES pipeline like zeroize-all: look-aside tokens of
  other contexts wait for the flush tokens (about 57 token cycles; with the iterative AES
  the flush occupies the round unit for about 800 cycles).
* Contexts with extended packet numbers are installed by the inline XPN tests
  (``top_il_xpn``, ``top_il_xpn_state``, ``top_il_xpn_inflight``, ``top_il_xpn_limit``) and by
  ``top_key_readback``; the zeroize remanence test scans the salt array, the formatter's
  response salt word and the command salt register (``dv/tb/jice_tb_key_scan.sv``).
* The zeroize remanence test (``top_zeroize_remanence``) scans the look-aside structures of
  the table; the inline unit's four rows rest on their assertions (``jice_stream_tok``:
  no key or IV after a frame's last token) and on the FIFO's clear, not on that scan.
* The figures of "Timing and latencies" are estimates from the RTL or measurements in a
  copy of the design; no make target measures them.
* An attribute access can be delayed by a formatter request for one cycle only; no test of
  the suite is shown to produce that conflict, so only the assertion covers the bound.
* The inline unit's PN writes and the attribute window both write the PN fields; software
  changes CTX_TX_PN or CTX_RX_PN of a context only while none of its frames is in flight
  (:doc:`stream`, "Errors and special frames"), or a frame in flight writes its own value
  later.
