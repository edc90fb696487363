Chain unit and return path: ``jice_fmt_chain``
==============================================

Built in RTL for key import (``KWRAP_EN``), for AES-CMAC (``CMAC_EN``, the chain side
of :doc:`cmac`) and for the tweak chains of AES-XTS (``XTS_EN``, the chain side of
:doc:`xts`), in six modules of ``rtl/fmt``: ``jice_fmt_chain.sv`` (the chain table
with the key, value and tweak arrays, the open, the candidate, the return register, the
request port and the ends of a chain), ``jice_fmt_chain_rdy.sv`` (the ready FIFO and its
push arbitration), ``jice_fmt_chain_res.sv`` (the results to the write DMA),
``jice_fmt_chain_kw.sv`` (the key unwrap with its verdict and the import port),
``jice_fmt_chain_cmac.sv`` (the CMAC message reads, message buffer, folds and the tag unit's CMAC
port) and ``jice_fmt_chain_xts.sv`` (the XTS open, the tweak values and their increment, the tweak
tokens' ready condition and the tweak buffers), with the formatter's side (:doc:`fmt`, "Next
release: algorithms, chain jobs and the return path"). At ``jice_top`` it is connected to its
partner units (the route stage's return path, the read DMA's chain path, the key-load sequencer's
import install, the write DMA's detached intake, the tag unit's CMAC port) in both shipped
configurations. Key import is tested by the unit bench (:doc:`../verification`, "Chain unit bench:
key import"; imports only) and by the top-level import tests (``top_import``, ``top_import_fail``,
``top_import_traffic``, ``top_import_err``, ``top_perf_import``); CMAC by the top-level CMAC tests
(:doc:`cmac`, top of the page).

The XTS part of the chain unit (the parameter ``XTS_EN``, default 0 in the module, the
ports ``xopen_*``, ``xtw_*`` and ``xrel_*``, the XTS open, the tweak tokens, the tweak
buffers and the release) is built and tested by the chain unit bench's XTS tests
(``chain_xts``, ``chain_xts_rel``, ``chain_xts_carry``, ``chain_xts_cts``, zonal-gateway;
:doc:`../verification`); whether ``jice_fmt`` and ``jice_top`` build it is said in
:doc:`xts` and :doc:`../interfaces`, "Formatter". Where
the built unit differs in detail from the general description, the text says "as built".

The chain unit is the part of the job formatter (``rtl/fmt``) that runs the work whose next
AES input depends on an earlier AES output: the unwrap of a key import (NIST SP 800-38F,
"Recommendation for Block Cipher Modes of Operation: Methods for Key Wrapping", section 6.2
KW and section 6.3 KWP), the CBC-MAC chain of AES-CMAC (NIST SP 800-38B, :doc:`cmac`) and
the tweak encryptions and ciphertext stealing of AES-XTS (IEEE Std 1619-2018, :doc:`xts`).
One
return path serves them all: a token marked for return leaves the AES, the route stage sends
its output block to the chain unit, and the chain unit forms the next input block of that
chain and offers it to the formatter's token arbiter. Up to ``CHAINS`` chains are open at
once and interleave block by block.

This page specifies the unit completely for key import (the algorithms ``ALG_KW_IMPORT``
and ``ALG_KWP_IMPORT`` of :doc:`../formats`). The chain table, the issue path, the return
path, the reads tagged by chain, the ends of a chain and the results of chain jobs are the
same for CMAC and XTS; the fields and ports that only those algorithms use are named here
and marked "CMAC" or "XTS", and their behaviour is specified on the pages :doc:`cmac` and
:doc:`xts`. CMAC jobs and imports are *chain jobs* (below); an XTS job is an in-order job
of the token generator that uses an *XTS chain* for its tweaks (:doc:`xts`, "Tweak
chains").

.. contents::
   :local:

Parameters
----------

=============  ==================  ================  ====================================
Parameter      zonal-gateway       body-controller   Meaning and elaboration check
=============  ==================  ================  ====================================
``CHAINS``     16                  4                 chains open at once; 2 ..
                                                     ``jice_pkg::MAX_CHAINS`` (16)
``KWRAP_EN``   1                   1                 key import (KW and KWP) built
``CMAC_EN``    1                   1                 AES-CMAC built (:doc:`cmac`)
``XTS_EN``     1                   0                 AES-XTS built (:doc:`xts`)
=============  ==================  ================  ====================================

As built, the module has the parameters ``CHAINS``, ``KWRAP_EN`` and ``CMAC_EN`` (default 1,
as ``jice_fmt_chain_kw`` and ``jice_fmt_chain_cmac`` are built only with their enable) and
``XTS_EN`` (default 0; ``jice_fmt_chain_xts`` is built only with it, and with ``XTS_EN`` =
0 the XTS outputs are tied to 0 and the XTS inputs unused), and elaborates only with one of
the three enables set; ``jice_fmt`` leaves it out and ties its
outputs off with both 0.

``CHAINS`` is at most 16 so that every per-chain array of the unit (the widest is the
chain key array, ``CHAINS`` x 256 bits) stays at or below 4,096 bits and can be read and
written in the cycle of a return without a RAM's read latency (the flop limit of the
memory rule, :doc:`common`). ``jice_pkg::CHAIN_W`` = 4 is the width of a chain index
everywhere. With ``KWRAP_EN``, ``CMAC_EN`` and ``XTS_EN`` all 0 the unit is not built, the
formatter ties its ports off and ``CHAINS`` is not checked. The three enables are
parameters of ``jice_top``, read back in ``CFG2`` (:doc:`../registers`, "Algorithms and
context usage"), with the shipped values of the table above.

Place in the formatter
----------------------

.. code-block:: text

   jice_fmt_la --copen--> jice_fmt_chain <--ret-- jice_route (AES output of a return token)
        |  (chain job handed off,  |  ^  |
        |   then the chain-end     |  |  +--crd_req--> jice_rdma (reads tagged by chain)
        |   marker token)          |  +-----crd_item--
        |                          +--imp_res--> jice_ctx key-load sequencer (install)
        |                          <--imp_done--
        |                          <--kill------ (zeroize of a context)
        |                          +--cres--> jice_wdma detached intake (any order)
        v                          |
   token arbiter: 1 inline, 2 HKEY, 3 chain tokens (cand_*), 4 look-aside --> tok_o --> AES

``jice_fmt_chain`` is one module of ``rtl/fmt`` (its header names its latency and
handshakes like every module of the unit); ``jice_fmt`` instantiates it beside
``jice_fmt_la`` and connects its candidate to the third input of the token arbiter. Its
records are in ``jice_fmt_pkg`` (internal to the formatter) and, where they cross a unit
boundary, in ``jice_pkg`` (:doc:`../interfaces`).

Chain jobs
----------

A look-aside job of ``ALG_CMAC``, ``ALG_KW_IMPORT`` or ``ALG_KWP_IMPORT`` is a chain job
(an ``ALG_XTS`` job is not: :doc:`xts`). The formatter takes it
in job order like every job (context read, policy check, :doc:`fmt`); when it becomes the
current job of ``jice_fmt_la``, the token generator:

1. waits for a free chain (``copen_ready``: a chain is free and the chain-read request
   register holds no request of an earlier open that the read DMA has not taken, so each
   open's first request has its register; the chain index ``copen_chain`` is the lowest
   free one, from a registered priority encoder) and for a look-aside credit; as built,
   the request register of that rule is the import blob's (a CMAC chain's requests have
   their own register in ``jice_fmt_chain_cmac``);
2. in one cycle, issues the job's chain-end marker, a ``TOK_FILL`` token with ``comp.last``
   = 1, ``comp.cend`` = 1 and ``comp.chain`` = the chain, which takes the credit like every
   job's last token, and opens the chain (``copen_valid``): the chain unit loads the
   chain's state from the ``fmt_copen_t`` record (below) and starts the chain's reads; the
   route stage writes the marker into the look-aside output buffer as a job-end marker with
   ``obuf.det`` = 1 (detached);
3. ends the job: the next job becomes current in the next cycle.

So a chain job's AES work runs in the chain while the token generator goes on with the jobs
behind it, and the job is *detached* from the look-aside output order: the output sequencer
passes its marker at once as an end record with ``det`` set (no wait for a result), the
write DMA ends the job's in-order part there and waits for the job's result on its
detached intake, which the chain unit (or, for a CMAC job's normal end, the tag unit) gives
when the chain has ended ("Results of chain jobs"). The scheduler then writes the job's
completion in ring order of its queue. A chain job that fails before step 2 (a status
other than ``ST_OK`` at dispatch, a policy denial) is an ordinary NULL job of the token
generator and opens no chain.

``fmt_copen_t`` (``jice_fmt_pkg``):

===============  ==========  ==================================================================
Field            Width       Meaning
===============  ==========  ==================================================================
``alg``          3           ``alg_e`` of the job
``slot``         ``SLOT_W``  job slot
``ctx``          ``CTX_W``   the job's context (the KEK of an import); for the zeroize kill
``dir``          1           the job's direction (``dir_e``)
``key``          256         the key of the chain's tokens: for an import the KEK's
                             inverse-cipher key (``ctx_rsp_t.ikey``), for CMAC the key
``key_size``     2           key size of ``key``
``aes_dir``      1           ``AES_INV`` for an import, ``AES_FWD`` for CMAC
``ptr``          ``PTR_W``   first byte to read: the blob pointer (``SRCPTR``) of an import,
                             the message or its SG list (``SRCPTR``) of CMAC
``len``          ``LEN_W``   bytes to read: the blob length of an import, ``PLDLEN`` of CMAC
``aux``          128         CMAC: the subkey K1 or K2 (:doc:`cmac`, "Subkeys"); else zero
``tag_len``      5           CMAC: ``TAG_LEN``; else zero
``sg``           1           CMAC: ``SRC_SG``; else zero
``sg_cnt``       10          CMAC: ``SGCNT[19:10]``; else zero
``axprot``       3           the queue's AXI attributes for the chain's reads
``axcache``      4
``attr``         128         ``imp_attr_t`` of an import (target and install attributes)
===============  ==========  ==================================================================

An XTS chain is opened by the J0 stage through its own port with ``xopen_t`` (:doc:`xts`,
"Tweak chains"); in a cycle with both opens the token generator's goes first.

Chain table
-----------

Per chain, in flops (indexed by the chain number):

=============  ============  =============================================================
Field          Width         Meaning
=============  ============  =============================================================
``st``         3             ``chain_st_e``, below
``alg``        3             algorithm of the chain's job
``slot``       ``SLOT_W``    job slot, for the abort vector and the result
``ctx``        ``CTX_W``     the job's context, compared with a zeroize's index
``key_size``   2             key size of the chain's tokens
``aes_dir``    1             ``AES_FWD`` or ``AES_INV`` for the chain's tokens
``cnt``        ``LEN_W``     import: step counter *t* in bits [5:0] (the SP 800-38F index,
                             counting down); CMAC: ``bleft``, blocks still to issue
                             (:doc:`cmac`, "Chain table: CMAC fields"); XTS: tweak tokens
                             still to issue (:doc:`xts`, "Tweak chains")
``ridx``       3             import: *i* - 1 for the R index *i* of the step in flight
                             (0 .. *n* - 1; it addresses ``kw_r``)
``nsemi``      4             import: *n*, the number of 64-bit R words (2 .. 8)
``rd_out``     3             chain read requests not yet ended by their last item (CMAC:
                             up to two message requests, an SG entry and the expected MAC)
``tok_out``    3             tokens of the chain between the arbiter and their return: 0 or
                             1, except an XTS chain (up to ``XTW_DEPTH`` = 4 tweak tokens)
``res_st``     8             result status (``status_e``) once the chain has ended
``res_ph``     4             result phase (``phase_e``)
``dir``        1             as built: the job's direction, for the tokens' ``comp.dir``
``inq``        1             as built: the chain's index is in the ready FIFO
=============  ============  =============================================================

As built: the CMAC fields, with ``cnt`` as ``bleft``, are the per-chain registers of
``jice_fmt_chain_cmac`` (:doc:`cmac`, "Chain table: CMAC fields"), with one more flag per
chain, ``fip`` (a fold of the chain is in the fold path), and the request hold counter and
the registered request size of :doc:`cmac`, "Message reads"; ``rd_out`` counts up to four
CMAC requests. The XTS fields ``cnt``, ``xbuf``, ``inc`` and the tweak value ``ctwk`` are
not per-chain fields but registers of each of the two tweak buffers in
``jice_fmt_chain_xts`` (at most ``XTW_BUFS`` XTS chains are open, one per buffer): the
chain index bound to the buffer, ``cnt`` (16 bits), the tweak value (128 bits), the
increment flag and its word index (2 bits), and a second count of the chain's tokens in
flight beside the table's ``tok_out`` (both count up to ``XTW_DEPTH``). The table's
``tok_out`` of an XTS chain falls only on a return while it is above zero, so the
stealing return (issued by the token generator, not counted) leaves it at zero. An XTS
chain's ``ctx`` is written with 0 (no kill reaches it), its ``aes_dir`` with ``AES_FWD``
and its ``dir`` with ``DIR_ENC`` (``xopen_t`` has no direction; the tweak token's
``comp.dir`` is not used by the return path). For imports, ``cnt``, ``ridx`` and ``nsemi`` are not
per-chain fields but the registers of the one import in flight (in ``jice_fmt_chain_kw``) (``kw_t``,
6 bits, with its next value ``kw_tn``; ``kw_ridx``, 3 bits, with its next value ``kw_rn``;
``kw_nm1`` = *n* - 1), since at most one import chain is open; ``rd_out`` and ``tok_out`` are 3-bit
counters, 0 or 1 for an import. The per-chain ``cnt`` comes with CMAC.

Per-chain arrays, in flops (each at most 4,096 bits by the ``CHAINS`` check):

* chain key array ``ckey``: ``CHAINS`` x 256 bits (zonal-gateway 16 x 256 = 4,096, body-
  controller 4 x 256), the key of the chain's tokens, written at the open, zeroed when the
  chain ends;
* chain value array ``cval``: ``CHAINS`` x 128 bits, the chain's next AES input block while
  the chain is ready to issue (CMAC: also the running value while the chain waits for
  message bytes), zeroed when its token is issued and when the chain ends;
* chain tweak array ``ctwk``: ``CHAINS`` x 128 bits, built with ``CMAC_EN`` or ``XTS_EN``:
  for an XTS chain the next tweak value to encrypt, for a CMAC chain the subkey K1 or K2;
  written at the open, zeroed when the chain ends; as built, the array is built with
  ``CMAC_EN`` only and holds the CMAC subkeys (zero for an XTS chain), and an XTS chain's
  tweak value is its tweak buffer's register (above), two registers in place of
  ``CHAINS``;
* CMAC: the message buffer ``cmsg`` (a ``jice_ram_1r1w``) and the CMAC fields of
  :doc:`cmac`, "Chain table: CMAC fields"; XTS: the two tweak buffers of :doc:`xts`,
  "Tweak chains".

For the one import that can be in flight (imports are serialized by the scheduler and the
key-load sequencer, :doc:`ctx`, "Key import install"), single registers:

* the R array ``kw_r``: 8 x 64 bits, R[1] .. R[8] of the unwrap, ``kw_r[i-1]`` holding
  R[*i*], R word byte 0 in bits [63:56]; the blob's semiblocks C[1] .. C[*n*] are loaded
  into it, the unwrap overwrites them, and it holds the unwrapped plaintext after the last
  step;
* the import attribute register ``kw_attr`` (``imp_attr_t``, 128 bits) and the expected
  plaintext length ``kw_plen`` (7 bits, bytes, a constant table of key size, usage and XPN
  flag), loaded at the open;
* as built: ``kw_a`` (64 bits), A of the last step (the verdict's input), the pad byte
  mask ``kw_mask`` (64 bits, one per byte of P), decoded from ``kw_plen`` and *n* during
  the blob load, and the import record register behind ``imp_res_o``
  ("Install hand-off and serialization").

An assertion checks that at most one chain with an import algorithm is open.

Chain states (``chain_st_e``, 3 bits):

==========  ====  ==========================================================================
State       Code  Meaning
==========  ====  ==========================================================================
``FREE``    0     not open
``LOAD``    1     reads of the chain outstanding before its first step (import: the blob)
``RUN``     2     steps running: a token in flight or ready to issue
``INST``    3     import: ``imp_res`` taken by the key-load sequencer, waiting for
                  ``imp_done``; then ``DONE``
``ENDW``    4     ended early (read error, abort, kill; XTS: released): waiting for
                  ``tok_out`` and ``rd_out`` to fall to 0 (as built: and for its
                  index to leave the ready FIFO); then an import gives its
                  ``imp_res`` and enters ``INST``, an XTS chain is ``FREE``, any other
                  chain ``DONE``. As built, an import also enters ``ENDW`` at its
                  verdict (drained, its ``imp_res`` offered in the next cycle) and
                  leaves it at the take of its ``imp_res``
``DONE``    5     result offered to the write DMA's detached intake ("Results of chain
                  jobs")
==========  ====  ==========================================================================

A chain is freed (``FREE``) when the write DMA takes its result; a CMAC chain that issues
its MAC token is freed in the next cycle (its result comes from the tag unit), an XTS
chain at the end of ``ENDW``. It never leaves
``ENDW`` while a token or a read of it is outstanding, so a freed chain number can be given
to a new job without a stale return or read item reaching it.

Return tokens
-------------

Every token the chain unit issues is a return token, except the MAC token that ends a CMAC
chain (``comp.ret`` = 0, ``comp.mac`` = 1: its output goes to the tag unit, :doc:`cmac`,
"Chain steps"). It is formed from the chain table at the issue:

=====================  ===================================================================
Token field            Value
=====================  ===================================================================
``block``              ``cval[c]``; an XTS chain's tweak token: ``ctwk[c]``
``key``, ``key_size``  ``ckey[c]``, ``key_size[c]``
``aes_dir``            ``aes_dir[c]`` (``AES_INV`` for an import)
``comp.kind``          ``TOK_TEXT`` (a cipher token: the AES enables its registers)
``comp.ret``           1 (0 on the MAC token)
``comp.mac``           1 on the MAC token of a CMAC chain, else 0
``comp.chain``         *c*
``comp.chan``          ``CH_LA``
``comp.slot``          ``slot[c]``
``comp.dir``           the job's direction
``comp.first/last``    0
``comp.nbytes``        16
``comp.data``          0 (nothing of the chain rides the companion FIFO)
=====================  ===================================================================

The route stage sends the AES output block of a token with ``comp.ret`` set, XOR-ed with
the token's ``comp.data`` (zero on every token of the chain unit, so the block itself), to
the chain unit (``ret_valid_o``, ``ret_o`` = {chain, block}) and nothing else: no GHASH
input, no output-buffer entry, no tag unit input (:doc:`route`). The one return token with
a ``comp.data`` other than zero is issued by the token generator, not by the chain unit:
the last full block of an XTS unit that ends in a stolen block (``comp.data`` = its tweak,
:doc:`xts`, "Token generator: XTS states"). As built, the chain unit does not see that
token's issue: it takes a return of an XTS chain with no tweak token in flight as the
stealing return (into the buffer while the chain runs), and after a release it frees the
chain once its own tweak tokens have returned. So the token generator releases a job whose
stealing return is due only once that return is in the buffer (``xtw_valid_o``), after an
abort or a read error in XC2 as well; a stealing return after the release would reach a
freed or reopened chain (:doc:`xts`, "Tweak chains"). No return token writes an output-buffer entry,
so none takes a credit; the stolen block and the tail of XTS stealing, which do write
entries, are look-aside tokens and take a credit each. The AES and the route stage
therefore still never stall.

Issue path
----------

A chain is *ready* when its next input block is in ``cval[c]``. Each time a chain becomes
ready its index is pushed into the ready FIFO (``jice_fifo``, ``CHAINS`` entries of
``CHAIN_W`` bits, flop storage); a chain is in the FIFO at most once (it is pushed only
when it becomes ready and is not in the FIFO: a CMAC or import chain has at most one token
outstanding, an XTS chain is pushed again only after its pop and its tweak increment), so
the FIFO never overflows (asserted). The FIFO's
head chain is the candidate ``cand_*`` of the token arbiter's third input. When the arbiter
takes it (``cand_ready``), the FIFO pops, ``tok_out[c]`` rises and ``cval[c]`` is zeroed
(an XTS chain's ``ctwk[c]`` is incremented instead, :doc:`xts`, "Tweak chains").

As built, the FIFO takes one push per cycle, and the chain that becomes ready by a return
has it; a chain made ready by a CMAC fold in the same cycle, an import's first step (which
waits in its phase) and every CMAC chain that is ready but not in the FIFO follow in that
order, the last from a priority encoder over registered per-chain conditions (:doc:`cmac`,
"Chain steps"). An XTS chain ready for a tweak token (its conditions in :doc:`xts`,
"Tweak chains", all from flops of ``jice_fmt_chain_xts`` and the chain's ``inq``) is one
more bit of that last priority encoder, so it is pushed in the cycle after the pop that
gives its buffer a free word unless a return, a fold, an import's first step or a lower
ready chain has the push port. A CMAC chain's MAC token (the candidate with ``comp.mac``) does not
raise ``tok_out[c]``: it does not return, and the chain is ``FREE`` in the next cycle.

Chains are served in the order they became ready, one token per cycle: no chain waits for
another chain's progress, only for its turn among the chains ready in the same cycles, and
since the AES returns at most one block per cycle the returns of different chains come in
different cycles. A chain that has ended is not pushed again; an ended chain's index still
in the FIFO is popped without a token (the candidate is not offered for it). A candidate
that the arbiter has not taken is withdrawn in the cycle its chain ends (read error, abort
or zeroize kill): ``cand_valid`` falls without ``cand_ready``, so no token of an ended
chain enters the AES. The token arbiter decides from its inputs in each cycle and keeps no
offer, so the withdrawal needs nothing of it; otherwise the candidate stays, unchanged,
until taken (asserted).

Token arbiter order, per cycle (:doc:`fmt`, "Token arbiter and output register"):

1. the inline token;
2. an HKEY request of the H-power unit (install or flush);
3. the chain unit's candidate;
4. the look-aside candidate of ``jice_fmt_la``.

Round trip
----------

A round trip is the time from the cycle the AES accepts a chain's token to the cycle it
accepts the chain's next token. It is the AES latency *L* plus 4 cycles when the arbiter's
inputs 1 and 2 are idle in the issue cycle (*L* = 57 at zonal-gateway for both directions
and every key size, :doc:`aes`; at least 1 + 4 x Nr cycles with the iterative unit):

==========  ===============================  ===============================================
Cycle       Where                            What
==========  ===============================  ===============================================
*a*         AES input (formatter output      the chain's token is accepted
            register)
*a+L*       AES output register              block B with its companion (``ret``, chain c)
*a+L+1*     route stage output register      ``ret_valid_o``, ``ret_o`` = {c, B}; B is the
                                             AES output XOR ``comp.data`` (zero for
                                             chain-unit tokens), not masked
*a+L+2*     chain unit return register       {c, B} registered (``rret_q``); chain c's
                                             fields read from flops by c; the next input
                                             block formed from B (below) and written into
                                             ``cval[c]``; the chain's R word updated; c
                                             pushed into the ready FIFO; ``tok_out[c]``
                                             cleared
*a+L+3*     ready FIFO head, token arbiter   c at the FIFO head; its token (``cval[c]``,
                                             ``ckey[c]``) through the 4:1 arbiter into the
                                             formatter output register
*a+L+4*     AES input                        the next token of chain c is accepted (the
                                             unrolled AES takes a token every cycle)
==========  ===============================  ===============================================

Each cycle in which an inline token or an HKEY request takes the arbiter while chain c is at
the FIFO head adds one cycle; each chain ahead of c in the FIFO adds one; the iterative AES
adds the cycles its input is not ready. The step of the last return (the verdict of an
unwrap, below) is taken in *a+L+2* and *a+L+3*, inside the round trip.

Reads tagged by chain
---------------------

A chain reads its data through the read DMA's chain path (:doc:`rdma`, "Next release:
reads tagged by chain"), never through the in-order field stream of the look-aside jobs, so a chain
that reads a long message holds no other job's fields. The rules, the same for an import blob and a
CMAC message (CMAC chooses what each request covers, :doc:`cmac`, "Message reads"; XTS chains read
nothing: an XTS job's payload is in the in-order field stream):

* A request (``crd_req_t``: chain, slot, address, length 1 .. 256 bytes, field, the
  ``cont``, ``fend`` and ``sgl`` flags, AXI attributes) is made only when the chain has
  room for all of its bytes (import: the blob, 24 .. 72
  bytes, goes into the R array and ``cval[c]``, one request); the chain unit
  therefore takes every item (``crd_valid_i`` has no ready), which keeps the chain ring of
  the read DMA draining.
* A request's bytes come back in order as dense 16-byte items (``crd_item_t``) tagged by
  chain, echoing the request's ``fld`` and ``sgl``. Requests of one chain are answered in
  request order; items of different chains may interleave.
* Fields across requests: a request with ``cont`` = 1 continues the chain's open field,
  whose partial bytes the read DMA's realigner carries per chain; a request with ``fend`` =
  1 ends the field (its last item may be short). So the items of a field are dense 16-byte
  words across requests, only the field's last may be short, and a request need not cover
  a multiple of 16 bytes (CMAC over SG segments). An import's blob is one request with
  ``cont`` = 0 and ``fend`` = 1; an SG entry request (``sgl`` = 1) is its own field and
  leaves the carry of the chain's open field untouched.
* Each request ends with exactly one item with ``last`` set: its last data item; or, when
  the request's last bytes stay in the carry (``fend`` = 0), an empty item (``nbytes`` 0,
  ``err`` = ``ST_OK``); or an error item (``err`` = ``ST_RD_SLVERR`` or ``ST_RD_DECERR``,
  ``nbytes`` 0) after which nothing more of that request comes (the carry is then
  cleared). ``rd_out[c]`` counts the chain's requests not yet ended.

Import: the blob request of ``len`` bytes at ``ptr`` is made at the open (state ``LOAD``).
Item *k* of the blob holds semiblocks C[2k] (bits [127:64]) and C[2k+1] (bits [63:0]); C[0]
is the initial value A, loaded into ``cval[c]`` bits [127:64], and C[1] .. C[*n*] into the
R array. An item with 8 bytes (odd semiblock count) fills only C[2k]. The last item makes
the first step ready.

Key unwrap
----------

Notation (NIST SP 800-38F, section 6.1, the unwrapping function W^-1, in its indexed form,
which gives the same output as the standard's rotating form): the blob has *n* + 1
semiblocks C[0] .. C[*n*] (*n* = ``BLOB_LEN`` / 8 - 1, 2 .. 8); A = C[0]; R[*i*] = C[*i*];
*s* = 6*n* steps. ``CIPH^-1_KEK`` is the AES inverse cipher under the KEK (the chain's
tokens carry ``AES_INV`` and the KEK's inverse-cipher key).

Step order: for *j* = 5 down to 0, for *i* = *n* down to 1, with *t* = *n* x *j* + *i*
(so *t* runs *s*, *s* - 1, .. 1):

   B = CIPH^-1_KEK((A XOR [t]_64) || R[i]);  A = MSB_64(B);  R[i] = LSB_64(B).

The chain keeps *t* in ``cnt[5:0]`` and *i* - 1 in ``ridx``; both count down, and *i*
wraps from 1 to *n* (a compare with zero and a load of *n* - 1, no modulo). A is not stored
between steps: it travels in the token's block and comes back in B.

Forming the input of each step:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Step
     - AES input block (bits [127:64] || bits [63:0])
   * - first (*t* = *s*, *i* = *n*)
     - (C[0] XOR [s]_64) || R[*n*], from ``cval`` and the R array, when the blob's last item
       has been taken
   * - each next step (*t'* = *t* - 1; *i'* = *i* - 1, or *n* when *i* = 1)
     - on the return of B for (*t*, *i*): R[*i*] = B[63:0] is written; the next block is
       (B[127:64] XOR [t']_64) || R[*i'*]; R[*i'*] is read from the R array (it was last
       written *n* - 1 steps before, and *i'* differs from *i* since *n* >= 2)

[t]_64 has at most 6 significant bits (*s* <= 48), so the XOR touches block bits [69:64]
only. The step's returned block is the step's only input to the next one, so one token of
the chain is in flight at a time and the *s* steps take *s* round trips.

Example, a 256-bit key (``BLOB_LEN`` = 40, *n* = 4, *s* = 24): steps *t* = 24, 23, 22, 21
use R[4], R[3], R[2], R[1]; *t* = 20 .. 17 again R[4] .. R[1]; and so on down to *t* = 4
.. 1.

Verdict, on the return of step *t* = 1 (cycle *a+L+2* of that step: the check inputs are
registered, and the verdict register is loaded in *a+L+3*): A = B[127:64] and the
plaintext P = R[1] || .. || R[*n*] (R[1] = B[63:0]). ``kw_plen`` is the plaintext length
that the install attributes need (:doc:`../formats`, "Key import descriptor", the blob
lengths).

* ``ALG_KW_IMPORT`` (SP 800-38F, section 6.2, KW-AD): pass when A = ICV1 =
  0xA6A6A6A6A6A6A6A6.
* ``ALG_KWP_IMPORT`` (SP 800-38F, section 6.3, KWP-AD): pass when A[63:32] = ICV2 =
  0xA65959A6, the length A[31:0] equals ``kw_plen``, and the 8*n* - ``kw_plen`` pad bytes
  at the end of P are zero. The blob length is fixed by the attributes (8 x ceil(``kw_plen``
  / 8) + 8), so a length equal to ``kw_plen`` also meets the standard's bound 0 <= padlen
  <= 7; a length that the standard would accept but that differs from ``kw_plen`` fails
  too, since the key would not fit the install attributes. KWP with one semiblock of
  plaintext (a 16-byte blob, the standard's single-block case) never occurs: no install
  needs fewer than 16 bytes.

Every comparison is made on every unwrap, all in the same cycle, and the verdict is their
AND: the time and the path of a failure do not depend on which check failed or on any
value. The status does not say which check failed (one code, ``ST_UNWRAP_FAIL``, phase
``PH_NONE``), so the result is no oracle on the padding or the length.

The plaintext layout (:doc:`../formats`, "Key import descriptor"): P byte 0 = R[1] bits [63:56]; the
key's ``key_size`` bytes first, then for an XPN context the 12 salt bytes, for an XTS
context Key2 (the same size as the key), then for KWP the zero pad.

Install hand-off and serialization
----------------------------------

The chain unit has one import port to the key-load sequencer of ``jice_ctx`` (:doc:`ctx`,
"Key import install"). The scheduler takes an import only with the sequencer reserved
for it, so exactly one import is between its take and its slot release, and the
sequencer waits for this port's message.

* Pass: in the cycle after the verdict the chain unit offers ``imp_res_o`` with
  ``install`` = 1: the target context, key size, usage, policy, XPN flag and SSCI from
  ``kw_attr``; the key, the salt (XPN) and Key2 (XTS) from P, bits beyond the key size
  zero. The sequencer takes it (``imp_res_ready_i``) into its command registers in one
  cycle; in the cycle after the take the chain unit writes zeros into the R array, the
  return register and ``kw_attr``, and the chain enters ``INST``. The key goes from the
  chain unit's flops to the sequencer's command registers over this internal port, never to
  memory, to a software-visible register or to the AXI or APB bus. The AES cipher registers
  keep values of the last steps (parts of the new key) until later tokens or a zeroize's
  flush reload them, as they keep the round keys of every install's HKEY token; no flush is
  pushed on a pass.
  As built, ``imp_res_o`` is a register (the import record): it is loaded in the verdict
  cycle (*a+L+3*) from P and ``kw_attr`` and offered from *a+L+4*; in the same cycle the R
  array, ``kw_a`` and ``kw_attr`` are written with zeros (on a pass as on a fail), and the
  return register is zero already (it is zeroed in the cycle after each return). The
  record is written with zeros in the cycle after its take. So from the verdict on the
  unwrapped key is held in one place only, the record, until the sequencer takes it.
* Fail: in the cycle after the verdict the chain unit writes zeros into the R array, the
  return register, ``cval[c]`` and ``ckey[c]``, and offers ``imp_res_o`` with ``install``
  = 0, ``flush`` = 1 and all key fields zero; result ``ST_UNWRAP_FAIL``, ``PH_NONE``. The
  sequencer pushes the AES flush (the zero-key flush tokens of a zeroize, which also reload
  the formatter output register and the route stage's side register) and then answers
  ``imp_done_o``: only then is the result offered, so the completion follows the clearing
  of every copy of an unwrapped bit. The target context is not touched: the sequencer sets
  no hold on it and writes none of its words.
* An import chain that ends before its verdict (a read error of the blob, or an abort; a
  zeroize of its KEK cannot start while the sequencer is reserved) offers ``imp_res_o``
  with ``install`` = 0, and ``flush`` = 1 when at least one step was issued (intermediate
  values in the AES), else ``flush`` = 0.
* An import job that opens no chain (status at dispatch, policy denied, aborted before its
  open) is ended by the token generator with its NULL token; it pulses ``imp_nochain`` to
  the chain unit, which offers ``imp_res_o`` with ``install`` = 0, ``flush`` = 0, so that
  the sequencer's reservation ends for every import the scheduler took.
* The result of an import chain is offered after ``imp_done_i``: ``ST_OK`` once the
  install has written the target and made it valid, ``ST_KEY_REFUSED`` (``PH_NONE``) when
  ``imp_refused_i`` comes with ``imp_done_i`` (an XTS key pair with Key1 equal to Key2: the
  sequencer refused the install, left the target untouched and pushed the AES flush,
  :doc:`ctx`, "Next release: CMAC and XTS"), else the chain's failure status. So the
  completion of an import is written after the install has ended.

Ends of a chain
---------------

A chain of a chain job (CMAC, import) ends with exactly one result, for any of these
causes (a CMAC chain's normal end, at its MAC token, and the end of an XTS chain, at its
release, are specified in :doc:`cmac`, "Ends of a CMAC chain", and :doc:`xts`, "Tweak
chains"); at the end it issues no more tokens and requests no more reads, ``ckey[c]``,
``cval[c]`` and ``ctwk[c]`` are written with zeros
(and for an import the R array, ``kw_attr`` and the return register), and it waits in
``ENDW`` for its outstanding token and reads, whose returns and items it discards, before
it offers the result (an import chain first gives its ``imp_res`` and waits in ``INST`` for
``imp_done``):

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Cause
     - Result
     - Notes
   * - job end (import pass)
     - ``ST_OK``, ``PH_NONE``
     - after ``imp_done_i``
   * - unwrap check failed
     - ``ST_UNWRAP_FAIL``, ``PH_NONE``
     - after ``imp_done_i`` (the AES flush done)
   * - install refused (import of an XTS key pair with Key1 = Key2)
     - ``ST_KEY_REFUSED``, ``PH_NONE``
     - after ``imp_done_i`` with ``imp_refused_i`` (the AES flush done)
   * - read error
     - the item's ``err``, ``PH_BLOB``
     - import; CMAC: ``PH_PLD``, ``PH_SG`` or ``PH_ETAG`` by the item's field
   * - SG list total wrong
     - ``ST_SG_MISMATCH``, ``PH_SG``
     - CMAC with a source SG list
   * - abort
     - ``ST_ABORTED``, ``PH_NONE``
     - ``abort_slot`` set for the chain's slot (a flush of the job's queue), seen in any
       state before ``INST``; an import in ``INST`` is past the point of abort and
       completes
   * - zeroize of the chain's context
     - ``ST_CTX_INVALID``, ``PH_NONE``
     - ``kill_valid_i`` with ``kill_ctx_i`` = ``ctx[c]``, or ``kill_all_i``: CMAC chains;
       never an import chain (the sequencer is reserved while it runs) and never an XTS
       chain (its job runs to its end, which the zeroize's drain waits for)

The first cause wins; a later one changes nothing. As built, causes in the same cycle
rank read error, abort, kill; an import's verdict is its end, so an abort seen in the
verdict's own cycle (*a+L+3*) wins over it (``imp_res`` without install, with the flush),
and one seen after it changes nothing; a kill that named a running import's KEK would end
it like a CMAC chain (``ST_CTX_INVALID``), which an assertion checks never happens. The result
(``chain_res_t``: slot, status, phase, ``nbytes`` and ``data`` zero) is offered to the write DMA
("Results of chain jobs"); the chain is ``FREE`` when the write DMA takes it.

Results of chain jobs
---------------------

A chain job is detached from the look-aside output order at its open: its chain-end marker
becomes, at the head of the look-aside output buffer, an end record with ``det`` = 1 that
the output sequencer emits at once (:doc:`route`, "Next release: return path"), and the
write DMA ends the job's in-order part there (no data, no done) and sets the slot's bit
of ``det_seen`` (:doc:`wdma`, "Next release: detached chain jobs and the MAC write"). The
job's result reaches the write DMA's detached intake later, from one of two sources:

* the tag unit's CMAC result FIFO, for a CMAC job that issued its MAC token (``OK`` or
  ``AUTH_FAIL``, with the MAC on a generate: :doc:`tag`, "Chain MAC compare");
* the chain unit's result port ``cres_*``, for every other end: an import's result after
  ``imp_done_i``, and every early end of a CMAC chain (read error, SG mismatch, abort,
  kill).

``cres_*``: among the chains in ``DONE`` whose slot has its ``det_seen_i`` bit set, a
registered round-robin pick offers one (``cres_valid_o``, ``cres_o`` from the picked
chain's flops); ``cres_ready_i`` takes it and the chain is ``FREE`` in the next cycle. A
result never waits for another chain's result. ``det_seen_i`` is set long before a result
in practice (the marker passes the output buffer within its depth of entries, while a
result needs at least a read and a round trip); the rule only orders the two when the
look-aside output is held back by the write side.

So a long chain job holds no job of another queue: the jobs behind it in the look-aside
channel emit their output and are reported done by the write DMA in their own time, and the
scheduler writes completions in ring order per queue (:doc:`sched`, "Next release:
completions in ring order per queue"). Within the chain job's own queue the jobs
dispatched after it complete after it.

Zeroize. ``kill_valid_i`` pulses in the cycle the zeroize clears the context's valid flag
(:doc:`ctx`); the chains of that context end at once, so the zeroize's drain wait ends once
their jobs have completed, and no copy of the context's key stays in the chain key
array. Reset (``rst_ni``) frees every chain; the data arrays are not reset and are read only
for open chains.

Ports
-----

.. code-block:: systemverilog

   module jice_fmt_chain #(
     parameter int unsigned CHAINS    = 16,
     parameter bit          KWRAP_EN  = 1'b1,
     parameter bit          CMAC_EN   = 1'b1,
     parameter bit          XTS_EN    = 1'b1
   ) (
     input  logic clk_i, input logic rst_ni,
     // chain open from the look-aside token generator (jice_fmt_la)
     output logic                          copen_ready_o,   // a chain free, no request held
     output logic [jice_pkg::CHAIN_W-1:0]  copen_chain_o,   // lowest free chain (flops)
     input  logic                          copen_valid_i,
     input  jice_fmt_pkg::fmt_copen_t      copen_i,
     input  logic                          imp_nochain_i,   // pulse: an import ended as a
                                                            // NULL job, opened no chain
     input  logic [jice_pkg::MAX_SLOTS-1:0] abort_slot_i,   // registered copy of jice_fmt's
     // candidate to the token arbiter (third input)
     output logic                          cand_valid_o,
     input  logic                          cand_ready_i,
     output jice_pkg::tok_t                cand_o,
     // return path from the route stage (no backpressure)
     input  logic                          ret_valid_i,
     input  jice_pkg::chain_ret_t          ret_i,
     // reads tagged by chain (jice_rdma)
     output logic                          crd_req_valid_o,
     input  logic                          crd_req_ready_i,
     output jice_pkg::crd_req_t            crd_req_o,
     input  logic                          crd_valid_i,     // no backpressure
     input  jice_pkg::crd_item_t           crd_i,
     // import install (jice_ctx key-load sequencer)
     output logic                          imp_res_valid_o,
     input  logic                          imp_res_ready_i,
     output jice_pkg::imp_res_t            imp_res_o,
     input  logic                          imp_done_i,      // pulse
     input  logic                          imp_refused_i,   // with imp_done_i: the install
                                                            // was refused (XTS Key1 = Key2)
     // zeroize kill (jice_ctx)
     input  logic                          kill_valid_i,    // pulse
     input  logic                          kill_all_i,
     input  logic [jice_pkg::CTX_W-1:0]    kill_ctx_i,
     // results of chain jobs to the write DMA's detached intake, any chain in DONE
     input  logic [jice_pkg::MAX_SLOTS-1:0] det_seen_i,     // slot's in-order part passed
     output logic                          cres_valid_o,
     input  logic                          cres_ready_i,    // taken: the chain is freed
     output jice_pkg::chain_res_t          cres_o,
     // CMAC: the tag unit's slot registers (direction, tag length, expected MAC)
     output logic                          cmac_set_valid_o, // no backpressure
     output jice_pkg::tag_cmac_t           cmac_set_o,
     // XTS: open from the J0 stage (jice_fmt_iv)
     output logic                          xopen_ready_o,   // a chain and a buffer free
     output logic [jice_pkg::CHAIN_W-1:0]  xopen_chain_o,   // flops
     output logic                          xopen_buf_o,     // tweak buffer (flops)
     input  logic                          xopen_valid_i,
     input  jice_fmt_pkg::xopen_t          xopen_i,
     // XTS: tweak buffers to the token generator (jice_fmt_la)
     output logic [jice_pkg::XTW_BUFS-1:0] xtw_valid_o,     // head word held
     output logic [127:0]                  xtw_o [jice_pkg::XTW_BUFS],
     input  logic [jice_pkg::XTW_BUFS-1:0] xtw_pop_i,
     input  logic                          xrel_valid_i,    // pulse: the job ends
     input  logic                          xrel_buf_i       // its buffer (its chain)
   );

As built (``rtl/fmt/jice_fmt_chain.sv``): the four parameters (``XTS_EN`` with default 0)
and every port above, with the names, widths and meanings listed; the XTS ports are
connected to ``jice_fmt_chain_xts`` with ``XTS_EN`` and tied off without it.
``xopen_chain_o`` names the highest free chain (``copen_chain_o`` the lowest), so the two
opens of one cycle take different chains whenever two are free; both are registered from
the next-state free flags, and ``xopen_buf_o`` (the lower free buffer) from the next-state
buffer flags. A buffer is free again in the cycle its chain leaves ``ENDW``.
The chain read port carries two request registers, the import blob's (loaded at the open)
and the CMAC one of ``jice_fmt_chain_cmac``: the one offered stays offered until taken
(a registered select), else the blob goes first.

The CMAC ports are specified in :doc:`cmac`, "Ports added by CMAC", the XTS ports in
:doc:`xts`, "Tweak chains"; with ``CMAC_EN`` = 0 or ``XTS_EN`` = 0 they are tied off and
their logic is not built. ``jice_fmt`` passes ``ret_*``, ``crd_*``, ``imp_*``, ``kill_*``,
``det_seen_i``, ``cres_*`` and ``cmac_set_*`` through to its own ports
(:doc:`../interfaces`, "Formatter"); the XTS ports stay inside the formatter.

Records in ``jice_pkg``:

=================  ===================================================================
Record             Fields (bits, from the top)
=================  ===================================================================
``chain_ret_t``    ``chain`` (``CHAIN_W``), ``block`` (128): the AES output of a return
                   token
``crd_req_t``      ``chain``, ``slot``, ``addr`` (``PTR_W``), ``len`` (9, 1 .. 256),
                   ``fld`` (``fld_e``: ``FLD_PLD`` for a blob, a message or an SG entry,
                   ``FLD_TAG`` for a CMAC expected MAC), ``cont`` (1), ``fend`` (1),
                   ``sgl`` (1), ``axprot`` (3), ``axcache`` (4)
``crd_item_t``     ``chain``, ``fld``, ``sgl`` (both echoed from the request), ``data``
                   (128, internal block order, zero beyond ``nbytes``), ``nbytes``
                   (``NBYTES_W``, 0 .. 16), ``last`` (1), ``err`` (``status_e``)
``imp_res_t``      ``install`` (1), ``flush`` (1), ``tgt`` (``CTX_W``), ``key_size``,
                   ``usage`` (``usage_e``), ``policy`` (``policy_t``), ``xpn`` (1),
                   ``salt`` (``ctx_salt_t``: SSCI and salt), ``key`` (256), ``key2`` (256)
``chain_res_t``    ``slot``, ``status`` (``status_e``), ``phase`` (``phase_e``),
                   ``nbytes`` (``NBYTES_W``), ``data`` (128): the result of a chain job
                   (CMAC generate: the MAC and its length)
``tag_cmac_t``     ``slot``, ``dir``, ``tag_len`` (``TAGLEN_W``), ``exp`` (128), ``clr``
                   (1): :doc:`cmac`, "Ports added by CMAC"
=================  ===================================================================

Timing
------

Every output port is a flop except two selects (as built, ``copen_ready_o`` and
``copen_chain_o`` are registered from the next-state free flags, so a chain opened in one
cycle is not named in the next): ``cand_o`` (the FIFO head register selects
the chain's ``cval`` and ``ckey`` entries, a ``CHAINS``:1 multiplexer, followed by the
arbiter's 4:1 multiplexer into the formatter output register; for an XTS chain ``ctwk``
in place of ``cval``; as built, a 2:1 multiplexer after the ``cval`` select takes the
tweak register of the head chain's buffer, chosen by comparing the head index with the
two buffers' chain indices) and ``cres_o`` (a ``CHAINS``:1 multiplexer of flops by the registered
pick; the pick is a round-robin over ``CHAINS`` request bits, each the AND of the chain's
``DONE`` and the ``det_seen_i`` bit of its slot, a ``MAX_SLOTS``:1 select of a register by
the chain's slot field, registered a cycle ahead). The
return cycle (*a+L+2*) is: the return register, an 8-bit XOR of the step count, an 8:1
multiplexer of the R array by the registered next index, the ``cval`` write. The verdict is
a 64-bit compare, a 32-bit compare of the length and an AND-OR of the pad bytes against a
mask decoded at the open from ``kw_plen``, registered. Step counters are 6 and 3 bits, with
their next values registered a step ahead. No add wider than 6 bits; no RAM (XTS: one
32-bit incrementer per word of each tweak register, enabled by the registered word index,
so no multiplexer precedes the add and only the register's enable follows it; the
carry-out is the AND of the word's bits, registered into the next word index; the
16-bit ``cnt`` decrement and 3-bit counts). As built, the
FIFO head is the head word of a ``jice_fifo`` (a multiplexer of its flop storage by its
read pointer register) ahead of the ``CHAINS``:1 select; the verdict register is the import
record itself, loaded with the key fields gated by the verdict, so the verdict cycle is the
compare, the AND and the gate of 512 bits.

Import time at zonal-gateway
----------------------------

Target: unwrapping a 256-bit key under an AES-256 KEK finishes within 24 x (*L* + 4) =
24 x 61 = 1,464 cycles plus the install's own time. The budget, counted from the cycle the
AES accepts the first step's token, with no inline token or HKEY request in the chain's
issue cycles and the target context idle:

.. list-table::
   :header-rows: 1
   :widths: 56 14 30

   * - Interval
     - Cycles
     - Source
   * - 24 steps, each a round trip *L* + 4
     - 1,464
     - "Round trip"
   * - verdict and hand-off: inside the last round trip (*a+L+2*, *a+L+3*; ``imp_res``
       offered in *a+L+4*)
     - 0
     - "Key unwrap"
   * - install: drain, INSTALL operation, HKEY token, H powers (``LANES`` = 4), HPOW and
       inverse-cipher key write, to ``imp_done``
     - 94 .. 105
     - :doc:`ctx`, "Timing and latencies"
   * - total from the first step to the target valid
     - <= 1,570
     -

Before the first step: the descriptor take to the formatter (about 6 cycles plus the jobs
ahead), the KEK's context read (2), the open (1), the blob read (one AR, the 50-cycle read
latency, 3 beats, the realigner: about 58), the first step ready (1). After
``imp_done``: the result at the marker (1), the end record and the write DMA's done (about
4, no write), the completion (about 20). ``top_perf_import`` (zonal-gateway, the engine
otherwise idle, three imports) measures the cycles from the first step's acceptance to the
end of the install (the key-load port's ready rising again, the cycle after ``imp_done``)
and fails above 1,570; it also prints the mean step round trip and the doorbell to the
completion. ``make test TESTS='^top_perf_import$' CONFIG=zonal-gateway`` measures 1,558
cycles, with a step round trip of 61 cycles (*L* + 4).

Under inline traffic each inline token issued while the chain's token waits delays the
step by one cycle; inline tokens have strict priority, so a saturated inline port can hold
an unwrap as long as it holds the look-aside channel.

Assertions
----------

* ``copen``, ``cand``, ``crd_req``, ``imp_res`` and ``cres`` handshakes (``JICE_ASSERT_HS``);
  ``cand_o`` known while valid.
* An open only of a ``FREE`` chain; ``copen_chain_o`` names a free chain while
  ``copen_ready_o``.
* At most one chain with an import algorithm open; ``imp_res`` offered at most once per
  import job (open or ``imp_nochain``), and never while the previous one waits for
  ``imp_done_i``.
* A return only for a chain with ``tok_out`` set (``ret_i.chain``), or for the XTS chain
  of a job whose stealing return token the generator issued; at most one token per chain in
  flight, except an XTS chain (``tok_out`` plus its buffer's words at most
  ``XTW_DEPTH``); the ready FIFO never overflows and holds no chain twice.
* A read item only for a chain with ``rd_out`` above zero; ``rd_out`` and ``tok_out`` never
  wrap; within a field every item but the field's last has 16 bytes; no read request of an
  XTS chain.
* Import: ``cnt`` in 1 .. 48 and ``ridx`` below ``nsemi`` while ``RUN``; the first step
  only after the blob's last item; *s* = 6 x ``nsemi`` steps issued before the verdict.
* A result offered only in ``DONE``, only with ``tok_out`` = 0 and ``rd_out`` = 0 and only
  with its slot's ``det_seen_i`` bit set; an import's result only after ``imp_done_i``;
  ``cres_o.slot`` equals the chain's slot; no result of a CMAC chain that issued its MAC
  token, and none of an XTS chain.
* Key material: ``ckey[c]``, ``cval[c]`` and ``ctwk[c]`` zero in ``FREE``, ``ENDW``,
  ``INST`` and ``DONE``; the R array, the return register and ``kw_attr`` zero in the cycle after
  the
  ``imp_res`` handshake and whenever no import chain is open; ``imp_res_o`` key fields zero
  when ``install`` = 0.

As built (``jice_fmt_chain``, ``jice_fmt_chain_res`` and ``jice_fmt_chain_kw``; the XTS
ones below; the CMAC ones: :doc:`cmac`, "Assertions"): the ``crd_req``,
``imp_res`` and ``cres`` handshakes; the candidate held and stable until taken unless its
chain ends meanwhile (an ended chain's index leaves the FIFO without a token, so the plain
handshake rule does not apply); an open only with ``copen_ready_o`` and only of a free
chain, the named chain free and below ``CHAINS``; only import opens, of a blob length of
the table, with ``AES_INV``; one import open at a time; one ``imp_res`` source per cycle
and none while the previous record waits or its ``imp_done_i`` is due; ``imp_nochain_i``
with no import open; ``imp_done_i`` only while due, ``imp_refused_i`` only with it; returns
and items only for a chain with a token or a read outstanding, chain indices below
``CHAINS``, dense items, error items empty and last; the FIFO push with room and of a chain
not in it; *t* in 1 .. 48 and *i* - 1 below *n* while running; no zeroize kill of a live
import chain; a result only of a drained chain in ``DONE`` with its slot's ``det_seen_i``
bit, with the chain's slot; ``tok_out`` at most 1, ``rd_out`` at most 1 for an import and 4
for CMAC; ``ENDW`` left only drained; one return push per cycle; a CMAC chain free in the
cycle after its MAC token; an import's ``DONE`` only from ``INST`` with ``imp_done_i``; the
key, value and import registers zero as above (for chains opened since reset: the data
arrays are not reset), the return register zero in every cycle without a return, the record
zero after its take, and 6*n* steps issued before the verdict. In ``jice_fmt``: only chain
tokens with ``AES_INV``, chain tokens of the look-aside channel without ``comp.last``.

XTS, as built (``jice_fmt_chain`` and ``jice_fmt_chain_xts``, with ``XTS_EN``): an XTS
open only with ``xopen_ready_o``, of a free chain below ``CHAINS`` into a free buffer, with
1 .. 32,768 units, and never of the chain that the token generator opens in the same
cycle; at most ``XTW_BUFS`` XTS chains not ``FREE``; the two buffers bound to different
chains; ``xrel`` only of a live buffer; no read request and no read item of an XTS chain;
a return of an XTS chain with ``tok_out`` = 0 only while it runs (the stealing return);
``tok_out`` at most ``XTW_DEPTH`` for an XTS chain; per buffer ``tok_out`` plus the words
held at most ``XTW_DEPTH``, no return written into a full buffer, a pop only of a valid
head, a tweak token only while ``cnt`` is above zero and never while the increment runs,
the stealing return only after the chain's last tweak token, tokens issued plus ``cnt``
equal to ``nunits`` while the chain runs; the tweak register and every buffer word zero
from the release on, and ``ckey[c]`` and ``cval[c]`` with the rules above.

Cover points
------------

For ``dv/coverage/cover_points.txt`` (``JICE_COVER`` in the RTL):

* a KW and a KWP import passing, for each key size of the configuration and each usage
  (GCM, GCM with XPN, CMAC, XTS where built, KEK);
* ``ST_UNWRAP_FAIL`` by the integrity value, by the KWP length and by a pad byte;
* a read error on the blob (SLVERR, DECERR); an abort in ``LOAD``, in ``RUN`` and in
  ``INST`` (ignored);
* two chains ready in the same cycle; a chain token waiting for an inline token; a chain
  ended with a token in flight (``ENDW`` with ``tok_out``);
* an import NULL job (``imp_nochain``); a key-load request waiting while an import holds
  the sequencer; an XTS key pair import refused (``ST_KEY_REFUSED``);
* a result waiting for its slot's ``det_seen_i``; two results offered in consecutive
  cycles; the CMAC and XTS points of :doc:`cmac`, "Cover points", and :doc:`xts`, "Cover
  points".

As built, ``JICE_COVER`` properties of ``jice_fmt_chain_kw`` (the unwrap's points; the
blob, abort, ``ENDW`` and result points are of ``jice_fmt_chain``): ``c_pass_kw``, ``c_pass_kwp``,
``c_pass_ks128``, ``c_pass_ks192``, ``c_pass_ks256``, ``c_pass_gcm``, ``c_pass_xpn``,
``c_pass_cmac``, ``c_pass_kek``, ``c_pass_xts`` (a pass per algorithm, key size and
usage, not crossed), ``c_fail_icv``, ``c_fail_len``, ``c_fail_pad``,
``c_blob_slverr``, ``c_blob_decerr``, ``c_abort_load``, ``c_abort_run``,
``c_abort_inst``, ``c_endw_tok``, ``c_imp_nochain``, ``c_imp_wait`` (the record waiting
for the sequencer), ``c_refused``, ``c_res_wait_det``; of ``jice_fmt``: ``c_ch_wait_il``
(a chain token waiting for an inline token); of ``jice_fmt_la``: ``c_chain_wait`` (a chain
job waiting for a free chain) and ``c_imp_nochain``. Two chains ready in the same cycle and
two results in consecutive cycles need two chain jobs open at once, which imports alone
never have (one import at a time): they are the CMAC points ``c_cm_two_ready`` and
``c_cm_res_two`` of ``jice_fmt_chain`` (:doc:`cmac`, "Cover points"). The key-load request
waiting for an import is a point of the key-load sequencer. Listed in
``dv/coverage/cover_points.txt`` (both configurations, ``c_pass_ks192`` at zonal-gateway
only; under the module that has them, ``jice_fmt_chain_kw`` or ``jice_fmt_chain``):
``c_pass_kw``, ``c_pass_kwp``, ``c_pass_ks128``, ``c_pass_ks192``, ``c_pass_ks256``,
``c_pass_gcm``, ``c_pass_xpn``, ``c_pass_kek``, ``c_fail_icv``, ``c_fail_len``,
``c_fail_pad``, ``c_blob_slverr``, ``c_blob_decerr``, ``c_imp_nochain``, and of the
key-load sequencer ``imp_install_c``, ``imp_flush_c``, ``imp_none_c`` and ``kill_c``. Not
listed: ``c_pass_cmac``, ``c_pass_xts`` and ``c_refused`` (an import refused for an XTS
pair with Key1 equal to Key2, zonal-gateway only), and the abort, ``ENDW``, wait,
``c_ch_wait_il`` and ``c_chain_wait`` points, which the coverage plan does not require. The
CMAC points are listed (:doc:`cmac`, "Cover points").

XTS, as built, ``JICE_COVER`` properties of ``jice_fmt_chain_xts``: ``c_xt_carry0``,
``c_xt_carry1`` and ``c_xt_carry2`` (the increment carrying out of word 0, 1 and 2 into
the next word), ``c_xt_wrap`` (2^128 - 1 wrapping to 0: a carry out of word 3),
``c_xt_full`` (a buffer holding ``XTW_DEPTH`` words), ``c_xt_rel_tok`` (a release with
tweak tokens in flight), ``c_xt_steal`` (the stealing return written into a buffer) and
``c_xt_two`` (both buffers bound); listed in ``dv/coverage/cover_points.txt`` at
zonal-gateway.

Known limitations
-----------------

* XTS: the chain unit relies on the token generator's release rule ("Return tokens"): a
  release while the stealing return of the job's XC1 token is still due frees the chain
  before that return arrives, and the return (the AES output of block *m* - 1 under Key1)
  then reaches a free or reopened chain and its buffer. The assertions of
  ``jice_fmt_chain`` and ``jice_fmt_chain_xts`` catch it for a free chain and for an XTS
  chain with tweak tokens still due, not for a chain reopened with a token in flight.
* A chain job waits for a free chain as the current job of the token generator, and the
  jobs behind it wait with it (:doc:`cmac`, "Known limitations"). Once open it holds no
  other job: it is detached from the look-aside output order ("Results of chain jobs"),
  which lifts the first specification's stall of the look-aside output behind an import's
  marker.
* The install attributes of an import (usage, policy, key size, XPN flag, SSCI) come from
  the descriptor and are not covered by the wrap's integrity value (KW and KWP wrap the
  key bytes only): software that can post to a queue allowed by the KEK's policy chooses
  how an unwrapped key may be used. Systems that need the binding use one KEK per usage
  and policy.
* An import holds the key-load sequencer from its take to its install's end, so a
  key-load command, a zeroize included, waits for it: at zonal-gateway about 1,700 cycles
  for a 256-bit key and about 3,100 for an XTS-AES-256 key pair (:doc:`ctx`, "Key import
  install").
