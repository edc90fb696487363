Read DMA: ``jice_rdma``
=======================

The read DMA issues every AXI4 read of the engine: descriptor prefetch for the queue
scheduler, the SG lists, IV, AAD, payload and expected tag of the look-aside jobs. It keeps
up to ``RD_MAX_OUTSTANDING`` bursts in flight, one ARID per burst, puts the R beats into a
reorder buffer, and delivers them, per consumer in AR order, as descriptors (to ``sched``),
dense 128-bit field items (to ``fmt``) and destination segments (to ``wdma``), and the chain
reads of the formatter's chain unit as dense items tagged by chain ("Next release: reads
tagged by chain"). Ports are those of :doc:`../interfaces`, with the chain port and the
parameter ``CHAINS`` of that section.

.. contents::
   :local:

Structure
---------

.. code-block:: text

   drd_req --> jice_rdma_desc (split) ----------------------------+ AR source 0
   job_i --> jice_rdma_jobq --+--> jice_rdma_lstrd (SGL lists) ---+ AR source 1
                              +--> jice_rdma_lstrd (DST lists) ---+ AR source 2
                              +--> jice_rdma_plan --> jice_rdma_burst + AR source 3
                                        ^ segments                 |
   crd_req --> jice_rdma_creq (request register, split) ----------+ AR source 4
                                        |                 jice_rr_arb (registered)
                                        |                          v
                                        |   AR stage: free ARID, ring room, order FIFOs
                                        |                          |            AR --> AXI
   R --> R register --> jice_rdma_rob: ID table, field RAM and control RAM  <-------- R
                          |  (jice_ram_1r1w), arrived flags; field RAM port: FLD alone;
                          |  control RAM port: fixed priority DESC > DST > SGL > CHN
           +--------------+-------------+-------------------+----------------+
    jice_rdma_rdeng x5 (one per consumer: its ring, head record, beat index, skip)
           |              |             |                   |                |
    jice_rdma_desc   jice_rdma_dst  jice_rdma_sgl      jice_rdma_fld     jice_rdma_cfld
     drd_* -> sched   dst_* -> wdma  segments -> plan   fld_* -> fmt      crd_* -> fmt

=====================  ======================================================================
Module                 Function
=====================  ======================================================================
``jice_rdma``          top: AR arbitration and AR register, ring sizes, per-slot error table
                       and pending read work
``jice_rdma_rob``      ARID free list and per-ID write address, R register, the two RAMs of
                       the reorder buffer, arrived flag per word, read ports, read data
                       registers
``jice_rdma_jobq``     job intake and preparation (source total, destination total, tag
                       address), three job queues (SGL lists, DST list, plan)
``jice_rdma_lstrd``    SG list reader: list bursts of up to 8 entries with credits, or a
                       pass-through segment (non-SG destination); two instances
``jice_rdma_plan``     extent sequencer: IV, AAD, payload, tag extents of a job from its
                       pointers or from its AAD and source segments; SG length check
``jice_rdma_burst``    extent to bursts (one, or split at spans), ARLEN, offsets, stop cut
``jice_rdma_rdeng``    consumer read engine: its reorder-buffer ring (reservation, read
                       pointer, room count), head record, reads, skip
``jice_rdma_desc``     descriptor request split (64-bit bus) and descriptor assembly
``jice_rdma_sgl``      AAD and source SG entries to the segment queue of the planner
``jice_rdma_dst``      destination SG entries (or the pass-through segment) to ``dst_o``,
                       with the length check
``jice_rdma_fld``      gather realigner: beats to dense field items, error items
``jice_rdma_creq``     chain read requests: request register, span split into bursts
``jice_rdma_cfld``     chain realigner: beats to dense chain items, one carry per chain
=====================  ======================================================================

Terms: ``BB`` = AXI data bytes (16 or 8); a *span* is ``16 * BB`` bytes (256 or 128), the
largest burst. A *ring* is the part of the reorder buffer that belongs to one consumer.

Read IDs and reorder storage are separate resources. An ARID is held from the AR's take
until its burst's last R beat has been registered, whatever the consumer's progress; the
words of the reorder buffer are held from the AR's take until the consumer has read (or
discarded) each of them. So a 1-beat read holds one word, and a formatter that lags holds
words of the field ring, never IDs.

AR issue
--------

Five sources each hold one registered candidate (a burst or a marker, below) until it is
taken: descriptor requests, SGL list reads, DST list reads, field reads and chain reads. A
``jice_rr_arb`` (five requesters, registered grant) picks among the *eligible* sources; a source is
eligible when its candidate is valid, its consumer's order FIFO has room, and, for a burst, the AR
register has room, an ARID is free and the consumer's ring has room for ARLEN + 1 beats (a
registered count compared with the registered candidate's ARLEN, no add before the compare). The
take is checked again against the current eligibility, so a source that cannot proceed never blocks
the others.

The AR register is a ``jice_skid`` (two entries): its input ready is a flop, so
``m_axi_arready_i`` ends there and never reaches the eligibility, the grant, the ID search
or the order-FIFO pushes in the same cycle; while ARREADY is high the AR leaves one cycle
after the take. On a take the AR register is loaded (ARID = the free ID, ARADDR beat
aligned, ARLEN, ARSIZE = full width, INCR, AxCACHE/AxPROT of the queue); the ID leaves the
free list and records the address of the first word reserved for the burst (the ring's
write pointer) and the ring's mask; the ring's write pointer advances by ARLEN + 1 and its
room count falls by as much; the burst's record (ARLEN and the consumer's fields) is pushed
into the consumer's order FIFO. A *marker* takes no ID and no word and issues no AR; only its
record is pushed: it keeps something in order with the bursts of the same consumer (a
pass-through destination segment, the end of a list or a job cut short by an error).

The ID free list is a bit vector; the next free ID is found from the vector as updated in
the same cycle (allocation removed, the release of the registered last beat added) and
registered, so one burst can issue every cycle and an ID is taken again two cycles after its
last beat's RVALID. ``m_axi_rready_o`` is 1 out of reset: every beat of every issued burst
has its word reserved.

Deadlock freedom. Each consumer has its own ring and its own order FIFO, and reserves in its
ring only at the take of one of its own bursts, so no consumer's storage is ever held by
another consumer's data. The descriptor, SGL and DST consumers never wait for their
downstream: ``sched`` takes every descriptor (``drd_ready_i`` is constant 1; the descriptor
FIFO space check counts what is in flight), and list bursts are issued only with credits
for every entry they return (entries in flight plus entries queued never exceed the queue
depth). Their rings therefore always drain. The IDs are shared, but an ID is released by the
R channel alone, at its burst's last beat, which the memory sends whether or not any consumer
reads; RREADY never falls. So a descriptor or list burst that waits for an ID waits only for
the memory to finish bursts already issued, and for at most four takes of the round robin
after an ID is free; a field stream held back by ``fmt`` fills only the field ring and its
order FIFO and cannot starve descriptor or list reads.

Reorder buffer
--------------

Two ``jice_ram_1r1w`` of ``AXI_DATA_W + 2`` bits per word (data and RRESP): the *field
RAM* is the field ring; the *control RAM* holds the descriptor, list and chain rings, each a
power of two at a base aligned to its size, so a word address is the base ORed with the ring
offset:

=========  ========================================  ================  ================
Ring       Size (beats)                              zonal-gateway     body-controller
=========  ========================================  ================  ================
FLD        ``max(64, 16 * RD_MAX_OUTSTANDING)``      field RAM 256     field RAM 64
DESC       ``max(64, 8 * RD_MAX_OUTSTANDING) / 2``   control RAM 64    control RAM 32
                                                     at 0              at 0
SGL, DST   16                                        16 at 64, 80      16 at 32, 48
CHN        32                                        32 at 96          32 at 64
RAMs                                                 256 x 130,        64 x 66,
                                                     128 x 130         96 x 66
=========  ========================================  ================  ================

ASAP7 mapping by the wrapper's least-area rule (:doc:`common`): the field RAM 2 x 3
``fakeregfile_128x64`` at zonal-gateway and 2 x 2 ``fakeregfile_32x46`` at body-controller;
the control RAM 1 x 3 ``fakeregfile_128x64`` at zonal-gateway (as for 96 words) and 1 x 2
``fakeregfile_128x64`` at body-controller (56,180 area units, against 61,284 for 3 x 2
``fakeregfile_32x46``).

The field ring holds a full burst of 16 beats for every read ID, so the reads of the next
job (above all a long IV, whose hash must run while the current job streams) are issued
while a long job streams through the formatter, and it covers the 50-cycle read latency at
one beat per cycle with room for the formatter to lag by a few jobs; the descriptor ring holds four
descriptor bursts of 16 beats at zonal-gateway (two at body-controller); a list ring holds the
largest list burst (16 beats on a 64-bit bus), which on a 128-bit bus is the 16 entries that the
list credits allow in flight; the chain ring holds two bursts of 16 beats ("Next release: reads
tagged by chain"). Every ring holds at least one burst of 16 beats. With its own RAM the field
stream has a read port of its own: descriptor beats (four per job for small jobs), which arrive in
bursts of 16, never hold the field stream back.

R channel: registered (``jice_rdma_rob``); the registered beat is written into its ID's RAM
at its ID's write address, which then advances inside the ID's ring (offset incremented
under the ring mask), and the word's *arrived* flag is set. Beats of one ID arrive in order,
so one address per ID is enough; bursts of different IDs may interleave. RLAST is checked
against the ID's ARLEN by an assertion, and releases the ID.

Read ports: each consumer's read engine requests a read when the word at its ring's read
pointer has arrived and its downstream has room. The field engine has the field RAM's port
to itself; on the control RAM's port a fixed priority DESC, DST, SGL, CHN grants
combinationally.
Read data is registered once more after each RAM's output (two cycles from read to the
consumer). A word is freed (its arrived
flag cleared, its ring's room count raised by one the next cycle) in the cycle it is read or
discarded. No loop searches the RAM: the next word of each consumer is at its read pointer,
since its ring is filled and drained in the consumer's AR order.

Read engine (``jice_rdma_rdeng``): holds the ring (write pointer, read pointer, room count)
and the head record; for a burst it reads beats 0..ARLEN at the read pointer, emitting one
element per beat (first/last flags, lane range); for a marker it emits one element without a
read; when the consumer asks it to stop (the job's slot is in error), it discards each
remaining beat of the burst as it arrives (the stop is kept for the rest of the burst) and
emits one *skip* element with the last. Elements without a read go through the same
two-cycle delay as read beats, so a consumer sees its elements in record order.

Job intake and read plan
------------------------

``jice_rdma_jobq`` takes ``job_i`` (one per cycle). A job with ``status`` not ``ST_OK`` is
taken and dropped. For the others two preparation stages compute, with adds of at most 25
bits: the destination total (``pld_len`` plus ``tag_len`` on encryption), the non-SG tag
address ``src_ptr + pld_len`` (low 24 bits with carry, then the upper bits incremented in
the next stage), and the list flags (an SG flag with a total of zero reads no list). The job
leaves the first stage (is *accepted*) only once its slot has no read work of an earlier
job left ("A stop belongs to its job" below). The job is then pushed to three queues: SGL lists (AAD
and source list, when present), DST (the destination list, or one pass-through segment ``{dst_ptr,
total}``) and the planner.

``jice_rdma_lstrd`` (two instances) reads lists: bursts of up to 8 entries (128 bytes),
never across a 128-byte boundary (so never across 4 KB), 16-byte aligned (pointer bits [3:0]
are ignored). A burst issues only with credits for its entries in the consumer's queue (16
entries): queue entries plus the reservations of records not yet consumed, plus the burst's
entries, at most 16. An entry pushed while its record is still open is counted twice (queue
and reservation), so the check is conservative; once a candidate has passed it, it stays
offered until taken, unless its job is stopped: then it is withdrawn and the list ends
with a marker. Each list ends with a record flagged *list last*: its last burst, or a
marker when the job was stopped before; the record ending the job's last list is also
flagged *job end*. Two cycles per burst: count, then address (low 12
bits added, the page number incremented on a carry, from a register).

``jice_rdma_plan`` turns each job into extents ``{addr, len >= 1, field, field last, job
last}``: IV (pointer case), AAD, payload, tag (decryption). A field without SG is one extent.
With an SG list the field's extents come from its segments (queue from ``jice_rdma_sgl``): a
zero-length segment is skipped, a segment is clipped at the field's remaining length and its
rest starts the next field (payload to tag), one step per cycle (subtract, then use, then
split). The field total is checked on the way: bytes left over after the last field of the
list, or a field not filled at the list end, is ``ST_SG_MISMATCH`` (phase ``PH_SG``). The last
extent of a job whose last field came from a list is held until that list's end has been
seen, so that a mismatch is always reported before the job's last field item.

``jice_rdma_burst`` makes an extent of at most 16 beats that stays inside its 4 KB page one
burst, wherever it starts, and splits every other extent at span boundaries (which keeps
every burst inside 4 KB, as 4096 is a multiple of the span): stage 1 ``len - 1``; stage 2
``end = addr[span] + len - 1`` (25 bits) and the upper address plus one; stage 3 issues one
burst per cycle, ARLEN from 4-bit differences of beat indices, the upper address (at most 32
bits) incremented from a register, a down counter of spans compared with zero. One burst:
the end crosses one span boundary (``end[24:span] == 1``), its beat index is below the start's
(so at most 16 beats) and the start is not in the last span of a 4 KB page; the compare is
made on stage 2's registers and registered with stage 3's load, and ARLEN is the 4-bit
difference of the beat indices, which wraps past the boundary. A 64-byte payload at a
16-byte aligned address thus takes one burst, not two when it crosses a span boundary (at
offsets 208 to 240 of a 256-byte span), and holds one read ID. The first beat's first byte
offset and the last beat's last byte offset go into the record. With this split the read plan
of job *n+1* proceeds as soon as job *n*'s extents have left the planner; the readers of the
SG lists run ahead of the planner by their queue depth.

Gather realigner
----------------

``jice_rdma_fld`` receives the field beats in AR order (through a 4-entry element FIFO; the
read engine issues a read only with room for it, counting reads in flight). Each beat has a
lane range ``lo..hi`` (``lo`` nonzero only on the first beat of an extent, ``hi`` below
``BB-1`` only on its last beat). The realigner packs the bytes into 16-byte blocks in string
order with a 16-byte carry register holding ``k`` bytes (0..15):

* stage 1 (control, 5-bit arithmetic only): ``n = hi - lo + 1``, ``t = k + n``, rotate amount
  ``s = (k - lo) mod 16``, byte masks from ``k`` and ``t``, output decision (``t >= 16``, or
  the field's last beat), next ``k`` (``t mod 16``, 0 after a field end);
* stage 2 (data): the beat (zero-extended to 16 bytes on a 64-bit bus) rotated by ``s``, a
  4-level byte multiplexer, then one 2:1 byte select per lane between carry and rotated
  beat; the output block and the new carry (the rotated beat when a block was output, else
  the merged bytes). No adder follows the rotator.

A field's last beat with ``t > 16`` gives two items (a full block, then the rest); the input
waits one cycle. Every other beat gives at most one item, so a 128-bit bus delivers one block
per cycle. Ring position *p* is item byte *p*, at bits ``[127-8p -: 8]``; AXI lane *j* is beat
bits ``[8j+7:8j]``. Items: ``nbytes`` 16 except the field's last, zero-padded; ``fld_last``,
``job_last``; item to ``fld_o`` through a two-entry FIFO.

Descriptors and destination segments
------------------------------------

``jice_rdma_desc`` issues one burst per request on a 128-bit bus (``cnt * 4`` beats) and two
bursts of up to two descriptors on a 64-bit bus (the second at address + 128, inside the same
4 KB page by the request rule). Beats are concatenated, beat 0 in the low bits (the record is
little-endian); ``drd_err_o`` is the first non-OKAY response among the descriptor's beats
(SLVERR gives ``ST_RD_SLVERR``, DECERR ``ST_RD_DECERR``; EXOKAY counts as OKAY).

``jice_rdma_dst`` assembles entries (one beat, or two on a 64-bit bus), checks the list
against the destination total (remaining minus length, 25 bits, registered; compared the
next cycle) and pushes ``dst_seg_t``: the segments in order, ``last`` on the final one; on a
read error, a mismatch, or a stop of the job, one segment with ``err`` set and ``last`` ends
the job's segments (segments already delivered stay delivered). A pass-through marker gives
one segment ``{dst_ptr, total, last}``.

Errors, abort and stop
----------------------

A per-slot error table (``JOB_SLOTS`` entries: flag, status, phase) records the first error
of each job: a non-OKAY beat of a field (phase of the field), of an SG list (``PH_SG``), an
SG mismatch (``PH_SG``), or ``abort_slot_i`` (``ST_ABORTED``, ``PH_NONE``). The entry is cleared
when a job of the slot is accepted (below), with the flag loaded from ``abort_slot_i``. A
job is *stopped* while its flag is set:

* the planner issues no more of its extents and, if the job has field items and its last
  extent has not left, emits a marker ending the job; the burst stage cuts the current extent
  (a cut extent that carried ``job_last`` becomes that marker) and withdraws an offered burst
  of the job (it becomes that marker when it carries ``job_last``); the list readers issue no
  more list bursts (an offered one is withdrawn) and end the list with a marker;
* each read engine turns the job's remaining records into skip elements (beats discarded,
  regions freed when the beats are in);
* the realigner emits one error item (``err``, ``err_phase``, ``nbytes`` 0, ``fld_last`` and
  ``job_last`` set) at the first non-OKAY beat or the first skip element of the job, drops
  the carry, and discards the job's other elements; a job whose field stream has already
  ended gets nothing more;
* the DST consumer ends the job's segments with an error segment (status of the table).

The AR stage takes no burst of a stopped job: the field, SGL and DST sources withdraw an
offered burst in the cycle its job's flag is seen (the flag is looked up by the candidate's
slot, from registers). A burst taken before the stop is already in the AR register, and AXI
keeps ARVALID until ARREADY, so that AR still leaves; its beats are discarded.

A job with no field items (an encryption with an inline IV and empty AAD and payload) never
gets a field item, neither for a destination list error nor for an abort. A destination list
error found after the job's field stream has ended reaches the completion only through the
error segment: the write DMA takes it from there (see :doc:`wdma`).

A stop belongs to its job
~~~~~~~~~~~~~~~~~~~~~~~~~

Rule: no read of a job is taken once the job is stopped, so no field read after its field
stream has ended (its ``job_last`` item, or its error item, which follows the stop) and no
read at all after its completion; and nothing of a job reaches the next job of its slot:
no AR, no beat, no segment, no field item, no error report. (A normal job's destination list
may still be read after its field stream has ended, never after its completion: the write
DMA needs the list's last segment first.)

The hazard: ``sched`` gives a slot to a next job once the job in it has completed, and an
aborted job, or one ended by a read error, completes at once (the formatter ends it with its
NULL) while its stopped work may still be in the read DMA: an extent or offered burst
waiting for ring room or an ID, a list reader in the middle of a list, records whose beats
are still to arrive and be discarded. Had the stop been cleared when the next job took the
slot, that work would have been read as live: reads of freed buffers after the
completion, and a read error on them recorded as the next job's.

Implementation: the stop stays with the slot's error-table entry until the job's read work
has gone, and the next job waits for that.

* Pending flags: three per slot (SGL, DST, field path), set when a job is accepted for the
  paths it uses (SGL when it has an AAD or source list, DST always, field when it has
  field items), each cleared by its path's end of the job: the SGL consumer's last element
  of the job's last list (the list reader flags that record ``job_end``), the DST consumer's
  last element of the list or pass-through marker (stage 3, where it reports), and the
  realigner's pop of the element with ``job_last``. On each path the end is the job's last
  element, which comes after the job's last AR take on that path (records are kept in AR
  order), after every beat of its reads has arrived (a skipped burst ends when its last beat
  has been discarded) and with or after its last error report. The planner's draining of
  a stopped job's segments needs no flag: the planner takes them in job order.
* Acceptance: the job in the first intake stage moves on only when its slot's flags are
  all clear (an OR of the three, selected by the registered slot); that move clears the
  error-table entry and sets the flags. A job that fails at dispatch (dropped at intake)
  touches neither.
* Cost: a normal job's work ends before its completion (the formatter takes its
  ``job_last`` item, the write DMA its last segment), so only the slot of a stopped job can
  be found busy, and the wait is bounded by the stopped job's outstanding beats; while it
  lasts the intake takes no job, which delays the read-ahead of the jobs behind it, and the
  other units go on with the jobs they hold.
* No deadlock: the stopped job's work drains without the waiting job: its beats are
  discarded as they arrive (RREADY stays high), and what it still delivers goes to the
  planner, the write DMA and the formatter, which take it in job order, ahead of the
  waiting job.

Timing
------

No add wider than 25 bits; every add result is registered before a compare (list check,
burst split, segment clip). The rotate amount and byte masks of the realigner are computed a
stage ahead of the rotator. Reorder-buffer read data is registered before any logic. The AR
grant is registered (``jice_rr_arb``). The ring room check compares a registered count with
the registered candidate's 4-bit ARLEN; the count's update (ARLEN + 1 out, one word back) is
an 8-bit add into the register. The deepest control paths are the control RAM's read-port
priority after the arrived-flag select of each engine (at most a 128-to-1 multiplexer, from
the registered read pointer), the free-ID search (16-bit priority encode) and the per-ID
write-address multiplexer and increment in front of the RAM's write port. The stop of an
offered burst is a ``JOB_SLOTS``-to-1 select of the error flags by the candidate's
registered slot, in parallel with the ring-room compare of the eligibility; the intake's
busy check is the same select of the pending flags.

Throughput
----------

* 4 KiB jobs (zonal-gateway): 16 bursts of 16 beats per payload; the realigner takes one
  beat per cycle; descriptor and AAD beats share the read port by priority.
* 64-byte jobs with 16-byte AAD and an inline IV: two field bursts per job (one AAD, one
  payload, at any 16-byte alignment unless the payload crosses 4 KB) plus a quarter of a
  descriptor burst (the scheduler fetches four descriptors per burst and paces its requests,
  :doc:`sched`); each takes one AR cycle. A burst holds its ARID from its take to two cycles
  after its last R beat, about 56 cycles on average with the 50-cycle memory when it does
  not wait in the R channel, and 9 R beats per job keep the R channel 90 % busy at one job
  per 10 cycles. ``make test CONFIG=zonal-gateway TESTS='^top_perf_la_64b'`` (equal weights
  of 4 and of 1, buffers 64-, 16- and 256-byte aligned) measured 9.40 to 9.95 cycles per
  completion on commit ``e492183`` (worst round of four per case) with R beats on 89 to 95 %
  of the cycles and 15.0 bursts outstanding at the memory on average (peak 16): the IDs and the R channel
  are the limit (:doc:`../architecture`, "Performance", has the timeline).
* 4 KiB jobs: ``top_perf_la_4k`` (``make test CONFIG=zonal-gateway
  TESTS='^top_perf_la_4k$'``) measured 0.979 output beats per cycle on commit ``cde9766``
  (target 0.92) with the 256-beat field ring; with a 128-beat ring it measured 0.985, R beats on
  99.3 % of the cycles, 4.4 bursts outstanding on average (the R channel is the limit).
* SG jobs: a list burst every two cycles per reader; the planner takes up to three cycles per
  segment. A job's first AAD or source segment is needed before its field extents, so an SG
  job waits for its list latency unless the list reader ran ahead during the previous job.

Assertions
----------

``JICE_ASSERT_HS`` on ``drd_req``, ``job``, ``fld``, ``dst``, ``drd`` and AR; AR rules (ARLEN
at most 15, no 4 KB crossing, ARSIZE and ARBURST constant); a burst taken only with a free ID
and ring room; R beats only for held IDs, RLAST exactly on beat ARLEN, never more beats than
ARLEN + 1; ID free-list consistency (no allocation of a held ID, no release of a free one);
a beat written only into a word without one, a word drained only once it has arrived and by
one consumer; no burst of a stopped job offered (field, SGL and DST sources) or taken (AR
stage, per source), an offered candidate kept until taken unless withdrawn, a withdrawn
``job_last`` burst offered again as a marker; a job accepted only with its slot's pending
flags clear, an end only of a pending path, and every AR take, list or field element and
error report of a slot whose path is pending (nothing of a job is seen after its end); per ring, the
room count within the ring size, a reservation only with room, a drain only of a reserved word, and
reserved words equal to the distance of the write and read pointers; read only of arrived beats, no
read while a burst is being discarded; list credits within the queue depth; error items only once
per job; realigner carry count below 16.

Known limitations
-----------------

* An extent of more than 16 beats is split at span boundaries (256 bytes at 128 bits), not
  only at 4 KB: when it starts unaligned it can cost one burst more than the minimum.
* ``AXI_ADDR_W`` is at most 40 with a 128-bit bus and 39 with a 64-bit bus (elaboration
  check): the burst stage increments the address bits above the span, at most 32 bits, in
  one cycle. Wider addresses would need that increment split over two cycles.
* SG entry addresses use their low ``AXI_ADDR_W`` bits; upper bits are not checked.
* List pointers are taken as 16-byte aligned (bits [3:0] ignored).
* A destination SG list error can reach the completion after the job's field stream ended;
  then only the write DMA's status shows it (the formatter has already finished the job).
* With four outstanding reads (body-controller) and a 50-cycle read latency a long field
  stream is bounded near four 16-beat bursts per read round trip, about 0.9 beats per cycle,
  less the descriptor and list bursts that share the IDs.
* The order FIFO of each consumer holds ``2 * RD_MAX_OUTSTANDING + 4`` records; a consumer
  with that many records not yet drained (bursts of one beat, or markers) waits for the
  FIFO, not for its ring.
* A burst already in the AR register when its job is stopped still leaves (AXI keeps
  ARVALID until ARREADY); its beats are discarded. With ARREADY held low for long that AR
  can reach the bus after the job's field stream has ended.
* After an abort or a read error the intake holds the next job of the stopped job's slot,
  and every job behind it, until the stopped job's outstanding beats have arrived and
  been discarded (about one read latency after the stop).
* Chain path: a request cannot be withdrawn; after a read error the rest of the request's
  beats are still read from the reorder buffer (and dropped by the chain realigner), using
  read-port cycles of the control RAM at the lowest priority. A request of 256 bytes with an
  unaligned start costs one burst more than the minimum (span split, as for fields).

Next release: reads tagged by chain
-----------------------------------

Built (``jice_rdma_creq``, the CHN read engine, ``jice_rdma_cfld``, and the chain-algorithm
jobs of ``jice_rdma_jobq``), multi-request fields (``cont``, ``fend``, the carry per chain)
and SG entry requests included, and connected at ``jice_top`` to the formatter's chain
unit. Key import reads every blob through it (one request per blob, ``cont`` = 0 and
``fend`` = 1; ``top_import_err`` ends blob reads with SLVERR and DECERR on each beat); the
CMAC chains read messages of several requests per field, source SG entries and expected
MACs through it (the top-level CMAC tests). A fifth consumer, the chain path
(CHN), serves the chain unit of the formatter (:doc:`chain`): the wrapped blob of a key
import and the messages of AES-CMAC, with their source SG lists and expected MACs
(:doc:`cmac`, "Message reads"). Reads are requested per chain, one extent at a time, only
when the chain has room for all of it, and delivered tagged by chain, so a long chained
read never holds the in-order field stream of the other jobs, nor the descriptor prefetch,
and chains never hold each other. AES-XTS uses no chain reads: an XTS job is planned like a
GCM job with its payload only (inline tweak, no AAD, no tag), its source and destination SG
lists read by the list readers as for GCM.

Jobs of a chain algorithm. A job of ``ALG_CMAC``, ``ALG_KW_IMPORT`` or ``ALG_KWP_IMPORT``
has no field items and no SG list reads from ``jice_rdma_jobq``: the planner gets no
extent for it, and the DST queue one pass-through segment of length 0 (``{dst_ptr, 0,
last}``): a CMAC job's MAC is written by the write DMA's detached MAC write, not through
the segment stream (:doc:`wdma`, "Next release: detached chain jobs and the MAC write").
The write DMA sees the job as it sees an empty one. Its pending flags are those of the DST
path only. Only a decryption of ``ALG_GCM`` reads an expected tag (the planner's
``rd_tag``): an XTS decryption reads its payload alone, and its source total (for an SG
list) is ``pld_len``.

Parameter ``CHAINS`` (1 .. ``MAX_CHAINS``, ``jice_top`` passes its own: 16 at
zonal-gateway, 4 at body-controller): the chains of the carry storage. Ports:

.. code-block:: systemverilog

   input  logic                    crd_req_valid_i,
   output logic                    crd_req_ready_o, // a flop (request register)
   input  jice_pkg::crd_req_t      crd_req_i,     // chain, slot, addr, len 1..256, fld,
                                                  // cont, fend, sgl, axprot, axcache
   output logic                    crd_valid_o,   // no ready: the chain has room
   output jice_pkg::crd_item_t     crd_o          // chain, fld, sgl, data, nbytes, last,
                                                  // err

``crd_valid_o`` and ``crd_o`` are registers. ``crd_req_i.slot`` is not used (the per-slot
error table does not see chain reads).

* Request register and split (``jice_rdma_creq``): a ``jice_skid`` takes one request per
  cycle (its ready is a flop, so the AR stage does not reach the port); an SG entry request
  (``sgl``) is read 16-byte aligned (address bits [3:0] cleared, as for every list pointer).
  Then the three stages of ``jice_rdma_burst`` without stop or markers: stage 1 ``len - 1``
  (9 bits); stage 2 ``end = addr[span] + len - 1`` (9 bits) and the upper address plus one
  (at most 32 bits); stage 3 one burst per cycle, split at span boundaries (256 bytes at
  128 bits, 128 at 64 bits), so a request of up to 256 bytes is one or two bursts (three on
  a 64-bit bus) and no burst crosses 4 KB. The CHN record of a burst: chain, ``fld``,
  ``sgl``, ``cont``, ``fend``, first and last burst of the request, first and last byte
  lanes.
* AR source 4 of the ``jice_rr_arb`` (five requesters, registered grant), eligible under the
  same rules as the others (order FIFO room, AR register room, a free ARID, ring room for
  ARLEN + 1 beats). A chain burst takes its ARID and its ring words at the take like any
  other burst; the ID is free again at its last R beat.
* Ring: the CHN ring in the control RAM, 32 beats, at 96 at zonal-gateway and at 64 at
  body-controller (aligned to its size). The control RAM is 128 x 130 at zonal-gateway (one
  row of three ``fakeregfile_128x64``, as before) and 96 x 66 at body-controller (two
  ``fakeregfile_128x64`` by the wrapper's least-area rule, in place of four
  ``fakeregfile_32x46``). The ring holds two bursts of 16 beats; a blob (at most 72 bytes)
  takes one or two bursts of at most 6 beats (128-bit bus). Order FIFO: ``2 *
  RD_MAX_OUTSTANDING + 4`` records, as for every consumer.
* Read port: the CHN engine is the lowest priority on the control RAM's port (DESC, DST,
  SGL, CHN). Its consumer never waits: the chain unit takes every item (``crd_valid_o``
  has no ready, the request was made with room for it), and the chain realigner takes one
  beat per cycle (one cycle more for a beat that gives two items), so its ring always
  drains and the deadlock argument of "AR issue" holds with five consumers. The engine has
  no stop: every beat of a chain burst is read.
* Realigner (``jice_rdma_cfld``, the structure of ``jice_rdma_fld`` with storage per
  chain): a 4-entry element FIFO (the byte count ``n`` of each beat computed on the way in,
  the read engine gated by its room), stage 1 (control: the chain's carry count ``k``
  selected by the head element's chain, ``t = k + n``, rotate amount, masks, next ``k``;
  5-bit arithmetic), stage 2 (data: the beat rotated by a 16-way byte multiplexer while the
  chain's 128-bit carry is selected by the registered chain index of the stage, then a 2:1
  byte merge), and an item register. Carry storage: ``CHAINS`` x (128 + 4) bits of flops
  (2,112 bits at zonal-gateway, 528 at body-controller), plus one 132-bit carry for SG
  entries. A request's beats are contiguous in the CHN stream (its bursts are taken in
  order by one source into one order FIFO), so requests of different chains may follow
  each other in any order while each is packed whole. A request with ``cont`` = 0 starts
  its field with an empty carry; with ``cont`` = 1 it continues the chain's carry;
  ``fend`` = 1 flushes the carry into a short last item after the request's bytes; an
  ``sgl`` request (an SG entry, 16 bytes, 16-byte aligned) is packed with the SG entry carry
  (empty at its start) and leaves the chain's carry as it was: one item of 16 bytes. An item
  carries the request's chain, ``fld`` and ``sgl``.
* ``last``: exactly one item of each request has ``last`` set. With ``fend`` = 1 (or
  ``sgl``) it is the field's last item (1 .. 16 bytes; a last beat with ``t`` > 16 gives a
  full item, then the short last one). With ``fend`` = 0 it is the request's last data item
  when that item took the request's last byte and the carry is empty after it (``t`` = 16
  on the last beat); otherwise an empty item (``nbytes`` 0) follows the request's last data
  item, or comes alone when the request completed no 16-byte word. So with ``fend`` = 0 a
  last beat with ``t`` > 16 gives a full item and then the empty last item. An import blob
  is one request with ``cont`` = 0, ``fend`` = 1.
* Errors: the first non-OKAY beat of a request gives one error item (``err`` =
  ``ST_RD_SLVERR`` or ``ST_RD_DECERR``, ``nbytes`` 0, ``last`` 1) in place of the request's
  remaining items; the request's remaining beats are read and dropped by the realigner (they
  still drain the ring as they arrive), no item of that request follows, and the chain's
  carry count (and that of the SG entry carry) is cleared. Items already delivered for the
  request stay delivered. Other requests, of the same chain or others, are not affected;
  the chain unit ends the chain and requests nothing more for it. The per-slot error table
  is not used for chain requests.
* Abort: chain requests do not look at ``abort_slot_i``; the chain unit stops requesting
  for an aborted chain and waits, in its ``ENDW`` state, for the last item of every request
  it made, so every read of a chain job ends before its completion and nothing of it reaches
  the next job of its slot or chain (the rule of "A stop belongs to its job" for this path).
* Order: items of one request in address order; requests in AR order (the order they were
  taken), so the requests of one chain are answered in request order, and the items of
  different chains interleave at request boundaries.
* Latency: request register 1 cycle, split stages 3, AR grant 1, AR register 1 (the AR
  leaves about 6 cycles after ``crd_req_valid_i``); from an R beat, the R register, the RAM
  write and arrived flag, the read, the read data register, the element FIFO, the two
  realigner stages and the item register (about 7 cycles to ``crd_valid_o``).

CHN ring load with CMAC (zonal-gateway): a beat holds its ring word from the AR's take to
its read, about 56 cycles; at one 64-byte CMAC job per 16 cycles (4 or 5 beats each) about
16 of the 32 words are held on average, at one 16-byte job per 7 cycles about 10, and eight
4 KiB messages (one 2- or 3-beat request per chain per 122 cycles) about 10. A request that
finds too little room waits for it (eligibility), holding no other consumer.

Timing: no add wider than 9 bits on the chain path but the upper address increment (at most
32 bits, from a register, as in ``jice_rdma_burst``); the 9-bit end offset is registered
before the split compares it; the realigner's stage 1 is 5-bit arithmetic after a
``CHAINS``-to-1 select of a 4-bit count; stage 2 has a ``CHAINS``-to-1 select of 128 bits in
parallel with the 16-way rotator, then one 2:1 byte merge before the item register and the
carry write.

Added assertions: ``crd_req`` handshake; ``crd_req_i.len`` in 1 .. 256 and the chain below
``CHAINS``; no CHN burst across its span (so across 4 KB), and (simulation model of the
split) the bursts of a request cover exactly its bytes in address order, never beyond the
request; no CHN marker; exactly one item with ``last`` per request, an item only while a
request is outstanding, and items in request order (a simulation queue of the chains of the
requests taken: every item is of the chain at its head, which ``last`` pops); within a field
every item but the field's last has 16 bytes, and an empty item is a request's last; an
error item has ``last`` and ``nbytes`` 0; an SG entry request gives one item of 16 bytes;
no ``cont`` request of a chain whose previous request ended its field, and an ``sgl``
request only with ``len`` = 16; a ``cont`` request's first beat starts from the chain's
carry count, and an error item leaves the chain's and the SG entry carry counts zero;
every CHN element a data beat of a chain below ``CHAINS``;
CHN ring room and reservation rules as for the other rings (the read engine's assertions,
and the read DMA checker of the testbench with the CHN ring). Cover points of
``jice_rdma_cfld``: a ``cont`` request meeting bytes in its chain's carry
(``c_cont_carry``), a field end giving two items (``c_fend_two``), an empty last item
(``c_empty_last``), an error item (``c_err_item``).
