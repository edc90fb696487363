Safety mechanisms: ECC, error handling, scrubbing and diagnostics
=================================================================

Specified; not yet built in RTL. Built and tested are only the parts this page builds on:
the SECDED code cells, the RAM wrappers' ``ECC`` and ``OUT_REG`` options and their shared
code stage ``jice_ram_ecc`` (:doc:`common`), which every user instantiates with ``ECC = 0``
and ``OUT_REG = 0``. Everything else on this page (the per-class error handling, the
context FAULT state, write-back and scrubbing, the registers, alarms, error injection and
the key-load port parity) has no RTL and no test yet; the new codes, registers and pins are
in :doc:`../formats`, :doc:`../registers` and :doc:`../interfaces`, each marked the same way.

Automotive SoCs integrate the engine under ISO 26262. The integrator needs every stored bit
protected, every fault reported to a safety controller, and a way to test the reporting in
the field (architecture, "Safety mechanisms"). This page fixes how the engine does that:
which arrays carry which code, what a corrected and an uncorrectable error do in each
array, how the context store repairs its words, and how software injects errors.

.. contents::
   :local:

Fault model and code
--------------------

* The code is the SECDED code of :doc:`common`, "SECDED code cells" (Hsiao, odd-weight
  columns), bit for bit: one code word per 64 data bits, the last code word of a word
  narrower (``k`` = 1 to 64 data bits, ``r`` check bits by the table there). A word of
  ``W`` data bits is stored as ``CODE_W(W)`` bits in the stored layout of that section
  (code word *w* at stored bits ``[72w +: k_w + r_w]``).
* Fault model: up to two flipped bits in one stored word of an array (a word is what one
  access of the wrapper reads). One flipped bit in a code word is corrected; two in one
  code word are detected; two in two code words are two corrections. Three or more in a
  code word are beyond the code (:doc:`common`, "Limits of the code, as built"): they may
  be miscorrected or pass unseen. The address is not part of the code, and an all-zero
  stored word is a valid code word (the code word of zero), so a row or macro fault that
  reads zeros or reads the wrong row is not detected by the code.
* A zeroize and the reset initialization write zeros through the encoder, which is the
  code word of zero (no inverted check bits): a zeroized word decodes as zero without
  error.
* Registers and flops outside the arrays below (pipeline registers, state machines, the
  per-context ``valid``, ``hold`` and ``fault`` flops, FIFOs of flops that are not listed
  below) are not covered by this page's code.

Array classes
-------------

Every array behind ``jice_ram_1p`` or ``jice_ram_1r1w`` is built with ``ECC = 1``, and so
are the two flop structures the table names (the inline frame records and the tag result
FIFOs). The arrays are grouped in classes: a class is the unit of counting, reporting and
injection. ``ECC_CLASSES`` = 14 (codes 0 to 13; 14 and 15 are reserved and have no
registers).

.. list-table:: Array classes (code, name, arrays and their owner)
   :header-rows: 1
   :widths: 6 14 40 40

   * - Code
     - Name
     - Arrays (owner instance)
     - Address in the error registers: [15:12] array select, [11:0] word index
   * - 0
     - ``CTX_KEY``
     - context key array, context inverse-cipher key array (``jice_ctx_store``:
       ``u_key_ram``, ``u_ikey_ram``)
     - select 0 key, 1 inverse-cipher key; index the context
   * - 1
     - ``CTX_HPOW``
     - context H-power array (``u_hpow_ram``; Key2 of an XTS context)
     - select 0; the context
   * - 2
     - ``CTX_STATE``
     - context state array (``u_state_ram``)
     - select 0; the context
   * - 3
     - ``CTX_SALT``
     - context salt array (``u_salt_ram``)
     - select 0; the context
   * - 4
     - ``ROB``
     - read reorder storage: field ring and control ring (``jice_rdma_rob``:
       ``u_rob_fld``, ``u_rob_ctl``)
     - select 0 field ring, 1 control ring; the ring word
   * - 5
     - ``DESC``
     - descriptor prefetch buffer (``jice_sched_pf``: ``u_pf_ram``)
     - select 0; the buffer word (queue x 4 + entry)
   * - 6
     - ``JOB``
     - job record RAM (``jice_sched_out``: ``u_job_ram``)
     - select 0; the job slot
   * - 7
     - ``COMP``
     - AES companion FIFO and its control copy (``jice_aes_unrolled`` or
       ``jice_aes_iter``: ``u_comp_ram``, new ``u_comp_ctl_ram``)
     - select 0 companion word, 1 control copy; the FIFO word
   * - 8
     - ``OBUF_LA``
     - look-aside output buffer and its control copy (``jice_outseq`` of the look-aside
       channel: the RAM of ``u_buf``, new control copy)
     - select 0 entry, 1 control copy; the buffer word
   * - 9
     - ``OBUF_IL``
     - inline output buffer and its control copy (``jice_outseq`` of the inline channel)
     - as ``OBUF_LA``
   * - 10
     - ``SLOT_KEY``
     - job-slot key material: the job-slot H-power RAM (``jice_ghash``: ``u_hpow_ram``)
     - select 0; the job slot
   * - 11
     - ``CMSG``
     - CMAC message buffer (``jice_fmt_chain_cmac``: ``u_cmsg``)
     - select 0; the buffer word (chain x 4 + word)
   * - 12
     - ``FRAME``
     - inline frame records (``jice_stream_ftab``, flops)
     - select: the field group (below); index the record
   * - 13
     - ``TAGRES``
     - tag result FIFOs (``jice_tag``: ``u_fifo_la``, ``u_fifo_il``, ``u_fifo_cmac``,
       flops)
     - select 0 look-aside, 1 inline, 2 CMAC; the FIFO word

Control copies. The AES companion FIFO and the two output buffers are in-order streams
whose entries carry their own routing: the companion word's control fields (``ret``,
``chain``, ``cend``, ``mac``, ``xts``, ``sres``, ``kind``, ``chan``, ``slot``, ``dir``,
``first``, ``last``, ``nbytes``: 26 bits, every field of ``comp_t`` but ``data``) say which
job and channel a token belongs to; the output buffer entry's ``det``, ``sres``,
``job_end``, ``slot`` and ``nbytes`` (13 bits) delimit the jobs. An uncorrectable error in
them would leave no owner to end. Each of these arrays therefore gets a second array on
the same address, written and read in the same cycles, that holds a copy of the control
fields as their own code word(s) (26 bits: one code word of 26 + 6 bits; 13 bits: 13 + 6).
In the main array the control fields are the top code word of the entry (``comp_t`` and
``obuf_t`` put ``data`` in the low 128 bits, so the control fields are code word 2 of the
split). The user takes the control fields from the main array's code word when it decodes
without an uncorrectable error, else from the copy. Under the fault model (two flipped bits
per stored word of each array) at least one of the two is always correct, so the owner of
an entry is always known; only the data code words decide whether a job ends. Both copies
uncorrectable (four or more flips) is beyond the model: the user takes the copy's fields as
decoded, reports the error, and the end of the job it names is not guaranteed. The other
classes need no copy: the owner of their words is known from flops (the context index, the
ring word reserved per beat, the queue's buffer entry, the slot, the chain, the record
index, the channel's result order).

Frame records (class 12). A record of ``jice_stream_ftab`` (``il_frame_t``, 328 bits) is
written field by field at different times: at admission (slot, context, direction, bypass,
AAD length, PN, PN + 1), at the check (``ctx_ok``, ``chk_done``, ``pre_status``, the
receive copies, the replay sum), at the PN recovery (recovered PN), at the frame's end
(``len_done``, ``eg_len``, ``fill``). Each group written together is its own code word or
words, encoded at its write; the array select of the error address names the group (0
admission, 1 check, 2 recovery, 3 end). The frame table's readers (the PN recovery's view
of every record, the head's verdict) decode each group after its register, so one decoder
per record and group; the stream unit's page fixes the groups' bit layout when the feature
is built. A record group read with an uncorrectable error ends the frame (below).

Tag result FIFOs (class 13) are ``jice_fifo`` with flop storage and ``CLEAR_ON_POP``; with
``ECC = 1`` (a new parameter of ``jice_fifo``, below) the flop storage holds the code words,
the encoder is at the push and the decoder after the head multiplexer; a popped word is
written with zeros, the code word of zero.

Widths, code words and macro mapping
------------------------------------

Stored widths follow from :doc:`common`, "Word split and stored layout". The macro choice
is the wrapper's least-area rule (``jice_ram_macro_pkg::pick_macro``) applied to the stored
width; an array of at most 4,096 stored bits stays in flops. The mappings below were worked
out from that rule and the package's macro table, not printed by a test; ``make lint``
elaborates them once the users are switched (``COMMON_ASAP7`` already elaborates 256 x 256
and 16 x 312 with ``ECC = 1``), and the ``common_ram`` bench prints them when its arrays
are given ``ECC = 1``.

.. list-table:: Arrays with ECC (zonal-gateway / body-controller)
   :header-rows: 1
   :widths: 14 16 14 28 28

   * - Array (class)
     - Words x data bits
     - Code words; stored bits (check bits)
     - Mapping without ECC
     - Mapping with ECC
   * - key, ikey (0), each
     - 256 x 256 / 16 x 256
     - 4 x (64+8); 288 (32)
     - 1 ``fakeram7_256x256`` / flops
     - 1 x 9 ``fakeram7_256x32`` / 1 x 14 ``fakeram7_64x21``
   * - H powers (1)
     - 256 x 512 / 16 x 256
     - 8 x 72; 576 (64) / 288 (32)
     - 1 x 2 ``fakeram7_256x256`` / flops
     - 1 x 18 ``fakeram7_256x32`` / 1 x 14 ``fakeram7_64x21``
   * - state (2)
     - 256 x 312 / 16 x 312
     - 4 x 72 + (56+7); 351 (39)
     - 1 x 10 ``fakeram7_256x32`` / 1 x 15 ``fakeram7_64x21``
     - 1 x 11 ``fakeram7_256x32`` / 1 x 17 ``fakeram7_64x21``
   * - salt (3)
     - 256 x 128 / 16 x 128
     - 2 x 72; 144 (16)
     - 1 x 4 ``fakeram7_256x32`` / flops
     - 4 x 7 ``fakeram7_64x21`` / flops
   * - reorder field ring (4)
     - 256 x 130 / 64 x 66
     - 2 x 72 + (2+4); 150 (20) / 72 + 6; 78 (12)
     - 2 x 3 ``fakeregfile_128x64`` / 2 x 2 ``fakeregfile_32x46``
     - unchanged / unchanged
   * - reorder control ring (4)
     - 128 x 130 / 96 x 66
     - as the field ring
     - 1 x 3 ``fakeregfile_128x64`` / 1 x 2 ``fakeregfile_128x64``
     - unchanged / unchanged
   * - descriptor prefetch (5)
     - 32 x 512 / 8 x 512
     - 8 x 72; 576 (64)
     - 1 x 12 ``fakeregfile_32x46`` / flops
     - 1 x 13 ``fakeregfile_32x46`` / 1 x 13 ``fakeregfile_32x46``
   * - job record (6)
     - 24 x 516 / 4 x 516
     - 8 x 72 + (4+4); 584 (68)
     - 1 x 12 ``fakeregfile_32x46`` / flops
     - 1 x 13 ``fakeregfile_32x46`` / flops
   * - companion FIFO (7)
     - 64 x 154 / 64 x 154
     - 2 x 72 + (26+6); 176 (22)
     - 1 x 3 ``fakeregfile_64x64`` / same
     - unchanged / unchanged
   * - companion control copy (7)
     - 64 x 26 / 64 x 26
     - 26+6; 32 (6)
     - (new)
     - flops / flops
   * - output buffer, each channel (8, 9)
     - 64 x 141 / 16 x 141
     - 2 x 72 + (13+6); 163 (22)
     - 1 x 3 ``fakeregfile_64x64`` / flops
     - unchanged / flops
   * - output buffer control copy (8, 9)
     - 64 x 13 / 16 x 13
     - 13+6; 19 (6)
     - (new)
     - flops / flops
   * - job-slot H powers (10)
     - 32 x 512 / 8 x 256
     - 576 (64) / 288 (32)
     - 1 x 12 ``fakeregfile_32x46`` / flops
     - 1 x 13 ``fakeregfile_32x46`` / flops
   * - CMAC message buffer (11)
     - 64 x 128 / 16 x 128
     - 2 x 72; 144 (16)
     - 1 x 2 ``fakeregfile_64x64`` / flops
     - 1 x 3 ``fakeregfile_64x64`` / flops
   * - frame records (12)
     - 8 x 328 / 4 x 328
     - per field group (above); about 373
     - flops
     - flops
   * - tag result FIFOs (13)
     - look-aside ``JOB_SLOTS`` x 134, inline ``INLINE_FRAMES`` x 134, CMAC x 150
     - 2 x 72 + (6+4); 154 (20); CMAC 2 x 72 + (22+6); 172 (22)
     - flops
     - flops

At body-controller the key, inverse-cipher key, H-power and prefetch arrays cross the
4,096-bit flop limit with their check bits (16 x 288 = 4,608 bits, 8 x 576 = 4,608 bits)
and become macros; the netlist simulation (``make gls``) then needs models named after
``fakeram7_64x21`` (present) and ``fakeregfile_32x46`` (present). The layout's macro count
at body-controller grows from 3 + 15 arrays' tiles to 14 x 3 + 17 + 13 tiles more; the
area is the flow's report (``make pnr``), not estimated here.

Read latency
------------

The decoder adds about 9 gate levels to the data and about 17 to the flags after the read
data (:doc:`common`, "Logic depth and registers"). After a behavioral (flop) array the read
data comes from the array's read register, and decoder plus the user's capture register
fit in the 2 ns cycle. After a macro the read data is the macro's output (and the row
multiplexer when tiled in depth): the access time, the multiplexer and the decoder do not
fit in one cycle with the user's logic, so the wrapper's ``OUT_REG`` stage is added after
the decoder.

Rule: an array gets ``OUT_REG = 1`` exactly when its stored bits exceed
``flop_max_bits()`` (4,096), that is when it is mapped to macros on ASAP7. The rule is
evaluated from ``DEPTH`` and the stored width alone, the same in simulation and synthesis
(it does not depend on ``JICE_ASAP7``), so the simulated latency is the synthesized one.
A new constant function gives it to the users: ``jice_ram_macro_pkg::ram_rd_lat(depth,
width, ecc)`` = 2 when ``ecc`` and ``depth * ecc_code_w(width) > flop_max_bits()``, else 1.
Every user is built for the value its configuration gives: its read pipeline (the cycle
it expects the data, the length of its in-flight record of reads) is a function of that
parameter, checked at elaboration against the wrapper's ``OUT_REG``. Exceptions:

* The context store reads its five arrays in one access and answers with the five words
  together: it builds every one of them with ``OUT_REG = 1`` (the largest latency of the
  five; at body-controller the salt array stays in flops but gets the stage too).
* ``jice_fifo`` with ``RAM = 1`` (the output buffers) gains the parameters ``ECC`` and
  ``OUT_REG`` and passes them to its ``jice_ram_1r1w``; it issues reads ahead with room
  for the reads in flight, so its output buffer grows from two to ``ram_rd_lat + 1``
  entries to keep one pop per cycle. ``jice_fifo`` with flop storage and ``ECC = 1``
  (the tag result FIFOs) adds no cycle: the decoder is after the head multiplexer, and its
  consumers register ``out_data_o`` before logic.

.. list-table:: Added read latency (cycles) and where the extra stage goes
   :header-rows: 1
   :widths: 24 10 10 56

   * - Array
     - zonal-gateway
     - body-controller
     - Stage and effect
   * - context key, ikey, H powers, state, salt
     - +1
     - +1
     - ``OUT_REG`` in each wrapper; a context read answers at *t* + 3 instead of *t* + 2
       (formatter and inline unit); the store's read pipeline and requester flag get one
       more stage
   * - reorder field and control rings
     - +1
     - +1
     - ``OUT_REG``; read data three cycles after the grant; the consumers' delivery
       pipelines one stage longer
   * - descriptor prefetch
     - +1
     - +1
     - ``OUT_REG``; dispatch reads the head entry one cycle earlier (the head is known in
       flops)
   * - job record
     - +1
     - 0
     - ``OUT_REG`` at zonal-gateway; job output valid *t* + 4
   * - companion FIFO
     - +1
     - +1
     - ``OUT_REG``; unrolled pipeline: the FIFO word is read three cycles before its token
       leaves (now two), so the token's latency is unchanged; iterative unit: the release
       of the oldest token is decided three cycles ahead (now two, from the stage-2
       register), and a bypass token's latency grows from 3 to 4 cycles; the control copy
       (flops) is read with the word and delayed by one register to match
   * - output buffers
     - +1
     - 0
     - ``OUT_REG`` inside ``jice_fifo``; three-entry read-ahead buffer at zonal-gateway
   * - job-slot H powers
     - +1
     - 0
     - ``OUT_REG``; the slot's powers arrive one cycle later after the job's first GHASH
       token (a tail issue of a job with fewer than q blocks may wait one cycle for them)
   * - CMAC message buffer
     - +1
     - 0
     - ``OUT_REG``; the chain unit issues the buffer read one cycle earlier (the next
       block of a chain is known from its block count), so a round trip stays within the
       return path's bound of the AES latency plus 4 cycles
   * - frame records, tag result FIFOs
     - 0
     - 0
     - decoders after the flops, no register stage

Targets (requirement figures, unchanged; checked by the existing tests with ECC on:
``top_perf_la_4k`` and ``top_perf_la_64b`` for the look-aside rates, ``top_il_perf`` for
the inline latency, rate and ICV figures, all at zonal-gateway). Throughput is not
affected: every added stage is pipelined and takes one read per cycle as before. Inline
latency, the architecture's budget of about 66 of the 72 cycles allowed: one more for the
context read and one more for the inline output buffer, about 68. The ICV: at most one more
(the job-slot H powers for a short tail), within the 16 cycles. These are estimates from
the stages above; the tests measure them once the feature is built.

Error reporting
---------------

Each read of a protected word gives the decoder's result with its data (``ecc_ce_o``,
``ecc_ue_o``, one stage later with ``OUT_REG``). The owning unit turns the results of its
arrays into one event per class and cycle, from a register (``jice_pkg::ecc_evt_t``, new):
``ce`` (2 bits: the number of words of the class corrected in the cycle, 0 to 3),
``ue`` (some word of the class uncorrectable), ``ce_addr`` and ``ue_addr`` (16 bits, the
address of the table above of one word of each kind, the lowest array select when several
arrays of a class report in one cycle). Every read's result is reported, also of reads
whose data the unit then does not use; a unit reads only words written since reset (the
context arrays are written by the reset initialization; every other array is read only at
words it holds), so no power-up content is ever reported. Syndromes are not reported: no
register needs them.

The event of every class goes to ``jice_regs`` (``ecc_evt_i[ECC_CLASSES]``), which keeps
the registers of "Registers" below:

* per class a correctable count (16 bits, saturating at 0xFFFF: it adds ``ce`` and stops
  there), the address of the last correctable error, an uncorrectable flag (set by ``ue``,
  held until software clears it) and the address of the last uncorrectable error;
* IRQ_STATUS.ECC_CE (set by any ``ce`` of any class) and IRQ_STATUS.ECC_FATAL (set by any
  ``ue``), each held until software writes 1 to it, with their IRQ_ENABLE bits;
* ``alarm_ce_o``: a flop, high in the cycle after each cycle in which any class reported a
  correction (``ce`` not zero), low otherwise; several corrections in one cycle give one
  cycle high, corrections in consecutive cycles a level of that many cycles. The counts are
  exact; the pin counts cycles with corrections.
* ``alarm_fatal_o``: the flop of IRQ_STATUS.ECC_FATAL itself, high from the cycle after the
  first uncorrectable error until software clears the bit, independent of IRQ_ENABLE.

Both pins are in the core clock domain; the integrator synchronizes them at a safety
controller on another clock (``alarm_ce_o`` then needs a pulse stretcher or the counts).

Error handling: context words
-----------------------------

Classes 0 to 3. A context read returns the five words of one context (key, inverse-cipher
key, H powers, state, salt) with the ECC result of each.

Correctable error (in one or more of the five words, none uncorrectable): the corrected
words are used as if read clean, counted, and written back (next section). Nothing else
changes: the job or frame runs, bit-exact.

Uncorrectable error in any of the five words of a read of context *c*: the words are not
used as data, ``fault[c]`` is set (next but one section), and the operation that read them
ends as follows. No key, H power, salt or state bit of such a read reaches a token, an
output, a register or a write.

.. list-table:: Uncorrectable context word, by reader
   :header-rows: 1
   :widths: 22 78

   * - Read
     - End
   * - Formatter, look-aside job (GCM, GMAC, CMAC, XTS, key import's KEK read)
     - The job issues no J0, AAD, TEXT, LEN, TAG, return or chain token: its one token is
       the NULL token with status ``ECC_ERR`` and phase ``CTX``, issued in place of its
       first token, so no data, tag or key use happens. Its field items are discarded as
       after an abort; nothing is written to its destination; its completion has
       ``ECC_ERR``, ``CTX``, BYTES 0. ``ECC_ERR`` ranks above every check the formatter
       makes on the answer (policy, key size, usage), which read the state word.
   * - Inline unit, frame check
     - The frame fails its check made before encryption: it leaves with the header kept,
       every byte after the AAD_LEN header zeroed, a zero ICV on transmit, status
       ``ECC_ERR`` on its last egress beat; no PN update, no statistics count but IL_DROP.
   * - Attribute window: ATTR_RD
     - The response carries zeros in place of the state word (not the corrupted word) and
       CTX_STATUS.FAULT set.
   * - ATTR_WR, IL_PN (an inline PN update or a raise)
     - The merge is not written (the operation's write is dropped), so no field is written
       into an uncorrectable word; ATTR_WR answers like ATTR_RD above; an IL_PN still
       gives ``il_upd_done_o`` (the inline unit's log retires the entry).
   * - INSTALL operation (the state read of an install or of an import's install into
       context *c*)
     - Nothing is written: the install ends without writing key, state, salt, H powers or
       inverse-cipher key; ``hold[c]`` is released; ``valid[c]`` keeps its value; the
       key-load response is ``ECC_ERR`` (code 7); an import completes with ``ECC_ERR``,
       phase ``CTX``, target untouched. The attributes of an uncorrectable state word
       cannot be merged: software zeroizes the context (which writes the code word of zero
       and clears the FAULT) and installs again. Only the state word decides here: another
       word of the context uncorrectable in the same access is counted and sets FAULT,
       which the install's successful end clears, since it rewrites that word.
   * - H pass of an install (the HKEY token's companion word uncorrectable, class 7)
     - The install has written key, state and salt; H cannot be computed. The install ends
       without the HPOW write: ``fault[c]`` set, ``hold[c]`` released, key-load response
       ``ECC_ERR`` (an import: completion ``ECC_ERR``, phase ``BUF``). The context keeps
       FAULT until an install or zeroize of it succeeds.
   * - Scrubber, write-back's read
     - ``fault[c]`` set; counted; nothing else.

FAULT state
-----------

``fault[c]`` is one flop per context in ``jice_ctx_keyport`` beside ``valid`` and ``hold``
(``ctx_fault_o[NUM_CTX]``, new). Set by an uncorrectable read of any of *c*'s five words
(any reader above) and by a failed H pass. Cleared only by the successful end of an
install of *c* (key-load INSTALL or import, when ``valid[c]`` is set), by the ZERO
operation of a zeroize or zeroize-all of *c*, and by reset (the reset initialization writes
every context). While set:

* Dispatch: a look-aside job of *c* ends at dispatch with ``CTX_FAULT`` and phase
  ``DISPATCH``, like ``CTX_INVALID`` (one NULL token, completes in order, no data access).
  Order of the dispatch checks: ``DESC_MALFORMED``, then ``CTX_FAULT``, then
  ``CTX_INVALID``. The scheduler takes ``ctx_fault_i`` from flops as it takes
  ``ctx_valid_i``.
* A job of *c* dispatched before the fault and not yet answered: its answer, if it has no
  uncorrectable word (a transient error), ends the job with ``CTX_FAULT``, phase
  ``DISPATCH``, in the same way as an uncorrectable answer (the formatter samples
  ``fault[c]`` with the answer). Jobs answered before the fault run to their end with the
  words they read.
* Inline: a frame of *c* fails its check made before encryption with ``CTX_FAULT``
  (header kept, rest zeroed, zero ICV on transmit, status on the last beat, IL_DROP).
  Order: ``CTX_FAULT`` before ``CTX_INVALID`` and the other checks.
* Key imports that name *c* as their KEK end with ``CTX_FAULT`` (phase ``DISPATCH``); an
  import into *c* is an install and is allowed.
* CTX_STATUS.FAULT (bit 10) reads 1 after a CTX_CMD READ of *c*. ATTR_WR and RAISE of *c*
  are carried out when their state read decodes without an uncorrectable error (a FAULT
  from a key, H-power or salt word leaves the state word usable); otherwise their write is
  dropped (the table above).
* The scrubber and the write-back run as for any context.

The context's other flops are not changed by FAULT: a valid context stays valid (an
install's new jobs are held as before); ``STATUS.IDLE`` and the drain interlock are as
before, so a zeroize or install of a FAULT context runs normally.

Error handling: data buffers
----------------------------

Classes 4 to 13. A correctable error is corrected, counted and invisible: the data used is
the corrected data, and every job and frame is bit-exact. No data buffer writes back (each
word is read once, or again only from its own later write). An uncorrectable error ends
only the job or frame that owns the word; every other job, queue, context and frame runs
on, and the engine stays ready (STATUS, the queues, the key-load port; no reset needed).

"From the error on" below means: from the token, item or entry in which the unit that
found the error registers it; tokens of the job that passed that point before are handled
as usual (their bytes may have been written). A job ended this way has no tag written and
no ``OK`` status; a GHASH slot it held is freed as after a read error (its NULL token, or
the GHASH unit's own end of the slot for class 10).

.. list-table:: Uncorrectable word in a data buffer
   :header-rows: 1
   :widths: 16 42 42

   * - Class
     - Look-aside job (and chain job)
     - Inline frame
   * - ``ROB``, a field beat (IV, AAD, payload, expected tag, SG list, chain message,
       import blob)
     - Handled as a read error of that beat: the read DMA delivers the item flagged with
       ``ECC_ERR`` and the phase of the field (``IV``, ``AAD``, ``PLD``, ``ETAG``, ``SG``,
       or ``BLOB``), stops the job's reads, discards its remaining beats; the formatter
       ends it with a NULL token at once; bytes already written stay.
     - (no inline data passes the reorder storage)
   * - ``ROB``, a descriptor beat
     - Handled as a descriptor read error: the queue halts with halt status ``ECC_ERR``
       and halt phase ``DESC``, the descriptor is not dispatched, no completion; other
       queues run. Software restarts the queue as after a descriptor read error.
     -
   * - ``DESC``
     - Read at dispatch (the head entry): the job takes a slot and ends as a malformed
       descriptor does (one NULL token, no data access, completion in order) with
       ``ECC_ERR`` and phase ``BUF``. COOKIE and CTX of its completion are the decoded
       fields and are not to be trusted when their code word was the uncorrectable one
       (COOKIE is code word 1 of the descriptor): software identifies the descriptor by
       the completion's ring position, since completions are in ring order.
     -
   * - ``JOB``
     - Each of the three dispatch outputs reads the record; an uncorrectable record is
       delivered to each as a job with a dispatch error ``ECC_ERR`` (the read DMA drops it,
       the formatter issues one NULL token with ``ECC_ERR``, phase ``BUF``, the write DMA
       writes no data and waits for its end record); cookie, context and IRQ bit come from
       the slot's flops, so the completion is complete.
     -
   * - ``COMP``
     - The token's data code words uncorrectable: the route stage does not use the token's
       block. It sends ``GH_NULL`` with ``ECC_ERR``, phase ``BUF`` to GHASH (the slot is
       freed, the tag unit's result carries the status) and marks the job's slot killed;
       the job's later tokens are dropped at the route stage (no output, no GHASH, no tag
       unit input) except its last token, which writes the job-end marker. No tag is
       written; the completion has ``ECC_ERR``, ``BUF``. A return or chain token: the
       chain ends with ``ECC_ERR`` (:doc:`chain`, "Ends of a chain"). An HKEY token (its
       flush flag is in the data word, so install and flush cannot be told apart from it):
       the route stage gives ``h_err_o`` with the H; the H-power unit, which knows whether
       it waits for an install's H or runs a flush (one key command at a time), fails the
       install's H pass (context words, above) or ignores it during a flush.
     - As for look-aside, except that the frame's later TEXT and AAD tokens are not
       dropped but write zero blocks (same byte counts) into the inline output buffer, so
       the frame leaves with its length, its payload zeroed from the error on, a zero ICV
       on transmit, no verdict on receive, status ``ECC_ERR`` on its last beat, and no PN
       update.
   * - ``OBUF_LA``, ``OBUF_IL``
     - The output sequencer does not emit the entry's data; it drops the job's later data
       entries and emits its end record with ``ECC_ERR``, ``BUF`` (no tag write); bytes
       already written stay.
     - The entry and the frame's later entries leave as zero bytes (same ``nbytes``), the
       ICV is zero, status ``ECC_ERR`` on the last beat, no PN update.
   * - ``SLOT_KEY``
     - Read at the job's first GHASH token: the GHASH unit does not use the powers; it
       ends the slot as after a NULL token (result aborted, ``ECC_ERR``, ``BUF``), drops
       the job's later GHASH tokens, and reports the slot killed to the route stage,
       which from then on treats the job as for ``COMP`` above (later TEXT output dropped,
       inline zeroed). The route stage sees the kill at most ``ram_rd_lat + 2`` cycles
       after the job's first GHASH token passed it; TEXT blocks that passed in between are
       output as usual.
     - As for look-aside, inline bytes zeroed from the kill on.
   * - ``CMSG``
     - The chain's message block is not used: the CMAC chain ends with ``ECC_ERR``,
       ``BUF`` (no MAC written, no verify result).
     -
   * - ``FRAME``
     -
     - The frame fails: its remaining payload leaves zeroed from the error on, zero ICV on
       transmit, status ``ECC_ERR`` on its last beat, no PN update, no RX verdict; the
       record takes no part in the PN forwarding of later frames (its update is not
       made, so they see none).
   * - ``TAGRES``
     - The result's tag is not used: the end record carries ``ECC_ERR``, ``BUF``, no tag
       written (encryption), no verify result (decryption). The result's owner is the head
       job of the channel's result order.
     - ICV zero, status ``ECC_ERR`` on the last beat, no PN update.

Status precedence: ``ECC_ERR`` found in a job replaces a later status of that job; a job
that already carries an error (a read error, an abort) keeps its first error, as for read
errors ("A job reports its first error", :doc:`../formats`). ``AUTH_FAIL`` and write errors
found after an ``ECC_ERR`` do not replace it. The tag unit's compare is never made with an
uncorrectable expected tag or E(K,J0) (both come through classes 7 and 10 only as tokens
and powers; their own per-slot registers are flops).

An uncorrectable word that no job owns any more (a read-back of a cleared job-slot entry,
a read of a discarded beat, a flush token's companion word) is counted and raises
ECC_FATAL and ``alarm_fatal_o``; it ends nothing.

Write-back and scrubbing of the context store
---------------------------------------------

Two more users of the context store's RAM port, both in ``jice_ctx_store``'s sequencer, both
below every other user:

Write-back (WB). When a context read (any reader, the scrubber included) corrects a word of
an array, the store loads a write-back register with the array, the context index and the
corrected data word (one register, as wide as the widest array, 512 bits at zonal-gateway)
unless it already holds a pending write-back; it then writes the word, re-encoded, at the
port's next free cycle. A second correction while one is pending is counted but not written
back (the scrubber repairs the word on its next pass). A pending write-back is dropped when
any write to the same array and context is made after the read that loaded it (INSTALL,
HPOW, ZERO, ATTR_WR, IL_PN): that write's word is newer and freshly encoded, so a
write-back never writes over a newer word. The register is key material: it is loaded with
zeros when its write is made or dropped, and a zeroize of the context drops it (a ZERO
write is such a write).

Scrubber. ECC_CTRL.SCRUB_INTERVAL = *N* (16 bits; 0 = off, the reset value). With *N* > 0 a
counter requests one scrub read every *N* core cycles: a read of all five words of the next
context index, walking 0 .. ``NUM_CTX``-1 and wrapping (ECC_SCRUB shows the next index and
the number of completed walks). A scrub read corrects and writes back like any read (WB),
and an uncorrectable word sets ``fault[c]``. It loads neither the formatter's nor the
inline unit's response register and gives no response. Contexts with ``hold[c]`` set
(install or zeroize in progress) are skipped, so no scrub result arrives after the ZERO
or INSTALL write of a pending command. A request not yet granted stays pending; requests
do not accumulate (the counter restarts at the grant).

Port arbitration and the one-cycle bound. The grant is the store's registered
``int_gnt_q`` (:doc:`ctx`, "Port arbiter and context reads"). WB and scrub reads are
granted for cycle *t* + 1 only when, in cycle *t*, no context read is requested (formatter
or inline), no other sequencer operation is running or requested, and no key command
operation is waiting; WB before the scrub read. They never use the "refused once" rule of
the other internal accesses. So a context read requested in the cycle of a WB or scrub
access waits exactly one cycle, a read never waits for two such accesses in a row (after
one, a waiting read blocks the next grant), and a read already waiting is never delayed by
them: a job's or frame's context read is delayed by at most one cycle by the write-back and
the scrubber together. A walk of 256 contexts takes at least 256 *N* cycles; with reads
requested in every cycle (not a legal sustained load: at most one context read per job)
the scrubber would not progress.

Error injection
---------------

Software and tests prove each detection path with the injection register (ECC_INJ,
ECC_INJ_POS, ECC_LOCK in "Registers"):

* Arm: a write of ECC_INJ with ARM = 1 sets CLASS (4 bits), DOUBLE (0 single, 1 double)
  and arms the injection; ECC_INJ_POS holds POS0 and POS1 (10 bits each): stored-bit
  positions of the class's stored word (the stored layout, code word *w* at ``[72w +:
  ...]``; for a class with a control copy or several arrays, of the array that is written
  next, below). A write while armed re-arms with the new values.
* Apply: the next write to an array of the armed class (the first in time; two arrays of
  the class written in one cycle: the lower array select) stores its code word XOR a mask
  with bit POS0 set, and with DOUBLE also bit POS1 (POS1 equal to POS0 gives no flip with
  DOUBLE: the two flips cancel; a position at or above the array's stored width flips
  nothing). The flip is applied after the encoder, so the stored word carries the error
  and the data written is unchanged. The wrappers get a new input ``flip_i`` (stored
  width) for it, XORed into the storage's write data; 0 in every other write.
* Done: in the cycle after the write, ARM reads 0 and DONE 1 (DONE stays 1 until the next
  arm). The owning unit reports the write with a one-cycle ``ecc_inj_done`` of the class.
  A reserved class (14, 15) never completes: ARM stays 1 (software disarms with a write of
  ARM = 0).
* A single flip in one code word is corrected at every read of the word until it is
  rewritten; two flips in one code word make it uncorrectable; two in two code words are
  two corrections. The injection does not choose the word: under traffic, the word is
  whichever is written next, so software and tests find it from the error address
  registers and the job that ends.
* Lock: ECC_LOCK.LOCK is write-once: a write of 1 sets it until core reset; a write of 0
  has no effect. While it is set, injection is disabled: an armed injection is disarmed
  (ARM 0, DONE unchanged), a write of ECC_INJ with ARM = 1 gets PSLVERR and has no effect,
  and ``flip_i`` is 0 everywhere (the units also gate it with the lock).
* No injection or status register returns a key, H, salt or data bit: ECC_INJ and
  ECC_INJ_POS read back their own fields, the counters and addresses are counts and word
  addresses, and the flip is applied inside the owning unit from the positions alone.

Key-load port parity
--------------------

Parameter ``KEY_PARITY`` of ``jice_top`` (bit, passed to ``jice_ctx``; 1 in both shipped
configurations). With it, the key-load port carries one odd-parity bit per byte of each key
word from the HSM: ``key_req_key_par_i`` (``KEY_W/8`` = 32 bits, bit *i* for key bits
``[8i+7:8i]``), ``key_req_key2_par_i`` (32), ``key_req_ssci_par_i`` (4) and
``key_req_salt_par_i`` (12). Odd parity: the byte and its parity bit together have an odd
number of ones (parity bit = NOT XOR of the byte).

* Checked bytes: the bytes an INSTALL stores, that is the key's bytes of its key size
  (from bit 255 down), Key2's of the same size when the usage is XTS, SSCI and salt when
  ``xpn`` = 1. Bytes the command ignores, and every byte of ZEROIZE and ZEROIZE_ALL, are
  not checked.
* The parity bits are registered with the command at acceptance and are key material (they
  are functions of key bits): their registers are loaded with zeros with the key
  registers.
* Check: in the check cycle, after ``BAD_USAGE`` and before ``BAD_KEY2``: any checked byte
  with even parity gives response ``BAD_PARITY`` (code 6, :doc:`../formats`); nothing
  changes (no hold, no drain, no write: the target context is untouched, its jobs run).
  Depth: an XOR of 9 inputs per byte and an OR of 80 results after the command register,
  in the check cycle.
* Key imports take their key from the unwrap, not from the port: no parity; the key wrap's
  integrity check protects it.
* With ``KEY_PARITY`` = 0 the parity inputs are ignored (they stay ports; the integrator
  ties them off).

No alarm is raised for a parity error: the HSM has its response (and the key-load
interrupt, IRQ_STATUS[18], follows every response).

Registers and pins (summary)
----------------------------

Full definitions: :doc:`../registers` ("Safety registers") and :doc:`../interfaces`
("Next release: safety mechanisms").

======================  ======  ========================================================
Register (offset)       Access  Fields
======================  ======  ========================================================
ECC_CTRL (0x600)        RW      [15:0] SCRUB_INTERVAL; reset 0
ECC_SCRUB (0x604)       RO      [7:0] next context of the walk; [31:16] completed walks
ECC_INJ (0x608)         RW      [3:0] CLASS, [4] DOUBLE, [8] ARM, [9] DONE (RO), [31]
                                LOCKED (RO)
ECC_INJ_POS (0x60C)     RW      [9:0] POS0, [25:16] POS1
ECC_LOCK (0x610)        RW      [0] LOCK, write-once
ECC_CNT_c (0x640+8c)    RW1C    [15:0] CE_COUNT, [16] UE; write [16] = 1 clears UE,
                                [31] = 1 clears CE_COUNT
ECC_ADDR_c (0x644+8c)   RO      [15:0] CE_ADDR, [31:16] UE_ADDR
IRQ_STATUS (0x030)      RW1C    adds [19] ECC_CE, [20] ECC_FATAL
IRQ_ENABLE (0x034)      RW      adds [19], [20]
CTX_STATUS (0x408)      RO      adds [10] FAULT
======================  ======  ========================================================

Pins of ``jice_top``: ``alarm_ce_o``, ``alarm_fatal_o`` (core domain, from flops);
``key_req_key_par_i``, ``key_req_key2_par_i``, ``key_req_ssci_par_i``,
``key_req_salt_par_i``. Codes: status ``ECC_ERR`` (15) and ``CTX_FAULT`` (16), phases
``CTX`` (12) and ``BUF`` (13), key-load responses ``BAD_PARITY`` (6) and ``ECC_ERR`` (7)
(:doc:`../formats`).

C header. ``sw/jice_regs.h`` is generated by ``sw/gen_regs_h.py`` from the localparams of
``rtl/pkg/jice_reg_pkg.sv``; ``make lint`` (``lint-sw``) fails when it differs. The new
offsets and fields are added to ``jice_reg_pkg`` with the feature (``REG_ECC_CTRL`` = 0x600,
``REG_ECC_SCRUB`` = 0x604, ``REG_ECC_INJ`` = 0x608, ``REG_ECC_INJ_POS`` = 0x60C,
``REG_ECC_LOCK`` = 0x610, ``REG_ECC_CNT_BASE`` = 0x640, ``REG_ECC_STRIDE`` = 0x008,
``ECC_CNT`` = 0x000, ``ECC_ADDR`` = 0x004, the field positions, ``IRQ_ECC_CE_BIT`` = 19,
``IRQ_ECC_FATAL_BIT`` = 20, ``CTXST_FAULT_BIT`` = 10, ``ECC_CLASSES`` = 14) and the header
is regenerated by ``python3 sw/gen_regs_h.py``; not done yet, since the package is the
shared definition the integration fixes. The status codes, phases and response codes are
not generated: they are typed in ``sw/jice_drv.h`` (``enum jice_status``, the ``JICE_PH_*``
defines), which gains ``JICE_ST_ECC_ERR`` = 15, ``JICE_ST_CTX_FAULT`` = 16,
``JICE_PH_CTX`` = 12 and ``JICE_PH_BUF`` = 13 with the feature (that enum also lacks
``KEY_REFUSED`` = 14 today).

Assertions and cover points
---------------------------

Concurrent assertions (``jice_assert.svh``), in the module named:

* ``jice_ram_1p``, ``jice_ram_1r1w``: ``flip_i`` is zero unless the cycle writes; with
  ``ECC = 0``, ``flip_i`` is zero; the ECC flags are never both set.
* Every owner: the class event's ``ce`` equals the number of corrected reads of the cycle;
  ``ue`` exactly when some read of the class was uncorrectable; ``ecc_inj_done`` only in
  the cycle after a write with a non-zero ``flip_i``, at most once per arm; no read of a
  word not written since reset (the rings and FIFOs: only held words; the context arrays:
  after the reset initialization).
* ``jice_regs``: each count equals the saturated sum of its class's ``ce`` since its last
  clear, never wraps, holds at 0xFFFF; UE, ECC_FATAL and ``alarm_fatal_o`` set exactly by
  ``ue``, cleared only by an APB write; ``alarm_ce_o`` is the registered OR of the ``ce``
  fields; while LOCK is set, ARM is 0 and ``flip`` outputs are 0; LOCK never falls out of
  reset.
* ``jice_ctx_store``: a WB or scrub grant only in a cycle after one with no reader request
  and no other sequencer request; no context read waits more than one cycle for WB and
  scrub accesses; a WB write never follows a write of the same array and context made
  after its read; the WB register is zero when no write-back is pending; a scrub read
  never of a context with ``hold`` set.
* ``jice_ctx_keyport``: ``fault[c]`` rises only with an uncorrectable read of *c* or a
  failed H pass, falls only at an install's successful end, a ZERO of *c* or reset; a
  command with a parity error issues no operation (no ``hold``, no ``drain_ctx_o``
  change, no RAM write) and answers ``BAD_PARITY``.
* ``jice_fmt``: after an answer with an uncorrectable word or with ``fault`` set, the
  job's only token is its NULL token; no key of such an answer reaches the token register.
* ``jice_route``: a token with an uncorrectable data code word writes no look-aside output
  and only zero inline data; after a kill, no token of the slot reaches GHASH or the tag
  unit, and no look-aside TEXT output is written for it.
* ``jice_outseq``: after an uncorrectable entry, the job's end record carries
  ``ECC_ERR`` and no tag; inline data of the frame after it is zero.
* ``jice_fifo`` (``RAM = 1``, ``OUT_REG = 1``): one pop per cycle at full rate with the
  three-entry buffer; every word in exactly one place (RAM, in flight, buffer).

Cover points (``dv/coverage/cover_points.txt``, with the feature): per class a corrected
read and an uncorrectable read; a correctable context word written back; a write-back
dropped by a newer write; a scrub read that corrects and one that finds an uncorrectable
word; a context read delayed by one cycle by a scrub read and by a write-back; FAULT
entered by a job read, an inline read, the scrubber and an H pass, and left by install
and by zeroize; a job and a frame ending ``CTX_FAULT``; a ``COMP`` error on a TEXT, an
AAD, a J0, a return and an HKEY token; an ``OBUF`` error on the first and on the last data
entry of a job; a ``SLOT_KEY`` kill with TEXT blocks already output; an injection per
class, single and double, and an arm refused by LOCK; ``BAD_PARITY`` per key word; a
saturated counter.

Test plan
---------

Rows for :doc:`../testplan` once the feature is built; every test below is new and "not
built" today. Every top-level test runs in both shipped configurations with random
initial state and the assertions on, like the other top-level tests; expected values of
every job and frame not hit by an error come from the reference model; the expected code
words, syndromes and corrected data come from the SECDED bench's own model
(``dv/unit/secded/secded_model.sv``), written from :doc:`common`.

.. list-table::
   :header-rows: 1
   :widths: 30 34 26 10

   * - Feature
     - Tests
     - Checks
     - Status
   * - Context words: single errors corrected bit-exact, counted, the pulse, the
       write-back, the scrubber's repair
     - ``top_ecc_ctx``: single injections into key, inverse-cipher key, H-power, state
       and salt words (installs and attribute writes after an arm) under look-aside traffic
       on every queue and inline traffic
     - every job and frame as the model; ECC_CNT_c +1 per corrected read, CE_ADDR the
       context; ``alarm_ce_o`` one cycle high per cycle with a correction; the stored code
       word clean after the write-back (read from the array by hierarchy and checked
       against the model's code word); with SCRUB_INTERVAL set and no job of the context,
       the scrubber's walk repairs the word (ECC_SCRUB walks counted)
     - not built
   * - Context words: double errors, FAULT until reinstall, other contexts unaffected
     - ``top_ecc_ctx``: double injections into each class 0 to 3, then jobs and frames of
       that context and of others; an install of the FAULT context; an install whose
       state read is uncorrectable; an H pass with an uncorrectable HKEY companion word
     - the first job ends ``ECC_ERR``, phase ``CTX``, no data or tag write, BYTES 0; later
       jobs and frames of the context ``CTX_FAULT`` until the install or zeroize;
       CTX_STATUS.FAULT; ECC_FATAL, ``alarm_fatal_o`` held until cleared; install
       response ``ECC_ERR`` where specified; jobs of every other context as the model
     - not built
   * - Data buffers under traffic on all queues and the inline port
     - ``top_ecc_buf``: single and double injections into each class 4 to 13 while random
       look-aside jobs run on every queue and frames on the inline port
     - single errors invisible (every job and frame as the model, counts exact); each
       double error ends exactly the one job or frame that owns the word (or none, when
       the flipped word is one that no job reads, such as a cleared job-slot entry: then
       the count, UE flag and ECC_FATAL only), with the status
       and phase of the table (descriptor beat: the queue halts, ``ECC_ERR``, ``DESC``);
       its written bytes a prefix of the model's output, inline payload a prefix of the
       model's output followed by zeros, no tag; afterwards STATUS idle and new jobs on
       every queue and new frames pass as the model, back to back (as in
       ``top_err_last_beat``, which shows the GHASH slots free that way)
     - not built
   * - Injection register, lock, no key bits
     - ``top_ecc_inj``: arm, DONE, re-arm, disarm, positions beyond the width, POS0 equal
       to POS1, LOCK set (write-once, disarms, ARM refused with PSLVERR), reset clears
       LOCK
     - register fields and PSLVERR as specified; no register read returns a key, H, salt
       or injected word (the key readback scan of ``top_key_readback`` over every
       register after injections)
     - not built
   * - Safety registers, interrupts, alarms
     - ``top_ecc_regs``: reset values, RW1C of UE and CE_COUNT, IRQ bits and enables,
       ``alarm_fatal_o`` independent of IRQ_ENABLE, the count saturating at 0xFFFF (the
       count deposited at 0xFFFE by hierarchy, then two corrections)
     - as specified
     - not built
   * - Key-load port parity
     - ``top_key_parity``: an even-parity byte in each key word (key, Key2 where built,
       SSCI, salt), in a byte the command ignores, and on ZEROIZE; the context's jobs
       running during the refused install
     - response ``BAD_PARITY`` and the context untouched (jobs as the model with the old
       key, attributes unchanged); ignored bytes and ZEROIZE not checked
     - not built
   * - Targets with ECC on
     - ``top_perf_la_4k``, ``top_perf_la_64b``, ``top_il_perf`` unchanged
     - the requirement's figures
     - not built
   * - Wrapper injection input, read latency function, FIFO with ``OUT_REG``
     - bench ``secded`` (``secded_ram`` with ``flip_i``), bench ``common`` (``fifo`` with
       ``RAM = 1``, ``ECC = 1``, ``OUT_REG = 1``), ``dv/formal/fifo.sby`` (a task with
       ``OUT_REG``), ``make lint`` (``lint-common``: the cells with the new parameters)
     - stored word = code word XOR ``flip_i``; ``ram_rd_lat`` against the mapping of every
       array of the memory table; FIFO order and full rate
     - not built

Integration steps
-----------------

In this order, each with its tests: (1) ``ram_rd_lat``, ``flip_i`` and the ``jice_fifo``
options in the common cells; (2) every user switched to ``ECC = 1`` with its latency,
``flip_i`` tied to 0, results unused, the control copies added: the whole suite must pass
unchanged, and the targets hold; (3) the events, ``jice_regs`` registers, pins and
injection; (4) the error handling per class; (5) FAULT, write-back and scrubber; (6)
parity. The shared definitions added to ``jice_pkg`` and ``jice_reg_pkg``
(``ecc_evt_t``, ``ecc_inj_t``, ``ECC_CLASSES``, ``ST_ECC_ERR``, ``ST_CTX_FAULT``,
``PH_CTX``, ``PH_BUF``, ``KRSP_BAD_PARITY``, ``KRSP_ECC_ERR``, the register offsets) are
those of this page and :doc:`../formats`.

Open points
-----------

* The frame records' field groups and decoder placement need the stream unit's page to fix
  the layout and the forwarding timing with the decoders in it.
* The body-controller layout gains about 70 macro tiles (key, inverse-cipher key, H-power
  and prefetch arrays leave flops); whether the unit-by-unit layout of ``make pnr`` still
  closes is not known until it is run.
* Flop FIFOs that hold key material outside the listed classes (the formatter's context
  response FIFO, the inline check FIFO, the GHASH side-port FIFO) and the per-slot tag
  registers are registers, not arrays, and are not protected by this page.
