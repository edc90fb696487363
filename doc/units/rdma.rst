Read DMA: ``jice_rdma``
=======================

The read DMA issues every AXI4 read of the engine: descriptor prefetch for the queue
scheduler, the SG lists, IV, AAD, payload and expected tag of the look-aside jobs. It keeps
up to ``RD_MAX_OUTSTANDING`` bursts in flight, one ARID per burst, puts the R beats into a
reorder buffer, and delivers them, per consumer in AR order, as descriptors (to ``sched``),
dense 128-bit field items (to ``fmt``) and destination segments (to ``wdma``). Ports are those
of :doc:`../interfaces`.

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
                                        |                 jice_rr_arb (registered)
                                        |                          v
                                        |       AR stage: region allocation, order FIFOs
                                        |                          |            AR --> AXI
   R --> R register --> reorder buffer (jice_ram_1r1w, region = ARID) <----------- R
                          |  read port, fixed priority DESC > DST > SGL > FLD
           +--------------+-------------+-------------------+
    jice_rdma_rdeng x4 (one per consumer: head record, beat index, skip, region free)
           |              |             |                   |
    jice_rdma_desc   jice_rdma_dst  jice_rdma_sgl      jice_rdma_fld (realigner)
     drd_* -> sched   dst_* -> wdma  segments -> plan   fld_* -> fmt

=====================  ======================================================================
Module                 Function
=====================  ======================================================================
``jice_rdma``          top: AR arbitration and AR register, region free list, R register,
                       reorder buffer, read-port priority, per-slot error table
``jice_rdma_jobq``     job intake and preparation (source total, destination total, tag
                       address), three job queues (SGL lists, DST list, plan)
``jice_rdma_lstrd``    SG list reader: list bursts of up to 8 entries with credits, or a
                       pass-through segment (non-SG destination); two instances
``jice_rdma_plan``     extent sequencer: IV, AAD, payload, tag extents of a job from its
                       pointers or from its AAD and source segments; SG length check
``jice_rdma_burst``    extent to burst: span splitting, ARLEN, beat offsets, stop cut
``jice_rdma_rdeng``    consumer read engine: head record, reorder-buffer reads, skip, free
``jice_rdma_desc``     descriptor request split (64-bit bus) and descriptor assembly
``jice_rdma_sgl``      AAD and source SG entries to the segment queue of the planner
``jice_rdma_dst``      destination SG entries (or the pass-through segment) to ``dst_o``,
                       with the length check
``jice_rdma_fld``      gather realigner: beats to dense field items, error items
=====================  ======================================================================

Terms: ``BB`` = AXI data bytes (16 or 8); a *span* is ``16 * BB`` bytes (256 or 128), the
largest burst. A *region* is 16 beats of the reorder buffer; region *r* belongs to ARID *r*.

AR issue
--------

Four sources each hold one registered candidate (a burst or a marker, below) until it is
taken: descriptor requests, SGL list reads, DST list reads and field reads. A ``jice_rr_arb``
(four requesters, registered grant) picks among the *eligible* sources; a source is eligible
when its candidate is valid, its consumer's order FIFO has room, and, for a burst, the AR
register has room and a region is free (for field bursts also: fewer than
``RD_MAX_OUTSTANDING - 1`` regions held by field bursts). The take is checked again against
the current eligibility, so a source that cannot proceed never blocks the others.

The AR register is a ``jice_skid`` (two entries): its input ready is a flop, so
``m_axi_arready_i`` ends there and never reaches the eligibility, the grant, the region
search or the order-FIFO pushes in the same cycle; while ARREADY is high the AR leaves one
cycle after the take. On a take the AR register is loaded (ARID = the region, ARADDR beat aligned, ARLEN, ARSIZE =
full width, INCR, AxCACHE/AxPROT of the queue), the region leaves the free list, and the
burst's record (region, ARLEN and the consumer's fields) is pushed into the consumer's order
FIFO. A *marker* takes no region and issues no AR; only its record is pushed: it keeps
something in order with the bursts of the same consumer (a pass-through destination segment,
the end of a list or a job cut short by an error).

The free list is a bit vector; the next free region is found from the vector as updated in
the same cycle (allocation removed, releases added) and registered, so one burst can issue
every cycle. ``m_axi_rready_o`` is 1 out of reset: every burst has its region reserved.

Deadlock freedom: field bursts can hold at most ``RD_MAX_OUTSTANDING - 1`` regions, so one
region is always left for descriptor and list reads. Descriptor, SGL and DST consumers never
wait for their downstream: ``sched`` takes every descriptor (``drd_ready_i`` is constant 1),
and list bursts are issued only with credits for every entry they return (entries in flight
plus entries queued never exceed the queue depth). Their regions therefore always drain, and
the field stream, which waits for ``fmt``, cannot starve them.

Reorder buffer
--------------

``jice_ram_1r1w`` of ``RD_MAX_OUTSTANDING * 16`` words of ``AXI_DATA_W + 2`` bits (data and
RRESP): 256 x 130 at zonal-gateway, 64 x 66 at body-controller. Word address =
``{region, beat}``. The R channel is registered; the registered beat is written at
``{RID, count[RID]}`` and ``count[RID]`` advances (beats of one ID arrive in order, so a
per-region count is enough; bursts of different IDs may interleave). RLAST is checked
against the region's ARLEN by an assertion.

Read port: each consumer's read engine requests a read when its head record's next beat has
arrived (``count[region] > beat``) and its downstream has room; a fixed priority DESC, DST,
SGL, FLD grants the port combinationally. The low-rate consumers go first; their bandwidth is
bounded by the R channel, so the field stream takes every other cycle. Read data is
registered once more after the RAM output (two cycles from read to the consumer). A region is
freed in the cycle its last beat is read, or when a skipped record's beats have all arrived.

Read engine (``jice_rdma_rdeng``): holds the head record; for a burst it reads beats 0..ARLEN,
emitting one element per beat (first/last flags, lane range); for a marker it emits one
element without a read; when the consumer asks it to stop (the job's slot is in error), it
waits until all beats of the burst have arrived, frees the region and emits one *skip*
element. Elements without a read go through the same two-cycle delay as read beats, so a
consumer sees its elements in record order.

Job intake and read plan
------------------------

``jice_rdma_jobq`` takes ``job_i`` (one per cycle). A job with ``status`` not ``ST_OK`` is
taken and dropped. For the others two preparation stages compute, with adds of at most 25
bits: the destination total (``pld_len`` plus ``tag_len`` on encryption), the non-SG tag
address ``src_ptr + pld_len`` (low 24 bits with carry, then the upper bits incremented in
the next stage), and the list flags (an SG flag with a total of zero reads no list). The job
is then pushed to three queues: SGL lists (AAD and source list, when present), DST (the
destination list, or one pass-through segment ``{dst_ptr, total}``) and the planner.

``jice_rdma_lstrd`` (two instances) reads lists: bursts of up to 8 entries (128 bytes),
never across a 128-byte boundary (so never across 4 KB), 16-byte aligned (pointer bits [3:0]
are ignored). A burst issues only with credits for its entries in the consumer's queue (16
entries): queue entries plus the reservations of records not yet consumed, plus the burst's
entries, at most 16. An entry pushed while its record is still open is counted twice (queue
and reservation), so the check is conservative; once a candidate has passed it, it stays
offered until taken. Each list ends with a record flagged *list last*: its last burst, or a
marker when the job was stopped before. Two cycles per burst: count, then address (low 12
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

``jice_rdma_burst`` splits an extent at span boundaries (which also keeps every burst inside
4 KB, as 4096 is a multiple of the span): stage 1 ``len - 1``; stage 2 ``end = addr[span] +
len - 1`` (25 bits) and the upper address plus one; stage 3 issues one burst per cycle,
ARLEN from 4-bit differences of beat indices, the upper address (at most 32 bits) incremented
from a register, a down counter of spans compared with zero. The first beat's first byte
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
when a job of the slot is taken. A job is *stopped* while its flag is set:

* the planner issues no more of its extents and, if the job has field items and its last
  extent has not left, emits a marker ending the job; the burst stage cuts the current extent
  (a cut extent that carried ``job_last`` becomes that marker); the list readers issue no
  more list bursts and end the list with a marker;
* each read engine turns the job's remaining records into skip elements (beats discarded,
  regions freed when the beats are in);
* the realigner emits one error item (``err``, ``err_phase``, ``nbytes`` 0, ``fld_last`` and
  ``job_last`` set) at the first non-OKAY beat or the first skip element of the job, drops
  the carry, and discards the job's other elements; a job whose field stream has already
  ended gets nothing more;
* the DST consumer ends the job's segments with an error segment (status of the table).

A job with no field items (an encryption with an inline IV and empty AAD and payload) never
gets a field item, neither for a destination list error nor for an abort. A destination list
error found after the job's field stream has ended reaches the completion only through the
error segment: the write DMA takes it from there (see :doc:`wdma`).

Timing
------

No add wider than 25 bits; every add result is registered before a compare (list check,
burst split, segment clip). The rotate amount and byte masks of the realigner are computed a
stage ahead of the rotator. Reorder-buffer read data is registered before any logic. The AR
grant is registered (``jice_rr_arb``). The read-port priority, the free-region search (16-bit
priority encode) and the per-region beat-count multiplexer are the deepest control paths.

Throughput
----------

* 4 KiB jobs (zonal-gateway): 16 bursts of 16 beats per payload; the realigner takes one
  beat per cycle; descriptor and AAD beats share the read port by priority.
* 64-byte jobs with 16-byte AAD and an inline IV: two field bursts per job (one AAD, one
  payload when it does not cross a 256-byte boundary) plus a quarter of a descriptor burst
  (the scheduler fetches four descriptors per burst, :doc:`sched`); each takes one AR cycle,
  and up to 15 field bursts are outstanding. Each burst holds a region from its AR until its
  last beat is read, whatever its length: 16 regions at 2.25 bursts per job allow one job
  per 10 cycles only while a region is held at most about 71 cycles (50 of them the memory
  latency). ``top_perf_la_64b`` (``make test CONFIG=zonal-gateway
  TESTS='^top_perf_la_64b$'``) measures R beats on 74 % of the cycles and 11.4 bursts
  outstanding at the memory (2.28 bursts per job were counted in a copy of the design, not
  by a make target); there the job slots are the limit (:doc:`sched`, "Latency and
  throughput").
* 4 KiB jobs: ``top_perf_la_4k`` measures 0.982 output beats per cycle (target 0.92), R
  beats on 99.6 % of the cycles.
* SG jobs: a list burst every two cycles per reader; the planner takes up to three cycles per
  segment. A job's first AAD or source segment is needed before its field extents, so an SG
  job waits for its list latency unless the list reader ran ahead during the previous job.

Assertions
----------

``JICE_ASSERT_HS`` on ``drd_req``, ``job``, ``fld``, ``dst``, ``drd`` and AR; AR rules (ARLEN
at most 15, no 4 KB crossing, ARID a region held, ARSIZE and ARBURST constant); R beats only
for held regions, RLAST exactly on beat ARLEN, never more beats than ARLEN + 1; free-list
consistency (no allocation of a held region, no release of a free one, field regions within
their cap); read only of arrived beats; list credits within the queue depth; error items
only once per job; realigner carry count below 16.

Known limitations
-----------------

* Bursts are split at span boundaries (256 bytes at 128 bits), not only at 4 KB: an extent
  that starts unaligned costs one burst more than the minimum.
* ``AXI_ADDR_W`` is at most 40 with a 128-bit bus and 39 with a 64-bit bus (elaboration
  check): the burst stage increments the address bits above the span, at most 32 bits, in
  one cycle. Wider addresses would need that increment split over two cycles.
* SG entry addresses use their low ``AXI_ADDR_W`` bits; upper bits are not checked.
* List pointers are taken as 16-byte aligned (bits [3:0] ignored).
* A destination SG list error can reach the completion after the job's field stream ended;
  then only the write DMA's status shows it (the formatter has already finished the job).
* Field bursts hold at most ``RD_MAX_OUTSTANDING - 1`` regions. With four outstanding reads
  (body-controller) and a 50-cycle read latency a long field stream is bounded near three
  16-beat bursts per read round trip, about 0.7 beats per cycle.
* A job stopped while the burst stage holds its next candidate still issues that one burst;
  its beats are discarded.
