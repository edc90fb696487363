Job formatter: ``jice_fmt``
===========================

The job formatter turns look-aside jobs (from ``sched``) and their field items (from
``rdma``) into the crypto token stream, merges the inline channel's tokens and the H-power
unit's HKEY requests into it, and keeps the two rules that the stream needs downstream: a
credit for every output-buffer entry a token will write, and the GHASH slot spacing rule.
Its ports are those of :doc:`../interfaces` (section "Formatter"). GCM terms (J0, inc32, the
length block, GHASH of a non-96-bit IV) are those of NIST SP 800-38D, sections 6 and 7.1.

The section "Next release: algorithms, chain jobs and the return path" is built in RTL for
key import, AES-CMAC and the formatter's side of AES-XTS; "Next release: CMAC and XTS
jobs" is built in RTL for CMAC and for the formatter's side of XTS (intake, J0 stage, token
generator, wiring), with the parameter ``XTS_EN`` (default 0; neither shipped
configuration builds it until ``jice_top`` passes it). The other sections describe the
built unit.

.. contents::
   :local:

Structure
---------

.. code-block:: text

   job_i --> jice_fmt_ctxq -------------------> jice_fmt_iv -------------> jice_fmt_la
             | job FIFO (2)                     | J0 stage (1 job)          | current job
             | request-tag FIFO (2)  ctx_req -> | ivh_* (IV hash port)      | token candidate
             | response FIFO (2)     <- ctx_rsp |                           |
             | policy check, hp_we_o           ^ IV items                  ^ other items
                                                \                          /
   fld_i --> jice_skid ------------------------- field item head (one owner per cycle)

   il_tok_i ---------------------------\
   hkey_*   ----------------------------> token arbiter --> output register --> tok_o
   jice_fmt_la candidate ---------------/      ^                ^
   jice_credit (LA, IL), jice_fmt_gap (LA, IL) +----------------+ (issue events)

========================  ===============================================================
File                      Function
========================  ===============================================================
``jice_fmt_pkg.sv``       unit-internal records: the kept job fields, the context answer,
                          the prepared job
``jice_fmt.sv``           unit top: field-item skid, credits, spacing trackers, token
                          arbiter, output register, abort register
``jice_fmt_ctxq.sv``      job intake, one context read per job, policy check, H-power write
``jice_fmt_iv.sv``        J0 stage: 96-bit IV, or GHASH of the IV through the IV-hash port
``jice_fmt_la.sv``        look-aside token generator of the current job
``jice_fmt_gap.sv``       GHASH spacing tracker of one channel
========================  ===============================================================

A job passes four places in order: the job FIFO (context read in flight or answered), the
J0 stage, the current-job registers of the token generator, and (only when it ends early
with field items still due) the drop state of the token generator. Up to two jobs wait in
the FIFOs, one is in the J0 stage and one is current: the context read of a job is issued
up to three jobs ahead of the job being tokenized.

Job intake and context read (``jice_fmt_ctxq``)
-----------------------------------------------

* An ``ST_OK`` job is accepted (``job_ready_o``) when the job FIFO and the request-tag FIFO
  have room and the context request register is free or is being taken
  (``ctx_req_ready_i``). The accept loads the request register (``ctx_req_valid_o``,
  ``ctx_req_idx_o`` from flops) and pushes the kept job fields into the job FIFO and
  ``{slot, qid, dir, ok, index}`` into the request-tag FIFO.
* A job whose ``status`` is not ``ST_OK`` (malformed, context invalid) reads no context: its
  own index may be out of range, and its context may be under install or zeroize, which the
  drain interlock does not wait for since such a job uses no key. It is accepted only when
  no context read is outstanding (request register empty, request-tag FIFO empty) and the
  response FIFO has room; the accept pushes its fields into the job FIFO and a zero answer
  into the response FIFO. Every earlier answer is then in the response FIFO already, so the
  answers stay in job order. Such jobs are rare; the wait is the context read latency.
* The answer (``ctx_rsp_valid_i``, no backpressure) pops the request-tag FIFO and pushes
  ``{key, key size, policy result}`` into the response FIFO. The response FIFO has the
  depth of the job FIFO and holds only answers of jobs still in the job FIFO, so it cannot
  overflow.
* The same cycle writes the job's H powers into the GHASH job-slot RAM: ``hp_we_o`` =
  answer valid; ``hp_slot_o`` = the job's slot; ``hp_data_o`` = ``ctx_rsp_i.hpow``. A slot
  is reused only after its previous job was reported done, so the write never overtakes a
  reader of the previous job. The write lands at least two cycles before the job's first
  IV-hash block and at least the AES latency (57 cycles or more) before its first GHASH
  token.
* Policy check on the answer: ``allow_la``, ``allow_enc`` (encryption) or ``allow_dec``
  (decryption), ``allow_queue[qid]``, and the key size supported by ``KS_MASK``. A failure
  ends the job with ``ST_POLICY_DENIED``, phase ``PH_DISPATCH``. The formatter does not
  check ``has_key``: an invalid context is the scheduler's ``ST_CTX_INVALID``.

J0 stage (``jice_fmt_iv``)
--------------------------

The J0 stage takes the head job with its answer and prepares it for the token generator:

=========================  ============================================================
Job                        J0 stage
=========================  ============================================================
status not ``ST_OK``       ready at once; the job is a NULL job (status, ``PH_DISPATCH``)
policy denied              ready at once; NULL job (``ST_POLICY_DENIED``, ``PH_DISPATCH``)
inline IV, 12 bytes        ready at once; J0 = IV || 0^31 || 1
IV item, 12 bytes          ready at once; the token generator takes J0 from the IV item
                           when it issues the J0 token (the IV item is then the head)
inline IV, not 12 bytes    IV hash at once: the IV block, then the length block
IV items, not 12 bytes     IV hash: each IV item as it becomes the head, then the length
                           block; the items may be taken only when the current job has
                           no field item left
=========================  ============================================================

IV hash: the blocks go out through a valid/ready register (``ivh_valid_o``, ``ivh_data_o``,
``ivh_last_o``) with ``ivh_slot_o`` = the job's slot held for the whole hash; the last block
is the length block 0^64 || [len(IV) in bits]_64 with ``ivh_last_o``. At most one hash is in
flight: the stage waits for ``ivh_done_i`` and takes J0 from ``ivh_j0_i``, with the first
counter block's low word inc32 computed in the same cycle (a 32-bit increment). An error
item among the IV items makes the job a NULL job with the item's status and phase; if IV
blocks were already sent, the length block is still sent and the returned value dropped, so
the IV-hash port always sees whole sequences.

The prepared record carries the slot, direction, tag length, AAD and payload lengths, key
and key size, J0 (high 96 bits and low word), the low word of inc32(J0), flags (J0 from the
IV item, any AAD or payload, payload empty, NULL job) and whether field items of the job are
still due.

Token generator (``jice_fmt_la``)
---------------------------------

Token sequence of a job (look-aside channel, in order, nothing of another look-aside job
between):

=======  ==========================  =============================================  ======
Token    AES block                   Companion field                                Credit
=======  ==========================  =============================================  ======
J0       J0                          ``nbytes`` = tag length                        no
AAD      (unused)                    ``data`` = AAD block, ``nbytes`` 1..16         no
TEXT     counter block               ``data`` = input text, ``nbytes`` 1..16        yes
LEN      (unused)                    ``data`` = [len(A)]_64 || [len(C)]_64 in bits  last
TAG      (unused)                    ``data`` = expected tag, ``nbytes`` = tag len  yes
NULL     (unused)                    ``data[7:0]`` status, ``data[11:8]`` phase     yes
FILL     (unused)                    channel and slot only; spacing                 no
=======  ==========================  =============================================  ======

* TEXT counter blocks: the first is inc32(J0), each next one inc32 of the previous; inc32
  adds one to the low 32 bits modulo 2^32 and keeps the high 96 bits.
* ``comp.first`` is set on the job's first GHASH-bound token: the first AAD, else the first
  TEXT, else LEN, or the NULL when no GHASH-bound token of the job was issued.
* ``comp.last`` is set on the job's last token: LEN on encryption, TAG on decryption, NULL
  on a failed job. The last token writes the job-end marker, so it takes a credit.
* Every token carries the job's key, key size, slot, direction and ``chan`` = ``CH_LA``.
* A failed job issues no token after its NULL; a job never issues both LEN and NULL.

States of the current job:

=========  ===============================================================================
State      Action per issued token
=========  ===============================================================================
J0         J0 token; with the J0 from an IV item, the head item is taken with it (an error
           item instead gives the NULL). Next: DATA when the job has AAD or payload, else
           LEN.
DATA       one token per head item: AAD item to AAD token, payload item to TEXT token (the
           counter advances). After the AAD's last item with an empty payload, or the
           payload's last item: LEN.
LEN        encryption: LEN, the job ends. Decryption: LEN only once the head item is the
           expected-tag item (an error item instead gives the NULL); next TAG.
TAG        TAG token from the head item (which is already there); the job ends.
NDROP      a NULL job with field items due (policy denied) starts here: no token; the head
           items are taken and discarded up to the job's item with ``job_last`` or an
           error item; then NULL.
NULL       NULL token of a NULL job; the job ends (after an abort: DROP if field items are
           still due).
DROP       after the NULL of an abort or an error item: no token; the head items are taken
           and discarded up to the job's item with ``job_last`` or an error item; then the
           job ends.
=========  ===============================================================================

When the job ends (its last token issued, or its last dropped item taken) the prepared job
of the J0 stage becomes current in the same cycle, so the next job's J0 token issues in the
next cycle.

Field items: ownership and what overlaps
----------------------------------------

``fld_i`` enters a ``jice_skid`` (registered ``fld_ready_o``). The head item belongs to the
current job while that job still has field items due (J0 from an IV item, DATA, LEN and TAG
on decryption, NDROP, DROP); otherwise to the J0 stage when it is taking IV items; otherwise
it waits. One item is taken per cycle. The read DMA delivers a job's items in the order IV,
AAD, payload, expected tag, and all items of a job before those of the next, so:

* the context read, the policy check, the H-power write and a hash of an inline IV of the
  next job (and the context reads of the two after it) overlap the current job's tokens;
* a 96-bit IV read from memory costs nothing: its item is the J0 token's input;
* a non-96-bit IV read from memory can be hashed only after the current job's last item has
  been taken (for an encryption that is the last TEXT token; only the LEN token follows):
  the next job then starts after its IV items, the length block and the IV-hash latency.
  The hash thus overlaps the tail of the job directly ahead in the look-aside channel (its
  TEXT tokens on their way through the AES to GHASH), whichever queue that job came from:
  the channel follows the scheduler's dispatch order, in which weighted round robin may
  place another queue's job between two jobs of one ring.

Errors and abort
----------------

* A job with ``status`` not ``ST_OK`` at dispatch, or denied by the policy, issues one NULL
  token (``first`` and ``last`` set) and no other token. A policy-denied job has its reads
  planned already (the policy is known only from the context read): it first drops its
  field items, which the read DMA still delivers, and issues its NULL after the last one
  (state NDROP). Its completion follows the NULL, so it comes after the last R beat of the
  job's reads: no read of the job is issued after its completion, and its slot is not given
  to a next job while its reads are in flight (unless a flush aborts the job meanwhile: an
  aborted job still ends with its NULL at once). The cost is the drop time before the NULL;
  the next job waited for the drop before as well, since its items follow the dropped ones.
* An error item (``err`` not ``ST_OK``) ends the job at once with a NULL carrying the item's
  status and phase; it is the job's last item, so nothing is dropped.
* ``abort_slot_i`` (registered once in ``jice_fmt``) set for the current job's slot in state
  J0, DATA or LEN ends the job with a NULL carrying ``ST_ABORTED`` and phase ``PH_NONE``; the
  job's remaining items are dropped up to its ``job_last`` or error item (the read DMA's own
  ``ST_ABORTED`` item included). In state TAG the LEN token has been issued and the TAG item
  is at the head: the job completes normally in the next token, so that a job's GHASH
  stream never carries both LEN and NULL. A NULL job ends with its own NULL (dispatch or
  policy status) and a job in state DROP has issued its NULL already: both ignore the
  abort.
* The NULL token's ``comp.first`` is set when no GHASH-bound token of the job was issued.

Credits
-------

One ``jice_credit`` per channel, ``LA_OBUF_DEPTH`` and ``IL_OBUF_DEPTH`` credits, returned by
``la_credit_i`` and ``il_credit_i``. A token is issued only with a credit when it will write
an output-buffer entry: look-aside TEXT and the last token; inline AAD, TEXT and the last
token. The route stage writes at most one entry per token, so a token takes at most one
credit.

GHASH spacing rule
------------------

Rule (``jice_pkg::GH_JOB_GAP``): per channel, at least ``GH_JOB_GAP`` tokens of the stream
(any kind, either channel, ``TOK_FILL`` included) are issued strictly between the last token
of job *k* and the first GHASH-bound token of job *k+2*. ``jice_fmt_gap`` keeps, per
channel, two saturating counts of issued tokens: since the last token of the channel's
previous job (*a*), and since the last token of the job before it (*b*). On the channel's
last token *b* takes *a* + 1 and *a* restarts at 0; every other issued token increments
both. While *b* is below ``GH_JOB_GAP``, a token with ``comp.first`` of that channel is held
and a ``TOK_FILL`` of the channel is issued in its place (no credit, no item taken). HKEY and
FILL tokens count as tokens but end no job. Out of reset both counts are saturated.

Only short jobs meet the rule: back-to-back empty jobs (J0, LEN) need one FILL per job,
back-to-back NULL jobs three; jobs of two or more GHASH-bound tokens never do.

Token arbiter and output register
---------------------------------

Per cycle, when the output register is empty or taken (``tok_ready_i``), the arbiter loads
it with the first of:

1. the inline token ``il_tok_i`` when it has its credit (or is replaced by an inline FILL
   by the spacing rule); ``il_tok_ready_o`` is set when the token itself is taken;
2. an HKEY request: kind ``TOK_HKEY``, block 0^128, the request's key and key size,
   ``comp.data[0]`` = ``hkey_flush_i``, channel ``CH_LA``, slot 0, ``first``/``last`` clear;
3. the look-aside candidate of ``jice_fmt_la``.

``tok_valid_o`` and ``tok_o`` are flops; the data register loads only with a token (valid
driven). The inline channel keeps strict priority at block granularity; HKEY requests wait
only for inline tokens. ``il_tok_ready_o``, ``hkey_ready_o`` and the field-item take depend
combinationally on ``tok_ready_i``; ``job_ready_o`` on ``ctx_req_ready_i`` and on
``job_i.status`` (a job that failed at dispatch waits for the outstanding context reads).

Inline channel
--------------

Until the inline job state joins this unit, the inline channel is the pass-through above:
the stream unit forms complete tokens (``chan`` = ``CH_IL``), the formatter adds only the
credit check and the spacing rule.

Throughput and per-job overhead
-------------------------------

* One look-aside token per cycle while the output register is free, a credit is available
  for TEXT and last tokens, and the head item is there for AAD, TEXT and TAG tokens.
* No cycle between jobs when the next job is prepared: a 96-bit IV (inline or item), or a
  non-96-bit inline IV whose hash finished during the previous job. A 64-byte job with
  16-byte AAD and a 96-bit IV is 7 tokens in 7 cycles; a 4 KiB job with 32-byte AAD is 260
  tokens in 260 cycles.
* A non-96-bit inline IV is hashed from the cycle its job enters the J0 stage, which is the
  cycle the previous job becomes current: the hash (two blocks, the IV-hash latency, and one
  cycle into the prepared record) overlaps that previous job's tokens, and only a shorter
  previous job leaves the difference as a gap.
* A non-96-bit IV read from memory adds its IV items, one length block and the IV-hash
  latency (minus the one LEN cycle of an encryption) before the job's J0 token.
* FILL tokens: only under the spacing rule (short jobs).
* Context read: one per job, issued when the job is accepted, up to three jobs ahead.

Timing
------

Every output port is a flop except ``job_ready_o``, ``il_tok_ready_o``, ``hkey_ready_o`` and
``hp_*`` (a pass-through of the registered context answer). The token path per cycle:
current-job registers and the skid's head item, a kind decision, a 3:1 arbiter multiplexer,
the output register. The counter advance is a 32-bit increment beside it; the length block
is the byte lengths shifted by three; the spacing and credit tests compare registers with
constants. No add wider than 32 bits and no add followed by a compare.

Assertions
----------

Handshakes of ``job_i``, ``fld_i`` (skid), ``ctx_req``, ``ivh``, ``hkey``, ``il_tok`` and
``tok_o``; no context answer without a request; the answer's index is the one requested;
credit bounds (in ``jice_credit``) and no credit-consuming token without a credit; one token
per cycle; token order per job (J0 before AAD before TEXT before LEN before TAG; nothing
after the last token); a look-aside slot below ``JOB_SLOTS``; a taken head item belongs to
its owner's slot and has the expected field; the spacing rule checked on the output;
``ivh_done_i`` only while a hash waits.

Expectations on the neighbours
------------------------------

* ``rdma`` delivers no field item for a job that has none by its descriptor: status not
  ``ST_OK``, or an encryption with an inline IV and empty AAD and payload. In particular
  neither a destination SG list error nor an abort adds an item to such a job (the write DMA
  sees the destination error in ``dst_seg_t.err``).
* ``ghash`` takes one IV hash at a time on the IV-hash port, reads H from the job-slot RAM
  entry ``ivh_slot_o``, and answers each sequence ending with ``ivh_last_o`` with one
  ``ivh_done_i`` pulse.
* ``ABORTED`` found by the formatter carries phase ``PH_NONE``; an ``ST_ABORTED`` error item
  of the read DMA that arrives first carries its own phase.

Known limitations
-----------------

* An abort that reaches the current job after its LEN token is ignored: an encryption's LEN
  is its last token, and a decryption's TAG follows at once. The job finishes and its
  completion carries the status of the write DMA; ending it with a NULL then would give its
  GHASH stream both LEN and NULL. This follows the architecture's rule that a job past the
  point of abort finishes (:doc:`../architecture`, "Errors and abort").
* Three ready outputs are combinational: ``il_tok_ready_o`` and ``hkey_ready_o`` (from
  ``tok_ready_i`` through the arbiter) and ``job_ready_o`` (from ``ctx_req_ready_i`` and
  ``job_i.status``). The
  AES input ready is constant 1 (unrolled) or a function of the iterative unit's registers
  only, and the context store's request ready is the inverse of its registered grant, so
  each path is a register, a few gates and the sender's load enable; registering them would
  add a cycle to the inline latency budget (:doc:`../architecture`, "Pipelines and
  latency") or to the context read of every job.
* Key bits: the J0 stage's prepared record and the current-job registers clear their key
  field when their job leaves with no next job; the current-job registers also clear it when
  the NULL of an abort or error item is issued and only its remaining field items are
  dropped (the job may complete before that drop ends), and load a NULL job without its key
  and J0. The context response FIFO zeroes each word as it is
  popped (``jice_fifo`` ``CLEAR_ON_POP``), so no key stays in its storage after its job has
  left, at no cost in cycles. The output register keeps the last token's key until the next
  token; a zeroize's flush tokens replace it. So once a context's jobs have left the
  formatter no register of the unit holds its key (:doc:`ctx`, "Key material outside the
  context store").

Next release: algorithms, chain jobs and the return path
--------------------------------------------------------

Built in RTL for key import (``ALG_KW_IMPORT``, ``ALG_KWP_IMPORT``) and AES-CMAC
(``ALG_CMAC``, with ``CMAC_EN``; next section), with the chain unit as :doc:`chain` says at
its top, and for the formatter's side of XTS: ``jice_fmt`` has the parameter ``XTS_EN``
(default 0) and passes it to ``jice_fmt_ctxq``, ``jice_fmt_iv``, ``jice_fmt_la`` and
``jice_fmt_chain``; with ``XTS_EN`` = 0 no XTS logic is built (XTS jobs end
``DESC_MALFORMED`` at the scheduler and never reach the formatter). At ``jice_top`` every new port
is connected (:doc:`../interfaces`, "Next release: chain unit, key import and algorithms"). The
formatter gains the chain unit ``jice_fmt_chain`` (:doc:`chain`) and these changes to the modules
above.

Structure: ``jice_fmt_chain`` sits beside ``jice_fmt_la``; the token arbiter has four
inputs (inline, HKEY, chain candidate, look-aside). New file:

==========================  =============================================================
File                        Function
==========================  =============================================================
``jice_fmt_chain.sv``       chain table, key, value and subkey arrays, ready FIFO and
                            candidate, return register, reads tagged by chain, chain ends
                            and results (:doc:`chain`)
``jice_fmt_chain_kw.sv``    key unwrap steps and verdict, import port (:doc:`chain`)
``jice_fmt_chain_cmac.sv``  CMAC message reads, message buffer, folds, the tag unit's
                            CMAC port (:doc:`cmac`)
``jice_fmt_la_xts.sv``      XTS states of the token generator (:doc:`xts`, "Token
                            generator: XTS states"), built with ``XTS_EN``
==========================  =============================================================

Intake and policy (``jice_fmt_ctxq``):

* ``fmt_job_t`` keeps ``alg`` (``alg_e``) and, for chain jobs, ``src_ptr`` (the blob or
  message pointer), ``axprot`` and ``axcache``; an import's ``imp_attr_t`` travels in the
  kept ``iv`` field (the descriptor's bytes 24..39, which the scheduler passes in
  ``job_t.iv`` for an import) and its blob length in ``pld_len``.
* The policy check on the answer adds the usage rule: ``ALG_GCM`` needs ``USE_GCM``,
  ``ALG_CMAC`` ``USE_CMAC``, ``ALG_XTS`` ``USE_XTS``, ``ALG_KW_IMPORT`` and
  ``ALG_KWP_IMPORT`` ``USE_KEK`` (``ctx_rsp_t.state.usage``); an import also needs
  ``allow_dec`` (an unwrap is a decryption), ``allow_la`` and ``allow_queue[qid]``. A
  failure ends the job with ``ST_POLICY_DENIED``, phase ``PH_DISPATCH``.
* ``fmt_ctx_t.key`` takes ``ctx_rsp_t.ikey`` instead of ``ctx_rsp_t.key`` for a job whose
  tokens use the inverse cipher (an import; XTS adds decryption, which keeps both);
  the answer's other key word is not kept.
* ``hp_we_o`` is raised only for ``ALG_GCM`` jobs (a chain job has no GHASH tokens, so no
  LEN or NULL would clear the job-slot H-power entry, and a KEK's H must not stay there).
* As built: ``fmt_job_t`` also keeps ``ctx`` (the KEK, for the zeroize kill) and the
  request tag ``alg`` (the usage rule and the key choice are made on the answer); the usage
  rule has its ``ALG_CMAC`` and ``ALG_XTS`` rows already, and a reserved ``alg`` never
  passes.

J0 stage: a chain job needs no J0; it is ready at once (a NULL job when its status or policy
failed, as today). As built, a chain job never has field items due, also when its policy
failed (the read DMA plans none), and the prepared record carries ``alg``, the chain-job
flag, ``ctx``, the pointer, the attributes (the kept ``iv``) and the AXI attributes; the
attributes are cleared with the key when the record is handed over with no next job.

Token generator (``jice_fmt_la``), new state:

=========  ===============================================================================
State      Action
=========  ===============================================================================
CHAIN      a chain job: waits for ``copen_ready``; in the cycle its chain-end marker token
           is issued (``TOK_FILL``, ``comp.last`` = 1, ``comp.cend`` = 1, ``comp.chain``
           = ``copen_chain``, a look-aside credit) the chain is opened (``copen_valid``,
           ``fmt_copen_t`` from the current-job registers: the key and key size, the
           direction ``AES_INV`` for an import, pointer, length, attributes); the job
           ends. The current-job key register is then cleared like that of a job that
           only drops items.
=========  ===============================================================================

A chain job has no field items of its own (the read DMA plans none for it, :doc:`rdma`),
so ``items_due`` is 0. An import that ends as a NULL job (status at dispatch, policy, an
abort while current) pulses ``imp_nochain`` to the chain unit with its NULL token. As
built, an abort of the job while it waits in CHAIN ends it with the NULL of an abort
(``ST_ABORTED``, ``PH_NONE``) and ``imp_nochain``; the chain-end marker carries no key
(it bypasses the cipher); ``fmt_copen_t`` has the CMAC fields of :doc:`chain` at zero.

GHASH spacing rule: the chain-end marker has ``comp.last`` set only to write the job-end
marker; ``jice_fmt_gap`` does not take it as a job's last token (the job opens no GHASH
slot), and chain tokens count as tokens of the stream like HKEY and FILL tokens.

Token arbiter: the chain candidate ``cand_o`` is the third input; ``cand_ready`` depends
combinationally on ``tok_ready_i`` and on the first two inputs being idle, like
``hkey_ready_o``. Every token gets ``aes_dir`` (``tok_t.aes_dir``): ``AES_FWD`` for the
inline, HKEY and look-aside tokens, the chain's direction for chain tokens. As built, the
arbiter writes ``AES_FWD`` into every token but a chain token (an inline token's own field
is not looked at), and chain tokens take no credit.

Abort: ``abort_slot_i`` (the registered copy) also goes to the chain unit, which ends a
chain of an aborted slot (:doc:`chain`, "Ends of a chain").

Key bits: the chain key and value arrays, the R array and the return register are key
material (:doc:`chain`; :doc:`ctx`, "Key material outside the context store" and its
next-release rows).

New ports of ``jice_fmt`` (:doc:`../interfaces`, "Formatter"): the return path
(``ret_valid_i``, ``ret_i``), the reads tagged by chain (``crd_req_*``, ``crd_valid_i``,
``crd_i``), the import port (``imp_res_*``, ``imp_done_i``), the zeroize kill (``kill_*``)
and the chain results (``cres_*``); parameters ``CHAINS``, ``KWRAP_EN``, ``CMAC_EN``,
``XTS_EN``. As built: those ports, with ``imp_refused_i`` and ``det_seen_i`` (which the
chain unit's result pick needs for imports too), and the parameters ``CHAINS`` and
``KWRAP_EN``; with ``KWRAP_EN`` = 0 the chain unit is left out and its outputs are tied
off.

Added assertions: the usage rule on every policy check; a chain-end marker only in state
CHAIN and with ``copen_valid``; no ``hp_we_o`` for a chain job; ``aes_dir`` = ``AES_FWD``
on every token but a chain token; one ``imp_nochain`` or open per import job. As built
(all of these): in ``jice_fmt_ctxq`` the usage rule, no KEK for another algorithm and no
other usage for an import, ``hp_we_o`` only for ``ALG_GCM``; in ``jice_fmt_iv`` a chain job
prepared without items or hash; in ``jice_fmt_la`` the marker only in CHAIN with the open,
an open only with ``copen_ready``, no items due in CHAIN, never an open and an
``imp_nochain`` together; in ``jice_fmt`` one of four selects, ``AES_FWD`` on every token
that is not a return token.

Next release: CMAC and XTS jobs
-------------------------------

Built in RTL for ``ALG_CMAC`` (with ``CMAC_EN``; tested by the top-level CMAC tests,
:doc:`cmac`) and for ``ALG_XTS`` (with ``XTS_EN``; tested by the top-level XTS tests at
zonal-gateway, :doc:`xts`). Changes to the modules above and to the
previous section for ``ALG_CMAC`` (:doc:`cmac`) and ``ALG_XTS`` (:doc:`xts`). As built for
CMAC: ``fmt_ctx_t.aux`` (256 bits) holds L in ``aux[255:128]`` for a CMAC job and is zero
for every other job; the prepared record's ``aux`` is 128 bits (the subkey), with ``sg``
and ``sg_cnt`` (``SRC_SG``, ``SGCNT[19:10]``), and ``fmt_job_t`` keeps ``src_sg`` and
``src_cnt``; the J0 stage computes the subkey with ``jice_fmt_pkg::cmac_subkey`` and clears
``aux`` with the key when the record is handed over with no next job; the current-job
registers clear it with the key; ``alg_chain`` (import or CMAC) makes a job a chain job; the
open record carries ``aux``, ``tag_len``, ``sg`` and ``sg_cnt`` for CMAC and zeros for an
import. As built for XTS: below, after the added assertions.

Intake (``jice_fmt_ctxq``):

* ``fmt_ctx_t`` gains ``aux`` (256 bits), loaded from the context answer for these jobs
  only (zero otherwise): CMAC: L = ``ctx_rsp_t.hpow[127:0]`` in ``aux[255:128]``; XTS:
  Key2 = ``ctx_rsp_t.hpow[255:0]``. ``fmt_ctx_t.key`` is the context key, except for an XTS
  decryption, which keeps ``ctx_rsp_t.ikey`` (Key1's inverse-cipher key; the tweaks use
  Key2 forward).
* ``fmt_job_t`` keeps ``du_size`` (XTS) and, for CMAC, ``tag_len``, ``src_sg`` and
  ``src_cnt`` (with ``src_ptr``, already kept for chain jobs); an XTS job's tweak is the
  kept ``iv``.
* Policy: the usage rule of the previous section with ``ALG_CMAC`` needing ``USE_CMAC``
  and ``ALG_XTS`` ``USE_XTS``; direction bits as for GCM (CMAC generate ``allow_enc``,
  verify ``allow_dec``).
* ``hp_we_o`` stays for ``ALG_GCM`` only.

J0 stage (``jice_fmt_iv``): a CMAC job's subkey (K1 or K2 from L, :doc:`cmac`,
"Subkeys") is computed and registered into the prepared record's ``aux``; an XTS job
computes its unit count and opens its XTS chain through the chain unit's ``xopen`` port
(:doc:`xts`, "Tweak chains"), waiting in the stage for ``xopen_ready`` when no chain or
tweak buffer is free; the chain index and buffer go into the prepared record. Jobs that
failed at dispatch or by their policy open nothing.

Token generator (``jice_fmt_la``): a CMAC job is a chain job (state CHAIN of the previous
section; its marker writes a detached job-end marker). An XTS job takes the states XT0,
XDATA, XC1 .. XC4 and XEND of :doc:`xts`, "Token generator: XTS states", with its
registers ``tw_q``, ``tw2_q``, ``pm_q``, ``ublk``, ``xrem``; its tokens carry
``comp.xts``; ``xts_alpha`` (multiplication by alpha) is a function of ``jice_fmt_pkg``.

GHASH spacing rule: XTS tokens, the XTS end marker (``comp.sres``) and the CMAC MAC token
are not GHASH-bound; ``jice_fmt_gap`` counts them as tokens of the stream and takes none
of them as a job's first or last token.

Token arbiter: unchanged (four inputs); the XTS tokens are look-aside candidates (input
4), the XTS tweak tokens and every CMAC token are chain candidates (input 3).

Key bits: ``aux`` is cleared with the key in the response FIFO (at pop), the prepared
record and the current-job registers; ``tw_q``, ``tw2_q`` and ``pm_q`` at XEND (rows in
:doc:`cmac`, "Key material", and :doc:`xts`, "Key material").

New ports of ``jice_fmt``: ``cmac_set_valid_o``, ``cmac_set_o`` (to the tag unit),
``det_seen_i`` (from the write DMA); ``cres_*`` now connects to the write DMA instead of
the look-aside output sequencer (:doc:`../interfaces`, "Next release: chain unit, key
import and algorithms"). As built: ``cmac_set_*`` and the parameter ``CMAC_EN``
(default 0, passed to ``jice_fmt_chain``).

Added assertions: an XTS TEXT token's ``comp.data`` is the tweak of its block; one T_0 pop
per unit; no look-aside XTS token of a job before its T_0 was popped; the CMAC subkey
registered only for ``ALG_CMAC``; ``aux`` zero for every other job. As built (CMAC): L kept
only for a CMAC job (``jice_fmt_ctxq``), the prepared subkey zero for every other job
(``jice_fmt_iv``), an open of another algorithm without subkey and SG flag
(``jice_fmt_la``).

As built for XTS (``XTS_EN``):

* Intake: ``jice_fmt_ctxq`` has the parameter ``XTS_EN``; ``fmt_job_t`` keeps ``du_size``
  (``DU_WHOLE`` without ``XTS_EN``); ``aux`` = Key2 = ``ctx_rsp_t.hpow[255:0]`` and
  ``key`` = ``ctx_rsp_t.ikey`` on decryption, ``ctx_rsp_t.key`` on encryption. Added
  assertions: ``aux`` zero unless CMAC or XTS; Key2 kept for an XTS job; the inverse-cipher
  key kept for an XTS decryption.
* J0 stage: a new state ``S_XOPEN`` holds an XTS job (status ``ST_OK``, policy passed) from
  its entry until its chain is open. The ``xopen_t`` record is a register loaded at the
  entry (Key2 from ``aux``, the key size, the tweak = the kept ``iv``, ``nunits`` from
  ``PLDLEN`` by shifts and a carry-in); Key2 is cleared in it at the open.
  ``xopen_valid_o`` is the open itself: high in a cycle of ``S_XOPEN`` with
  ``xopen_ready_i`` and no ``copen_valid`` of the token generator (which goes first), so
  it is a pulse, not a request held until taken. ``fmt_prep_t`` gains ``du_size``,
  ``xchain`` and ``xbuf`` (from ``xopen_chain_i`` and ``xopen_buf_i`` at the open); an XTS
  job's prepared ``aux`` is zero (Key2 goes only to the chain unit). Added assertions: an
  open only for an XTS job of the configuration with ``nunits`` > 0, only with
  ``xopen_ready`` and without ``copen_valid``, the record stable while it waits, no
  prepared job and no item taken in ``S_XOPEN``. Cover points: the stage waiting for a
  chain or tweak buffer, and waiting a cycle for a chain open of the token generator.
* Token generator: the XTS states are the module ``jice_fmt_la_xts`` (built with
  ``XTS_EN``), which ``jice_fmt_la`` runs in its state ``LA_XTS``; :doc:`xts`, "Token
  generator: XTS states", its "As built" notes. ``jice_fmt_la`` keeps the job's key,
  ``items_due``, the drop after an abort and the job end as for every job.
* Arbiter: the look-aside candidate keeps its own ``aes_dir`` (``AES_INV`` on an XTS
  decryption's TEXT and return tokens); only inline and HKEY tokens are forced to
  ``AES_FWD``. The spacing tracker takes neither the chain-end marker nor the XTS end
  marker (``comp.sres``) as a job's last token, and XTS tokens carry no ``comp.first``. The
  look-aside token-order assertion skips XTS tokens (their order is asserted in
  ``jice_fmt_la_xts``). Added assertions in ``jice_fmt``: ``AES_FWD`` on every token that is
  neither a return token nor an XTS token; XTS and ``sres`` tokens only with ``XTS_EN``,
  only from the look-aside candidate, never with ``comp.first``; ``sres`` only on a FILL
  with ``last`` and without ``cend``.
* Wiring: ``xopen_*`` between ``jice_fmt_iv`` and ``jice_fmt_chain``, ``xtw_*`` and
  ``xrel_*`` between ``jice_fmt_la`` and ``jice_fmt_chain``, inside ``jice_fmt``; the chain
  unit is built with any of ``KWRAP_EN``, ``CMAC_EN`` and ``XTS_EN``, and without all three
  its XTS outputs are tied off like the others.
