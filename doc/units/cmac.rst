AES-CMAC in the chain unit
==========================

Built in RTL (``CMAC_EN``, 1 in both shipped configurations): on the chain side
``rtl/fmt/jice_fmt_chain_cmac.sv`` (message reads, message buffer, folds, the tag unit's
CMAC port, the SG field totals), the CMAC rows of the chain table in
``rtl/fmt/jice_fmt_chain.sv``, the open and the subkey in the formatter (``jice_fmt_ctxq``,
``jice_fmt_iv``, ``jice_fmt_la``) and the CMAC descriptor checks of the scheduler
(``jice_sched_chk``); on the other side the read DMA's multi-request chain reads, the route
stage's ``cmac_mac`` output, the tag unit's "Chain MAC compare", the write DMA's MAC write
and usage CMAC in the context store; all connected at ``jice_top``. Where the built unit
differs in detail from the text, the text says "as built". Tested by the top-level CMAC
tests against the reference model (``top_cmac``, ``top_cmac_err``, ``top_cmac_mix``,
``top_cmac_il``, ``top_cmac_rekey``, CMAC jobs in ``top_random`` and ``top_accept``; both
configurations) and measured by ``top_perf_cmac_16b``, ``_64b``, ``_4k``, ``_4k8`` and
``_mix`` at zonal-gateway ("Budget at zonal-gateway",
measured figures; :doc:`../verification`, "What was run"). The chain unit bench runs
imports only.

AES-CMAC jobs (descriptor ALG 1, ``ALG_CMAC``) compute the MAC of NIST SP 800-38B,
"Recommendation for Block Cipher Modes of Operation: The CMAC Mode for Authentication"
(subkeys: section 6.1; MAC generation: section 6.2; verification: section 6.3), with
AES-128, -192 or -256 as ``AES_KS_MASK`` allows, and MAC lengths of 4 to 16 bytes (the
truncation MSB_Tlen of section 6.2). They run in the formatter's chain unit
(:doc:`chain`): this page specifies the fields and ports that the chain page marks "CMAC",
the message reads, the end of a CMAC job and the performance budget. Descriptor fields:
:doc:`../formats`, "CMAC descriptor (ALG 1)".

.. contents::
   :local:

What a CMAC job does
--------------------

Notation of SP 800-38B: *b* = 128; the message M has ``PLDLEN`` bytes; *n* = the number of
blocks = max(1, ceil(``PLDLEN`` / 16)); M_1 .. M_n the blocks, M_n possibly partial
(``PLDLEN`` = 0 gives one empty block). L = CIPH_K(0^128) is the H that every install
already computes and stores in the context's H-power word (:doc:`ctx`, "Next release:
usage, inverse-cipher key and key import"; H^1 at bits [127:0] of the word).

1. Subkeys (section 6.1): K1 = dbl(L), K2 = dbl(K1), where dbl(x) = (x << 1) XOR
   (x[127] ? 0^120 || 10000111 : 0^128) on the 128-bit vector in internal block order
   (byte 0 of the string in bits [127:120], so the standard's first bit is bit 127 and its
   constant R_128 is 8'h87 in bits [7:0]). A job uses one of them: K1 when ``PLDLEN`` > 0
   and ``PLDLEN`` mod 16 = 0 (M_n complete), else K2.
2. Last block: M_n* = M_n XOR K1 when complete; otherwise (M_n || 10^j) XOR K2, the
   padding byte 8'h80 in byte ``PLDLEN`` mod 16 of the block and zeros after it (the empty
   message: 8'h80 in byte 0).
3. Chaining (section 6.2, steps 5 and 6): C_0 = 0^128; C_i = CIPH_K(C_(i-1) XOR M_i) for
   i = 1 .. n-1; C_n = CIPH_K(C_(n-1) XOR M_n*); T = MSB_Tlen(C_n), Tlen = 8 x ``TAG_LEN``.
4. Generate (DIR 0): T is written to the destination, ``TAG_LEN`` bytes at ``DSTPTR``.
   Verify (DIR 1, section 6.3): the expected MAC T' is the ``TAG_LEN`` bytes of the source
   that follow the message; the job ends ``OK`` when T' = T, else ``AUTH_FAIL``; nothing is
   written either way.

Where each step is done:

=====================  ==================================================================
Step                   Place
=====================  ==================================================================
K1 or K2 from L        formatter J0 stage register, one cycle, no storage ("Subkeys")
M_i from memory        read DMA chain path, per chain, into the chain's message buffer
                       ("Message reads")
C_(i-1) XOR M_i        chain value array ``cval``, folded as blocks and returns arrive
                       ("Chain steps")
CIPH_K                 the AES, forward, one token per step, the chain's key from ``ckey``
C_n to T, compare      tag unit, "Chain MAC compare" (:doc:`tag`)
T to memory            write DMA, detached result (:doc:`wdma`, "Next release: detached
                       chain jobs and the MAC write")
=====================  ==================================================================

Subkeys
-------

The formatter keeps, for a CMAC job, L from the context answer (``ctx_rsp_t.hpow[127:0]``)
in the answer's auxiliary field (``fmt_ctx_t.aux``, :doc:`fmt`, "Next release: CMAC and
XTS jobs"). The J0 stage (``jice_fmt_iv``), which has the job's ``PLDLEN``, computes K1 and
K2 in the cycle it takes the job and registers the one the job needs into the prepared
record (``aux``, 128 bits used); L is not kept. K2 = (L << 2) XOR (L[127] ? 8'h87 << 1 : 0)
XOR (L[126] ? 8'h87 : 0) is wiring and two XOR levels, so one register stage holds both
doublings. The prepared record hands the subkey to the chain at the open (``fmt_copen_t``,
below), which keeps it in the chain tweak array ``ctwk`` (the tweak counter of XTS chains,
the subkey register of CMAC chains).

L, K1 and K2 are key material: the response FIFO zeroes each word at its pop, the J0
stage's prepared record and the current-job registers clear ``aux`` when their job is
handed on (as they clear the key), and ``ctwk[c]`` is zeroed when the chain ends ("Key
material" below).

Opening a CMAC chain
--------------------

A CMAC job is a chain job: it opens its chain when it becomes the current job of the
token generator, with its chain-end marker (:doc:`chain`, "Chain jobs"). ``fmt_copen_t``
fields for CMAC:

===============  ==========  ==============================================================
Field            Width       CMAC value
===============  ==========  ==============================================================
``alg``          3           ``ALG_CMAC``
``slot``         ``SLOT_W``  job slot
``ctx``          ``CTX_W``   the job's context (zeroize kill)
``dir``          1           ``DIR_ENC`` generate, ``DIR_DEC`` verify
``key``          256         the context key (forward cipher)
``key_size``     2           the context's key size
``aes_dir``      1           ``AES_FWD``
``ptr``          ``PTR_W``   ``SRCPTR``: the message, or the source SG list with ``SRC_SG``
``len``          ``LEN_W``   ``PLDLEN``
``aux``          128         K1 or K2 (added with CMAC; zero for an import)
``tag_len``      5           ``TAG_LEN`` (added with CMAC)
``sg``           1           ``SRC_SG`` (added with CMAC)
``sg_cnt``       10          ``SGCNT[19:10]`` (added with CMAC)
``axprot``       3           the queue's AXI attributes
``axcache``      4
``attr``         128         zero (an import's ``imp_attr_t``)
===============  ==========  ==============================================================

At the open the chain unit writes ``ckey[c]`` = key, ``ctwk[c]`` = the subkey,
``cval[c]`` = 0 (C_0), and the CMAC fields below; with ``PLDLEN`` = 0 it writes ``cval[c]``
= (8'h80 || 0^120) XOR K2 instead, and the chain is ready at once (one step, no message
read). It is in ``LOAD`` until its first block has been folded, then in ``RUN``. As built,
a chain of the empty message enters ``RUN`` at the open and is pushed into the ready FIFO
in the next cycle (generate; verify: once its expected MAC is in).

Chain table: CMAC fields
------------------------

Added to the chain table of :doc:`chain` (flops, indexed by the chain; the chain table's
``cnt`` is ``bleft`` below for CMAC):

=============  ==============  ==============================================================
Field          Width           Meaning
=============  ==============  ==============================================================
``bleft``      21              blocks still to issue, *n* at the open
``lastnb``     5               bytes of M_n: ``PLDLEN`` mod 16, or 16 when that is 0 and
                               ``PLDLEN`` > 0; 0 for the empty message
``mfold``      1               the next message block (for M_n: with padding and subkey) has
                               been folded into ``cval[c]``
``dir``        1               generate or verify
``tag_len``    5               ``TAG_LEN``
``exp_in``     1               verify: the expected MAC has been sent to the tag unit
``rfld``       2               field being requested: 0 message, 1 expected MAC, 2 none left
``rleft``      25              bytes of that field still to request
``racc``       4               bytes of that field requested so far, modulo 16
``bq``         3               message buffer words held or reserved (0 .. ``CMSG_WORDS``)
``bwp``,       2, 2            message buffer write and read pointers
``brp``
``raddr``      ``AXI_ADDR_W``  next byte to request in the current extent (the message
                               pointer, or the current SG segment)
``sleft``      25              bytes left in the current extent
``sg_on``      1               the source is an SG list
``lptr``       ``AXI_ADDR_W``  next SG entry to read
``lcnt``       10              SG entries not yet requested
``nseg_v``     1               the next SG entry has arrived (``nseg_addr``, ``nseg_len``)
``nseg_addr``  ``AXI_ADDR_W``  its address
``nseg_len``   32              its length
``lreq``       1               an SG entry request is outstanding
=============  ==============  ==============================================================

The segment fields are kept in arrays by field (the two address arrays, the length
fields, the list state), each below 4,096 bits (zonal-gateway: 16 x 40 = 640 bits for each
address array).

Message buffer ``cmsg``: one ``jice_ram_1r1w`` of ``CHAINS`` x ``CMSG_WORDS`` words of 128
bits (``jice_pkg::CMSG_WORDS`` = 4), chain *c*'s ring at words 4c .. 4c+3: zonal-gateway
64 x 128 = 8,192 bits (two ``fakeregfile_64x64`` columns), body-controller 16 x 128 =
2,048 bits (flops). Written by message items, read by folds; it holds message blocks only,
never the expected MAC.

Message reads
-------------

The rules of :doc:`chain`, "Reads tagged by chain", with these CMAC choices (request and
item fields ``crd_req_t``, ``crd_item_t``: :doc:`rdma`, "Next release: reads tagged by
chain"):

* Fields in source order: the message (``fld`` = ``FLD_PLD``, error phase ``PH_PLD``),
  then on verify the expected MAC (``FLD_TAG``, ``PH_ETAG``), the ``TAG_LEN`` bytes of the
  source after the message (the next bytes of the same extent or SG list).
* Room. A message request of *k* bytes completes *w* = (``racc`` + *k*) div 16 words, plus
  one more when it ends the field (``fend``) with (``racc`` + *k*) mod 16 not zero; it is
  made only when ``bq`` + *w* <= ``CMSG_WORDS``, and ``bq`` rises by *w* at the request and
  falls by one at each fold. So the chain takes every item that the read DMA delivers (the
  port has no ready), as the chain page requires.
* Size. *k* = min(``sleft``, ``rleft``, 16 x (``CMSG_WORDS`` - ``bq``) - ``racc``). A
  request is made when *k* completes at least two words or covers the rest of the field, or
  the rest of its extent (an SG entry shorter than two words would otherwise never be
  requested: this rule was missing and is added), and only while fewer than four requests
  of the chain are outstanding (``rd_out`` is 3 bits): a message of up to 64 bytes takes
  one request at the open, and a longer one takes requests of 32 bytes each time two words
  are free, one burst each (two when a request crosses a span boundary of the read DMA).
  As built, *k* and the compares that choose it are registered a cycle ahead, the request
  rule (the 8-bit sum ``racc`` + *k*) a cycle after that, and a chain whose request state
  changed (its request, an SG entry's arrival or its taking as the current extent) makes
  no request in the next two cycles; so a chain requests at most every fourth cycle, and
  its first request, whose size the open sets directly, is in the request register three
  cycles after the open (the budget below counts one).
* ``cont`` = 1 on every request of a field but its first, ``fend`` = 1 on its last: the
  read DMA's realigner keeps the chain's partial bytes across the requests of one field, so
  the items of a field are dense 16-byte words across segment boundaries and only the
  field's last item may be short.
* The expected MAC (verify): one field of ``TAG_LEN`` bytes, requested after the message's
  last request, whatever ``bq`` (it takes no buffer word: its one item goes to the tag
  unit, "MAC compare and end").
* One request per cycle leaves the chain unit (``crd_req`` is one port): a ``jice_rr_arb``
  over the chains that want one, with a registered grant.
* SG list (``SRC_SG``): the chain reads the list itself through the same port, one entry per
  request (``sgl`` = 1, 16 bytes at ``lptr``, ``fld`` = ``FLD_PLD``, error phase ``PH_SG``;
  list pointers are 16-byte aligned, bits [3:0] ignored, as for every list). The first
  entry is requested at the open, the next one as soon as the current one has become the
  current extent (one entry of look-ahead, ``nseg``). A zero-length entry is skipped. An
  entry's bytes are split between the fields at the message's end (its rest starts the
  expected MAC), as the read DMA's planner splits GCM segments. Field total check, as for
  GCM payloads (:doc:`../formats`, "Descriptor", field totals and SG lists): when the list
  is exhausted with bytes of the source total (``PLDLEN``, plus ``TAG_LEN`` on verify) still
  to cover, or bytes of an entry are left once the total is covered, or a later entry has a
  length other than zero (the chain reads every one of the ``SGCNT[19:10]`` entries), the
  chain ends with ``ST_SG_MISMATCH``, ``PH_SG``. An entry's address uses its low
  ``AXI_ADDR_W`` bits.
* A request never crosses the end of its extent; the read DMA splits it at span
  boundaries, so no burst crosses 4 KB.
* As built, the request and SG pointers are kept at ``PTR_W`` (64) bits, of which the read
  DMA drives the low ``AXI_ADDR_W``; each increment is a 32-bit add of the low part with
  its carry added into the high part in the next cycle (the hold above covers it). The
  current extent's length is kept at 32 bits (an entry's full length), so the SG checks
  compare registers of 32 bits. The chain's own request register and the import blob's
  request register share ``crd_req``: the one offered stays offered until taken. Each
  chain has its own address adders (no chain select ahead of an add). A CMAC request
  counts in ``rd_out[c]`` from the cycle it is taken into the request register, so a chain
  that ends while its request waits for the read DMA still waits for that request's last
  item in ``ENDW``.

Chain steps
-----------

``cval[c]`` accumulates by XOR: at the open C_0 = 0; each message block is folded into it;
each returned block C_i is XOR-ed into it at its return. Both orders give C_i XOR
M_(i+1), so a block may be folded before or after the return of the previous step.

* Fold of M_i (*i* < *n*): ``cval[c]`` ^= the block. Fold of M_n: ``cval[c]`` ^= (M_n with
  8'h80 in byte ``lastnb`` when ``lastnb`` < 16, zeros after it) ^ ``ctwk[c]`` (K1 or K2).
  A fold sets ``mfold``. It takes the block at ``brp`` of the chain's buffer through the
  fold path: a ``jice_rr_arb`` (registered grant) over the chains with ``mfold`` = 0,
  ``bleft`` > 0 and a block held; the granted chain's word is read from ``cmsg`` (RAM output
  registered) and XOR-ed into ``cval`` in the next cycle, three cycles after the grant. As
  built, the arbiter sees the registered ``mfold`` (the request of the cycle after the
  issue), its grant is taken in the cycle it is registered with the RAM read, and the RAM
  output is registered into the fold register: the fold is in *a+4*, as the table below
  has it.
  Bypass: an item that arrives for a chain that waits for that very block (``mfold`` = 0,
  no block held, ``tok_out`` = 0) is folded from the chain unit's item register in the
  cycle after its arrival and not written into the buffer (its word reservation is
  released).
* Ready: ``mfold`` = 1 and ``tok_out`` = 0. The chain is pushed into the ready FIFO
  (:doc:`chain`, "Issue path") in the cycle that makes it ready (the fold or the return).
  The FIFO takes one push per cycle, but a return, a fold and an import's first step can
  make three chains ready in one cycle (this case was missing). As built, the push goes
  to the chain made ready by a return, else by a fold, else to an import's first step
  (which waits in its phase), else to the lowest CMAC chain that is ready and not in the
  FIFO (a level from registered state, which also serves a fold that met a return, a MAC
  token whose conditions were met after its fold, and the empty message); so the round
  trip stays *L* + 4, and a chain made ready by a fold in a cycle with a return is pushed
  one cycle later.
* The MAC token also waits until the whole source has been requested and every request
  has ended (``rd_out`` = 0), every SG entry has been read and checked and no extent bytes
  are left (as built: the conditions of the SG total check, so no MAC token issues in the
  cycle an SG mismatch ends the chain), and on verify ``exp_in``.
* Issue: the token block is ``cval[c]``; ``cval[c]`` is zeroed, ``mfold`` cleared,
  ``bleft`` decremented. While ``bleft`` is above 1 the token is a return token
  (``comp.ret`` = 1); the last step's token (``bleft`` = 1) is the MAC token:
  ``comp.ret`` = 0, ``comp.mac`` = 1, so the route stage sends C_n to the tag unit and not
  back to the chain. On verify the MAC token is issued only with ``exp_in`` set.
* Return of C_i (*i* < *n*): at *a+L+2* ``cval[c]`` ^= C_i and ``tok_out`` is cleared; the
  chain is ready when ``mfold`` is set, else it waits for its fold.

One token of a CMAC chain is in flight at a time, and *n* steps take *n* round trips when
the message blocks keep up (they do: "Budget at zonal-gateway").

The chain ends at the MAC token's issue (the normal end): ``ckey[c]``, ``cval[c]`` and
``ctwk[c]`` are zeroed and the chain is ``FREE`` in the next cycle. Nothing of the chain is
outstanding then: its last read ended before the last block could be folded (verify:
before ``exp_in``), and ``tok_out`` was 0 for the issue.

Round-trip cycle table (chain *c*, step *i* < *n* accepted at *a*, M_(i+1) in the buffer,
inline and HKEY idle, the unrolled AES, *L* = 57):

==========  ============================  ======================================================
Cycle       Where                         What
==========  ============================  ======================================================
*a*         AES input                     token of step *i* accepted (``comp.ret``, chain *c*);
                                          ``cval[c]`` zeroed, ``mfold`` = 0; the fold of
                                          M_(i+1) requested
*a+1*       fold arbiter                  grant registered for *c*
*a+2*       ``cmsg`` read                 word ``brp`` of chain *c* read; ``brp`` and ``bq``
                                          advance
*a+3*       fold register                 RAM output registered
*a+4*       ``cval`` write                ``cval[c]`` = M_(i+1); ``mfold`` = 1
*a+L*       AES output register           C_i with its companion
*a+L+1*     route stage output            ``ret_o`` = {c, C_i}
*a+L+2*     chain return register         ``cval[c]`` ^= C_i, giving C_i XOR M_(i+1); ready,
                                          pushed into the ready FIFO
*a+L+3*     ready FIFO head, arbiter      token of step *i+1* into the formatter output register
*a+L+4*     AES input                     step *i+1* accepted: round trip *L* + 4 = 61
==========  ============================  ======================================================

For the MAC token, *a+L+1* is the route stage's output to the tag unit (``cmac_mac``) and
the result is in the tag unit's CMAC result FIFO at *a+L+3* (:doc:`tag`, "Chain MAC
compare"). The first step: when the first message item is on ``crd_i`` in cycle *f*, the
bypass folds it in *f+1* (ready, pushed), the token is in the formatter output register in
*f+2* and accepted in *f+3*. Each inline token or HKEY request that takes the arbiter while
*c* is at the FIFO head, and each chain ahead of *c* in the FIFO, adds a cycle; with the
iterative AES a round trip is at least 4 + 1 + 4 x Nr cycles.

MAC compare and end
-------------------

* Expected MAC (verify): its item (``fld`` = ``FLD_TAG``, ``last`` set) is registered and
  sent on ``cmac_set_o`` = {slot, ``DIR_DEC``, ``tag_len``, ``exp`` = the item's bytes,
  zero beyond ``TAG_LEN``, ``clr`` = 0}; ``exp_in`` is set. Generate: ``cmac_set_o`` =
  {slot, ``DIR_ENC``, ``tag_len``, 0, ``clr`` = 0} in the cycle the MAC token is issued.
  So the tag unit holds the job's direction, tag length and expected MAC in the slot's
  registers before C_n reaches it, at least *L* + 1 cycles later. As built, ``cmac_set_o``
  is a register loaded with one record per cycle: the expected MAC (its item register
  cannot wait), else the oldest generate record, which waits in a FIFO of ``CHAINS``
  records of slot and tag length (a MAC token's record is pushed at its issue; at most one
  per chain, so it never overflows), else the clear of the lowest chain with one due. So
  a generate's record leaves one cycle after the issue, later by one cycle for each
  expected-MAC item of another chain in between, well within *L*.
* The route stage sends the MAC token's AES output C_n with the job's slot to the tag unit
  (``cmac_mac``), which truncates it, compares it on verify and queues the job's result
  {slot, ``ST_OK`` or ``ST_AUTH_FAIL``, ``PH_NONE``, ``nbytes`` = ``TAG_LEN`` on generate
  and 0 on verify, ``data`` = T on generate and 0 on verify} for the write DMA's detached
  intake (:doc:`tag`, "Chain MAC compare").
* The write DMA writes T at ``DSTPTR`` (generate with ``ST_OK``), counts its B responses
  and reports the job done; the completion's BYTES is the MAC bytes written with OKAY
  (:doc:`wdma`, "Next release: detached chain jobs and the MAC write").

Ends of a CMAC chain
--------------------

The causes of :doc:`chain`, "Ends of a chain", for CMAC. The result of an end before the
MAC token goes from the chain unit to the write DMA (:doc:`chain`, "Results of chain
jobs"); the normal end's result comes from the tag unit.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Cause
     - Result
     - Notes
   * - normal end (MAC token issued)
     - from the tag unit: ``ST_OK`` or ``ST_AUTH_FAIL``
     - the chain is ``FREE`` one cycle after the issue; an abort or a kill after it is
       ignored (the job is past the point of abort, like a GCM job after its LEN token)
   * - read error on a message, SG entry or expected-MAC request
     - the item's ``err``; ``PH_PLD``, ``PH_SG`` or ``PH_ETAG`` (from the item's ``fld``
       and ``sgl``)
     - no further request; ``ENDW`` until ``tok_out`` = 0 and ``rd_out`` = 0
   * - SG list total wrong
     - ``ST_SG_MISMATCH``, ``PH_SG``
     - found by the chain at the entry that shows it
   * - abort (``abort_slot`` of the chain's slot)
     - ``ST_ABORTED``, ``PH_NONE``
     - in ``LOAD`` or ``RUN``
   * - zeroize kill of the chain's context
     - ``ST_CTX_INVALID``, ``PH_NONE``
     - ``kill_valid_i`` with ``kill_ctx_i`` = ``ctx[c]``, or ``kill_all_i``

An early end zeroes ``ckey[c]``, ``cval[c]`` and ``ctwk[c]`` at once; after ``exp_in`` it
also sends ``cmac_set_o`` with ``clr`` = 1 for its slot, which clears the slot's tag unit
registers (no ``cmac_mac`` follows, since the MAC token was not issued). As built, the clear
is due from the end (also when the expected MAC is sent in the end's own cycle) until it
has been sent, and the chain stays in ``ENDW`` while it is due, so its slot field is
still the job's. Items that still
arrive for the chain are dropped (a message word's reservation is released as it comes;
``bwp``, ``brp`` and ``bq`` are reset at ``FREE``). The chain waits in ``ENDW`` until every
request it made has ended (``rd_out`` = 0): the rule of "A stop belongs to its job" for
the chain path (:doc:`rdma`); the read DMA clears the chain's realigner carry at the end
of each field and at each error item. The ``cmsg`` words are not zeroed: they hold message
data, which is not key material.

Descriptor and policy failures at dispatch open no chain: such a job is a NULL job of the
token generator, in the look-aside order (:doc:`chain`, "Chain jobs").

Ports added by CMAC
-------------------

``jice_fmt_chain`` (and ``jice_fmt``, passed through; as built, both, with the parameter
``CMAC_EN`` on ``jice_fmt_chain``, ``jice_fmt``, ``jice_sched`` and ``jice_top``):

.. code-block:: systemverilog

   // tag unit: direction, tag length and expected MAC of a CMAC job, once per job
   output logic                        cmac_set_valid_o,   // no backpressure
   output jice_pkg::tag_cmac_t         cmac_set_o,

Records (``jice_pkg``): ``tag_cmac_t`` = {``slot`` (``SLOT_W``), ``dir`` (``dir_e``),
``tag_len`` (``TAGLEN_W``), ``exp`` (128, zero beyond ``tag_len``), ``clr`` (1)}, 140
bits; ``tag_cmac_mac_t`` = {``slot``, ``mac`` (128)}, the route stage's output to the tag
unit (:doc:`route`, "Next release: return path"). The CMAC result is a ``chain_res_t``.

Parameters: ``CMAC_EN`` (the CMAC fields, the fold path and ``cmsg`` are built only with
it); ``jice_pkg::CMSG_WORDS`` = 4.

As built, the module ``jice_fmt_chain_cmac`` (one instance in ``jice_fmt_chain`` with
``CMAC_EN``) holds the CMAC fields of "Chain table: CMAC fields", ``cmsg``, the fold and
request arbiters, the request register and the ``cmac_set`` register; the chain table
keeps ``ckey``, ``cval`` and ``ctwk`` and XORs each fold (with ``ctwk[c]`` for M_n) and
each return into ``cval[c]``. The key unwrap is in ``jice_fmt_chain_kw`` (:doc:`chain`).

Timing
------

The fold is a ``CHAINS``:1 arbiter with a registered grant, a RAM read whose output is
registered, and a 128-bit XOR into one ``cval`` entry (a decoder of the registered chain
index). The return cycle adds to the chain page's return cycle only the XOR with the
existing ``cval[c]``. The request path: one registered candidate per cycle from a
``jice_rr_arb``; the size is a three-way minimum of registered 25-bit values and a 7-bit
value, computed a cycle ahead and registered (no add before a compare in one cycle); the
word count *w* is a 5-bit add of ``racc`` and the low bits of *k*. SG entries: the compare
of an entry's length with the bytes left of the total is a 32-bit compare of registers; the
subtraction that follows is registered. No add wider than 25 bits; no loop over a RAM.

As built: the address adds are 32 bits (the low part, per chain; the high part's increment
a cycle later), the extent length is a 32-bit subtraction of the registered size, and the
word count is an 8-bit add of registers (``racc`` and the registered *k*) followed by the
request rule's compare and registered (an exception to "no add before a compare", at 8
bits; "Message reads", as built); the fold's pad byte is decoded in the cycle before the fold
register. These are the design's expectations for 500 MHz; no synthesis of a build with
``CMAC_EN`` has been run.

Budget at zonal-gateway
-----------------------

Conditions of every target: a memory with a 50-cycle read latency (AR handshake to the
first R beat about 51 cycles), AES-128, *L* = 57, round trip 61, 16 chains, 24 job slots,
16 read IDs, eight queues (:doc:`../architecture`, "Performance"). Counted from the chain's
open (cycle 0, ``copen_valid``) with the read path of :doc:`rdma` (request register 1,
burst stage 3, AR grant 1, AR register 1): AR at about 7; first R beat about 58; R
register, RAM, read registers, element FIFO and realigner: the first item on ``crd_i`` at
about 65 (*f*); the first step accepted at *f* + 3 = 68.

Chain occupancy (open to ``FREE``) of an *n*-block message: 68 + 61 x (*n* - 1) + 2
cycles, and 2 more until ``copen_ready`` offers the chain again: 72 cycles for *n* = 1, 255
for *n* = 4, 15,627 for *n* = 256. The MAC token does not return to the chain, so the last
round trip is not part of the occupancy.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Target (make target)
     - Limit
     - Budget
   * - AES-128-CMAC generate, 16-byte messages, a new key each job, eight queues
       (``make test CONFIG=zonal-gateway TESTS='^top_perf_cmac_16b$'``)
     - at most 12 cycles per completion
     - chains: 16 per 72 cycles, one per 4.5 cycles. Job slots: about 165 cycles from
       take to free (take to the formatter 6, context read and J0 stage 4, open 2, open to
       the MAC token 68, AES and route stage 58, tag 2, the MAC write to its B about 20,
       done and completion stage 5): 24 slots give one per 6.9 cycles. Reads: 5 R beats
       and 1.25 bursts per job (a quarter of a descriptor burst, one message beat), 1.25 x
       56 ID-cycles per job on 16 IDs: one per 4.4 cycles. Dispatch one per 2 cycles;
       writes 2 or 3 beats per job (MAC, completion). Bound: the slots, about 7 cycles per
       completion.
   * - the same with 64-byte messages (``TESTS='^top_perf_cmac_64b$'``)
     - at most 20
     - chains: 16 per 255 cycles, one per 15.9 cycles, the binding limit (20 % margin).
       Slots: about 350 cycles each, one per 14.6 cycles. Reads: 8 beats and 2.25 bursts
       per job, one per 7.9 cycles. The four blocks come in one request at the open, so
       no step waits for a read.
   * - one 4 KiB message alone (``TESTS='^top_perf_cmac_4k$'``)
     - doorbell to completion at most 256 x (*L* + 4) + 300 = 15,916
     - descriptor fetch after the doorbell about 60 (the register write reaching the
       core, fetch request 3, AR, 50 latency, 4 beats), dispatch and formatter about 12,
       open to the first step 68, 255 round trips 15,555, the MAC token through the AES
       and route stage 58, tag 2, the MAC write and its B about 20, the completion write
       and its B about 15: about 15,790 (126 cycles of margin). The buffer keeps the chain
       fed: it holds 4 blocks (244 cycles of steps); a 32-byte request is made as soon as
       two words are free and its items arrive about 65 cycles later, while the two words
       left last 122 cycles; so no step waits for data, and the chain holds about 0.5 read
       IDs on average (one 2- or 3-beat burst per 122 cycles).
   * - eight 4 KiB messages on eight queues at once (``TESTS='^top_perf_cmac_4k8$'``)
     - all complete within 1.25 x the time of one alone
     - the eight chains share nothing that they fill: 8 tokens per 61-cycle round trip (13
       % of the AES input), about 4 read IDs in use, one read request per chain per 122
       cycles. Against one alone only the dispatch of eight jobs (one per 2 cycles) and, at
       the start, up to 7 cycles of one round trip when all eight are ready in the same
       cycle (the returns keep their spacing after it): about 1.01 x.
   * - while one 4 KiB CMAC job runs, 64-byte GCM jobs (16-byte AAD, a new key each job)
       on the seven other queues (``TESTS='^top_perf_cmac_mix$'``)
     - GCM completions at most 12 cycles apart (the mean spacing of the GCM completions
       between the CMAC job's first and last step)
     - the GCM jobs keep 23 slots and about 15.5 IDs (``top_perf_la_64b`` measured 9.44
       cycles per completion with 24 and 16, commit ``e492183``) and lose one token cycle in 61 to
       the chain: about 10 cycles per completion. The CMAC job holds no other queue's completion
       (next paragraph).

Measured at zonal-gateway on commit ``cde9766`` (``make test CONFIG=zonal-gateway
TESTS='^top_perf_cmac_.*$'``, the performance tests' memory with the 50-cycle read
latency): 16-byte messages 6.98 cycles per completion (target 12), 64-byte messages 15.84
(target 20), one 4 KiB message 15,765 cycles from the doorbell to the completion (target
15,916), eight 4 KiB messages at once 16,107 cycles, 1.02 x one alone (target 1.25 x),
64-byte GCM jobs beside one 4 KiB CMAC job 9.77 cycles apart (target 12).

Output ordering: a CMAC job's chain-end marker leaves the look-aside output sequencer at
once as a detached end record (:doc:`chain`, "Results of chain jobs"), so the GCM jobs
behind it in the look-aside channel emit their data and end records without waiting for
its MAC; the write DMA reports each job done when its own B responses are in (the CMAC job
when its MAC write's B is in), and the scheduler writes completions in ring order per
queue (:doc:`sched`, "Next release: completions in ring order per queue"). Only the jobs
of the CMAC job's own queue dispatched after it wait for its completion.

Key material
------------

Rows for :doc:`ctx`, "Key material outside the context store":

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Structure (unit)
     - Holds
     - Cleared
   * - formatter response FIFO ``aux`` field, J0-stage prepared record, current-job
       registers (fmt)
     - L, K1 or K2
     - at the pop; when the job is handed on
   * - chain key, value and tweak arrays ``ckey``, ``cval``, ``ctwk`` (fmt)
     - the key, C_i and C_i XOR M_(i+1), K1 or K2
     - at the MAC token's issue or the chain's early end
   * - chain return register (fmt)
     - the last C_i
     - loaded with zeros in the cycle after each return
   * - tag unit expected-tag register of the slot, CMAC result FIFO (tag)
     - expected MAC, T
     - at the result's push (or a ``clr``); each word at its pop
   * - route stage side register (top)
     - C_n, C_i
     - flush (as for E(K,J0))

The message buffer ``cmsg`` and the fold register hold message blocks only.

Assertions
----------

As built, all of the list below in the chain unit, except "one ``cmac_set`` with ``clr`` = 0
per job, before the MAC token's ``cmac_mac``, and a ``clr`` only after one", which the tag
unit checks (a ``cmac_mac`` only for a slot with a held set, a set only for a slot without
one, a ``clr`` only for a slot with a held set: :doc:`tag`), and "the buffer ring never
overwrites a held word" (checked as: held words at most reserved words, reserved at most
``CMSG_WORDS``); "the last block is folded with the subkey exactly once" is checked as the
subkey only on the fold of M_n (``last``), one fold per cycle.

* A CMAC chain has at most one token in flight; ``bleft`` never wraps; the MAC token only
  with ``bleft`` = 1 and, on verify, ``exp_in``; one ``cmac_set`` with ``clr`` = 0 per job,
  before the MAC token's ``cmac_mac``, and a ``clr`` only after one.
* ``bq`` <= ``CMSG_WORDS``; a request only with room for its words; a fold only of a held
  block; a message item only for a chain with a word reserved; the buffer ring never
  overwrites a held word.
* The last block is folded with the padding and the subkey exactly once, no other block
  with the subkey.
* ``ctwk[c]`` zero in ``FREE``; ``cval[c]`` zero while a token of the chain is in flight
  and no fold has happened since its issue.
* An SG entry request only with ``lcnt`` > 0; every request within its extent.

Cover points
------------

As built (``JICE_COVER``; listed in ``dv/coverage/cover_points.txt`` with those of the MAC
writer ``jice_wdma_macw``, the route stage's ``mac_c`` and the scheduler's ``c_cmac_ok``, so
``make coverage`` requires each of them in both configurations, except ``c_cm_abort_load``,
which no test reaches at body-controller and which is not listed): ``jice_fmt_chain``:
``c_cm_gen``, ``c_cm_ver``, ``c_cm_two_ready``, ``c_cm_err_pld``, ``c_cm_err_sg``, ``c_cm_err_tag``,
``c_cm_abort_load``, ``c_cm_abort_run``, ``c_cm_kill_tok``, ``c_cm_sgm``, ``c_cm_endw_tok``,
``c_cm_res_two`` (two results taken from the chain unit's result port in consecutive
cycles: that port carries early ends only, so two CMAC chains ended early must drain
within a cycle of each other; a MAC token's result comes from the tag unit);
``jice_fmt_chain_cmac``: ``c_byp`` (bypass fold), ``c_fold_late`` (a fold
after its return), ``c_fold_two`` (two chains folding in consecutive cycles), ``c_sg_zero``,
``c_sg_split``, ``c_sgm``, ``c_clr`` (an early end after ``exp_in``), ``c_gen_wait``. The
key size, ``TAG_LEN`` and ``PLDLEN`` points belong to the top-level bench: the covergroup
``cg_cmac`` (``dv/env/jice_coverage.sv``), one sample per CMAC job that the scoreboard
matched with status ``OK`` or ``AUTH_FAIL``: key size x direction (``x_ks_dir``; AES-192 at
zonal-gateway only), ``TAG_LEN`` 4, 8, 16 and other (``cp_tl``), ``PLDLEN`` 0, 1 .. 15, 16,
17 .. 63, 64, a multiple of 16 above 256 and other (``cp_len``), verify passing and failing
(``cp_ver``), contiguous and SG source (``cp_src_sg``); its lines are in
``dv/coverage/cover_points.txt`` too.

* Generate and verify for each key size of the configuration, ``TAG_LEN`` 4, 8 and 16,
  ``PLDLEN`` 0, 1, 15, 16, 17, 64 and a multiple of 16 above 256; a verify that fails.
* A fold after its return (the read late); the bypass fold; two chains folding in
  consecutive cycles.
* Source SG with a zero-length entry, an entry split between the message and the expected
  MAC, ``SG_MISMATCH`` by a short list and by a trailing non-empty entry.
* Read errors on the message, on an SG entry and on the expected MAC; an abort in ``LOAD``
  and in ``RUN``; a kill with a token in flight; an early end after ``exp_in``.

Known limitations
-----------------

* The 64-byte target has a margin of about 20 % at ``CHAINS`` = 16. More chains would need
  the chain key array in a RAM (``CHAINS`` x 256 bits above 4,096 bits), read one cycle
  ahead of the issue, which the chain page's issue path does not have.
* A job waiting for a free chain holds the look-aside token generator (it is the current
  job, in state CHAIN): with every chain busy with long messages, the GCM and XTS jobs
  behind it wait. Software that mixes long CMAC messages with latency-sensitive jobs keeps
  fewer than ``CHAINS`` long messages in flight.
* The jobs of a queue dispatched after a long CMAC job complete after it (ring order) and
  hold their job slots until then; the scheduler's cap (:doc:`sched`, "Next release:
  completions in ring order per queue") keeps such a queue to half the slots.
* An SG list of many short entries costs one list read per entry with one entry of
  look-ahead: entries shorter than about 16 bytes per round trip make the chain wait for
  its list reads.
* The budget's figures are estimates from the specified pipelines; the measured figures
  follow the budget table. As built, the first request leaves two cycles later than the
  budget counts (about 74 cycles of occupancy for *n* = 1, one per 4.6 cycles with 16
  chains; 257 for *n* = 4, one per 16.1 cycles against the limit of 20).
* As built, the per-chain pointers are 64 bits wide (``AXI_ADDR_W`` is not a parameter of
  the formatter): 3 x ``CHAINS`` x 64 flops for the request, SG list and next-entry
  addresses (3,072 at zonal-gateway), where 40-bit fields would take 1,920.
