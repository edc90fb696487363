Write DMA: ``jice_wdma``
========================

The write DMA scatters each look-aside job's output byte stream (data blocks from the
look-aside output sequencer, then the tag on an encryption with ``ST_OK``) to the job's
destination segments at any byte address, with AXI4 write bursts and WSTRB; it counts each
job's B responses, reports the job done to ``sched`` (in-order jobs in dispatch order,
detached chain jobs when their result has come), and writes the completion records that
``sched`` requests. Ports are those of :doc:`../interfaces`.

The section "Next release: detached chain jobs and the MAC write" is built: ``det_seen``,
the detached intake of the chain unit's and the tag unit's results, the detached record,
the MAC writer ``jice_wdma_macw``, the detached-done FIFO and the round-robin done report.
The key import tests exercise the chain unit's results, the top-level CMAC tests the MAC
writer and the ``mres_*`` intake. The other sections describe the built unit.

.. contents::
   :local:

Structure
---------

.. code-block:: text

   job_i --> intake --+--> split job queue --> jice_wdma_split <-- dst_i (segments)
                      |                              | burst entries (burst FIFO)
                      +--> pack job queue            v
   out_i --> jice_wdma_pack (tag merge) --> block FIFO --> jice_wdma_wgen (window, beats)
                                                       |  AW entries      | W beats
                                                       v                  v
   jice_wdma_issue (AW and W FIFO heads in; each taken completion's queue to jice_wdma_resp):
   cpl_i --> cpl FIFO ------------------> jice_rr_arb (data AW / cpl AW), AW register --> AW
                                           W order FIFO --> W multiplexer, W register --> W
   jice_wdma_resp (write IDs to jice_wdma_wgen; AW entries, ID records, cpl taken in):
   B --> B register --> ID table (slot, bytes, phase) --> per-slot table
   fin (in-order jobs) --> done-order FIFO ----+
   fin (detached) --> det_seen                 +--> jice_rr_arb --> done (to sched)
   mres_i, cres_i --> jice_wdma_macw (intake, detached record, MAC bursts: AW source 3)
                        --> detached-done FIFO --+
                    +-> completion ID: cpl_rsp (request order)

===================  ========================================================================
Module               Function
===================  ========================================================================
``jice_wdma``        top: job intake, the block, burst, AW and W FIFOs; connects the
                     modules below
``jice_wdma_pack``   output items to a dense block stream; the tag joined to the last
                     partial data block
``jice_wdma_split``  destination segments to bursts (span split, first and last lanes);
                     one job-end entry per job
``jice_wdma_wgen``   beat engine: two-block window, byte rotation to the lanes, WSTRB,
                     padding and dropping at a job's end, write ID per burst
``jice_wdma_issue``  issue side: AW arbitration between data bursts and completion writes,
                     W order and W multiplexer, completion record beats, AW and W
                     registers
``jice_wdma_resp``   response side: write IDs (free list, burst records), B register,
                     per-slot table, done-order FIFO, ``det_seen``, detached-done FIFO
                     and the round-robin done report, completion response queue
``jice_wdma_macw``   detached intake (tag unit's CMAC results first, chain unit's next),
                     detached record per slot, MAC writer (single-beat bursts of a CMAC
                     generate's MAC at DSTPTR)
===================  ========================================================================

``BB`` = AXI data bytes (16 or 8); a span is ``16 * BB`` bytes.

Byte stream and packer
----------------------

Data items are dense (16 bytes each except the job's last data item: the read DMA delivers
dense field items and the formatter makes one TEXT token per item); this is asserted. The
packer passes full blocks and holds a partial block until the job's end record arrives.
The tag is written when the job is an encryption and the end record's status is ``ST_OK``.
With a held block of ``m`` bytes and a tag of ``t`` bytes the tag is rotated by ``m`` (one
16-way byte rotate of a registered amount) and merged: one block of ``m + t`` bytes, or,
when ``m + t > 16``, a full block and then a block of ``m + t - 16`` bytes (the input waits one
cycle). Each block carries its byte count, a job-end flag on the job's last block (a job
without bytes gets one empty end block), the offset where tag bytes start, and on the end
block the end record's status and phase.

Segments to bursts
------------------

``jice_wdma_split`` takes the jobs in dispatch order. A job whose dispatch status is not
``ST_OK`` has no segments: it gets one job-end entry. Otherwise the job's segments are taken
up to the one with ``last`` or ``err``; a zero-length segment gives no burst; an error
segment ends the job's list with a job-end entry carrying the error. A segment is split at
span boundaries (never more than 16 beats, never across 4 KB): stage 1 ``len - 1``; stage 2
``end = addr[span bits] + len - 1`` and the upper address plus one; stage 3 one burst per
cycle with AWLEN from beat indices, first lane of the first beat and last lane of the last
beat, the upper address incremented from a register. Segment lengths are at most the
destination total (the read DMA's list check), below 2^25, so no add exceeds 26 bits.

Beat engine
-----------

``jice_wdma_wgen`` holds a window of two blocks (A, B) and a read position ``rp`` in A.
For the next beat of the current burst (lanes ``lo..hi``, ``n`` bytes) the control stage finds
the bytes available (16 - ``rp`` of a full block A plus block B; a job's end block is never
followed by B) and, when enough are there or the job's bytes end in the window, issues the
beat: rotate amount ``(rp - lo) mod 32``, lane mask, bytes taken, tag flag; ``rp`` advances and
A is released when consumed (a job-end block stays until the job-end entry). The data stage
rotates the registered 32-byte window copy by the registered amount (a 5-level byte
multiplexer) and pushes WDATA, WSTRB and WLAST into the W FIFO. So one beat issues per cycle
whenever the blocks come at one per cycle.

At the first beat of a burst a write ID is taken from the free list and the AW entry is
pushed; the slot's outstanding count rises. At the last beat the ID's record (slot, bytes
with strobes, phase ``PH_TAG_WR`` if the burst holds a tag byte, else ``PH_DATA_WR``) is
written. End of a job:

* bytes end before the bursts (the end record's status is an error, or the job had less
  data): the burst in progress is completed with WSTRB = 0 beats; later bursts of the job are
  dropped without an AW;
* bursts end before the bytes (the segments do not cover the stream, or an error segment):
  the remaining blocks of the job are dropped;
* at the job-end entry, once the job's end block is consumed, the job (slot, end status and
  phase, segment error, the end block's ``det`` flag) finishes: an in-order job enters the
  done-order FIFO, a detached chain job sets its slot's ``det_seen`` flag ("Next release:
  detached chain jobs and the MAC write").

Responses, done and status
--------------------------

IDs ``0 .. 2^AXI_ID_W - 2`` are data bursts (one per outstanding burst, from a free list with
a registered next-free index); ID ``2^AXI_ID_W - 1`` is used by every completion write, so
their B responses return in request order. ``m_axi_bready_o`` is 1 out of reset; B is
registered, then the ID's record updates the slot's table: outstanding count minus one,
bytes written plus the burst's bytes when the response is OKAY or EXOKAY, and the first
write error (``ST_WR_SLVERR`` or ``ST_WR_DECERR`` with the burst's phase; first in arrival
order). Each slot has its own 32-bit byte counter (no shared adder, no multiplexer before an
add). The table entry of a slot is cleared when a job of the slot is taken.

The head of the done-order FIFO requests its done report when its slot's outstanding count
is zero, as does the head of the detached-done FIFO; a ``jice_rr_arb`` over the two
(registered grant) takes one per cycle into the done register (``done_valid_o``, a
registered output) when it is free and no B update is in its last stage (``b1``, which may
change the slot's count, bytes or error). The registered grant adds one cycle from the
request to the done register. Status precedence of an in-order job:

1. the end record's status when it is neither ``ST_OK`` nor ``ST_AUTH_FAIL`` (a read error,
   an abort or a dispatch failure ended the job), with its phase;
2. else an error segment of the destination list: its status, phase ``PH_SG``
   (``PH_NONE`` for ``ST_ABORTED``);
3. else the first write error with its phase;
4. else the end record's status (``ST_OK`` or ``ST_AUTH_FAIL``) and phase.

``done_bytes_o`` = the slot's bytes written. A detached job's precedence is in "Next
release: detached chain jobs and the MAC write".

These are in ``jice_wdma_resp``; the issue side in ``jice_wdma`` gives it the job intake
(slot table clear), each data AW entry pushed by the beat engine (outstanding count), each ID
record, each completion write taken by the AW arbiter (its queue, for the response) and the
jobs finished issuing; it returns the next free ID and the room of the completion response
FIFO, which is part of the completion FIFO's eligibility.

.. code-block:: systemverilog

   module jice_wdma_resp #(
     parameter int unsigned AXI_ID_W  = 4,
     parameter int unsigned JOB_SLOTS = 16
   ) (
     input  logic                                        clk_i,
     input  logic                                        rst_ni,
     // job intake: the slot's table entry is cleared
     input  logic                                        job_take_i,
     input  logic                [ jice_pkg::SLOT_W-1:0] job_slot_i,
     // write IDs to the beat engine
     output logic                                        id_valid_o,
     output logic                [                  3:0] id_o,
     input  logic                                        id_take_i,
     // ID record at a burst's last beat
     input  logic                                        rec_we_i,
     input  logic                [                  3:0] rec_id_i,
     input  logic                [ jice_pkg::SLOT_W-1:0] rec_slot_i,
     input  logic                [                  8:0] rec_bytes_i,
     input  jice_pkg::phase_e                            rec_phase_i,
     // data AW entries: the slot's outstanding count rises with each
     input  logic                                        aw_valid_i,
     input  logic                [ jice_pkg::SLOT_W-1:0] aw_slot_i,
     // completion writes taken by the AW arbiter (queue for the response, in request order)
     input  logic                                        cpl_req_i,
     output logic                                        cpl_req_ready_o,
     input  logic                [jice_pkg::QUEUE_W-1:0] cpl_req_qid_i,
     // AXI4 write response channel (master)
     input  logic                [         AXI_ID_W-1:0] m_axi_bid_i,
     input  logic                [                  1:0] m_axi_bresp_i,
     input  logic                                        m_axi_bvalid_i,
     output logic                                        m_axi_bready_o,
     // jobs finished issuing, in dispatch order
     input  logic                                        fin_valid_i,
     output logic                                        fin_ready_o,
     input  jice_wdma_pkg::fin_t                         fin_i,
     // ID record of a MAC write burst (phase PH_TAG_WR), at its ID take: the slot's
     // outstanding count rises with it
     input  logic                                        mrec_we_i,
     input  logic                [                  3:0] mrec_id_i,
     input  logic                [ jice_pkg::SLOT_W-1:0] mrec_slot_i,
     input  logic                [                  8:0] mrec_bytes_i,
     // results of detached chain jobs, taken by the MAC writer: det_seen cleared, and
     // the job to the detached-done FIFO (always room: one job per slot)
     input  logic                                        rtake_i,
     input  logic                [ jice_pkg::SLOT_W-1:0] rtake_slot_i,
     input  logic                                        dd_valid_i,
     input  jice_wdma_pkg::ddone_t                       dd_i,
     output logic              [jice_pkg::MAX_SLOTS-1:0] det_seen_o,
     // job done
     output logic                                        done_valid_o,
     input  logic                                        done_ready_i,
     output logic                [ jice_pkg::SLOT_W-1:0] done_slot_o,
     output jice_pkg::status_e                           done_status_o,
     output jice_pkg::phase_e                            done_phase_o,
     output logic                [                 31:0] done_bytes_o,
     // completion write responses
     output logic                                        cpl_rsp_valid_o,
     output logic                [jice_pkg::QUEUE_W-1:0] cpl_rsp_qid_o,
     output jice_pkg::status_e                           cpl_rsp_err_o
   );

Completion writes
-----------------

``cpl_i`` enters a two-entry FIFO. A ``jice_rr_arb`` (registered grant) alternates, at burst
granularity, between the data AW FIFO, the completion FIFO and the MAC writer's burst offer
("Next release: detached chain jobs and the MAC write"); eligibility includes room in
the AW register and in the W-order FIFO (two bits per entry: data, completion or MAC), and
for a MAC burst room in the two-entry MAC beat FIFO that holds its W beat from its AW take
until the W order reaches it. The AW and W registers are ``jice_skid`` buffers
(two entries, registered input ready), so ``m_axi_awready_i`` and ``m_axi_wready_i`` end
there and never reach the arbiter, the FIFO pops or the W order in the same cycle. A taken
completion pushes its record into the completion W FIFO and its queue into the response FIFO (4
deep: at most four completion writes outstanding). One beat at 128 bits (WSTRB all ones), two at 64
bits (record bits [63:0] first). The W multiplexer follows the W-order FIFO, so W bursts leave in AW
order and never before their AW has been registered. ``cpl_rsp_valid_o`` pulses with the queue and
``ST_OK``, ``ST_WR_SLVERR`` or ``ST_WR_DECERR`` per completion B, in request order.

The arbiter, the W order and the AW and W registers are in ``jice_wdma_issue``; the AW and
W FIFOs of the beat engine stay in ``jice_wdma`` and their heads are its inputs. The
response FIFO of the completion writes is in ``jice_wdma_resp``; its room is an input of the
issue side, and each taken completion write passes its queue to it.

.. code-block:: systemverilog

   module jice_wdma_issue #(
     parameter int unsigned AXI_DATA_W = 128,
     parameter int unsigned AXI_ADDR_W = 40,
     parameter int unsigned AXI_ID_W   = 4
   ) (
     input  logic                                       clk_i,
     input  logic                                       rst_ni,
     // data AW FIFO head (entries of the beat engine)
     input  logic                                       aw_valid_i,
     output logic                                       aw_pop_o,
     input  jice_wdma_pkg::aw_t                         aw_i,
     // data W FIFO head
     input  logic                                       w_valid_i,
     output logic                                       w_pop_o,
     input  logic               [       AXI_DATA_W-1:0] w_data_i,
     input  logic               [     AXI_DATA_W/8-1:0] w_strb_i,
     input  logic                                       w_last_i,
     // MAC writer's burst offer: one single-beat burst with its beat (AW source 3)
     input  logic                                       mac_valid_i,
     output logic                                       mac_take_o,
     input  jice_wdma_pkg::aw_t                         mac_aw_i,
     input  logic               [       AXI_DATA_W-1:0] mac_data_i,
     input  logic               [     AXI_DATA_W/8-1:0] mac_strb_i,
     // completion record writes
     input  logic                                       cpl_valid_i,
     output logic                                       cpl_ready_o,
     input  logic               [  jice_pkg::PTR_W-1:0] cpl_addr_i,
     input  jice_pkg::cpl_t                             cpl_i,
     input  logic               [jice_pkg::QUEUE_W-1:0] cpl_qid_i,
     input  logic               [                  2:0] cpl_axprot_i,
     input  logic               [                  3:0] cpl_axcache_i,
     // completion write taken: its queue to the response side (room in cpl_rsp_ready_i)
     output logic                                       cpl_take_o,
     output logic               [jice_pkg::QUEUE_W-1:0] cpl_take_qid_o,
     input  logic                                       cpl_rsp_ready_i,
     // AXI4 write address and data channels (master)
     output logic               [         AXI_ID_W-1:0] m_axi_awid_o,
     output logic               [       AXI_ADDR_W-1:0] m_axi_awaddr_o,
     output logic               [                  7:0] m_axi_awlen_o,
     output logic               [                  2:0] m_axi_awsize_o,
     output logic               [                  1:0] m_axi_awburst_o,
     output logic                                       m_axi_awlock_o,
     output logic               [                  3:0] m_axi_awcache_o,
     output logic               [                  2:0] m_axi_awprot_o,
     output logic                                       m_axi_awvalid_o,
     input  logic                                       m_axi_awready_i,
     output logic               [       AXI_DATA_W-1:0] m_axi_wdata_o,
     output logic               [     AXI_DATA_W/8-1:0] m_axi_wstrb_o,
     output logic                                       m_axi_wlast_o,
     output logic                                       m_axi_wvalid_o,
     input  logic                                       m_axi_wready_i
   );

Timing
------

No add wider than 26 bits (burst split) except the per-slot byte counters (32 bits, from
registers, result registered). The beat control uses 5- and 6-bit arithmetic; the byte
rotation uses registered operands only. The AW grant and the done-report grant are
registered.

Throughput
----------

One beat per cycle at 128 bits with any destination alignment: the packer and the beat
engine each take one block per cycle; a job end costs at most one cycle in the packer (tag
joined across a block boundary) and one in the beat engine (job-end entry). Done reports:
one per cycle, five cycles from a job's last B to ``done_valid_o`` (B register, ID record,
slot count, grant, done register).

Assertions
----------

``JICE_ASSERT_HS`` on every valid/ready port and on AW and W; AWLEN at most 15, no 4 KB
crossing, WLAST exactly on beat AWLEN of the burst at the head of the W order, WSTRB only
within the lanes of the beat; B only for IDs in use; outstanding counts within range and
never below zero; no allocation of a busy ID; dense data items; a completion B only with a
request outstanding; done only with no outstanding B of the job; the assertions of the next
section.

Next release: detached chain jobs and the MAC write
---------------------------------------------------

Built (``jice_wdma_resp``, ``jice_wdma_macw``, the third AW source of
``jice_wdma_issue``); the MAC writer and the ``mres_*`` intake are built with the
parameter ``CMAC_EN`` (``CMAC_EN`` = 0: ``mres_ready_o`` is 0). Chain jobs (CMAC, key import) are
detached from the look-aside output order (:doc:`chain`, "Results of chain jobs"); the
write DMA finishes them out of dispatch order. XTS jobs need no change here: they are
in-order jobs with data and no tag (their end record carries ``nbytes`` = 0).

In-order part. A chain job arrives like an empty job: from ``sched`` in dispatch order,
one destination segment of length 0 from the read DMA, and one end record with ``det`` set
(``out_item_t.det``). The packer marks its job-end block ``det`` (asserted: the record
comes alone, with no data and no tag). At its job-end entry the beat engine finishes it
with ``det`` in its finish record; the response side does not push it into the done-order
FIFO but sets the slot's ``det_seen`` flag (flops, ``JOB_SLOTS`` bits, output
``det_seen_o`` to the formatter's chain unit, ``MAX_SLOTS`` wide with the bits from
``JOB_SLOTS`` on zero; cleared when the slot's result is taken and at the slot's next job
intake).

Detached record (in ``jice_wdma_macw``): at the job intake the slot's detached
record is written from ``job_i``: ``dptr`` (``AXI_ADDR_W`` bits, ``dst_ptr``),
``axprot``, ``axcache`` (flops, ``JOB_SLOTS`` x (``AXI_ADDR_W`` + 7) bits: 24 x 47 = 1,128 at
zonal-gateway). Only the MAC write reads it.

Detached intake (``jice_wdma_macw``): the chain unit's input and the tag unit's, with a
fixed priority (the tag unit's CMAC results first):

.. code-block:: systemverilog

   // CMAC results of the tag unit (normal end of a CMAC job)
   input  logic                          mres_valid_i,
   output logic                          mres_ready_o,
   input  jice_pkg::chain_res_t          mres_i,
   // results of the chain unit (imports, early ends of CMAC jobs)
   input  logic                          cres_valid_i,
   output logic                          cres_ready_o,
   input  jice_pkg::chain_res_t          cres_i,
   output logic [jice_pkg::MAX_SLOTS-1:0] det_seen_o,

The detached-done FIFO (``JOB_SLOTS`` deep, flops) always has room (one entry per slot at
most); the chain unit offers only results whose slot has ``det_seen`` (asserted). A taken
result clears ``det_seen``. A chain unit result carries no MAC (``nbytes`` 0, asserted):
an import writes nothing. ``jice_top`` connects ``cres_*`` and ``det_seen_o`` to the
formatter's chain unit and ``mres_*`` to the tag unit. ``mres_ready_o`` is high when the
MAC writer is free and ``det_seen`` of ``mres_i.slot`` is set (the tag unit's FIFO head
waits otherwise; a result of the chain unit may be taken meanwhile); ``cres_ready_o`` is
high when the MAC writer is free and no tag unit result is taken in the cycle. A taken
result goes to the MAC writer
``jice_wdma_macw``:

* ``status`` = ``ST_OK`` and ``nbytes`` > 0 (a CMAC generate): the MAC write. The cycle
  after the take (the writer's LOAD state) forms from registers the 32-byte window of the
  bus lanes (the MAC bytes rotated by ``dptr[3:0]``, or ``[2:0]``), their strobes, the beat
  count and the page number plus one; then one burst per free write ID. The
  ``nbytes`` bytes of ``data`` (string order, byte 0 in bits [127:120]) go to ``dptr`` ..
  ``dptr`` + ``nbytes`` - 1 of the slot, in single-beat bursts (AWLEN 0), one per bus
  word the bytes touch (at most two at 128 bits, three at 64 bits), with WSTRB on the
  bytes only; a single-beat burst never crosses 4 KB. Each burst takes a write ID from the
  free list and counts in the slot's outstanding count; its ID record is {slot, bytes,
  ``PH_TAG_WR``}. The writer is a third source of the AW arbiter of ``jice_wdma_issue``
  (data bursts, completion writes, MAC writes; ``jice_rr_arb`` over three, registered
  grant) with its W beat in the W order. Write IDs: the MAC writer and the beat engine share
  the free list's registered next ID; while the MAC writer asks for one (a state flop: in
  its burst state with its offer register empty) the beat engine sees no free ID, so one
  of them takes it per cycle and the beat engine waits at most one cycle per MAC burst. The
  ID record is written, and the slot's outstanding count raised, at the ID take (a second
  record port of ``jice_wdma_resp``; the two writers never write one ID). The burst is
  offered from a register {AW entry, W beat} until the AW arbiter takes it; a burst's
  address is the page number, or the page number plus one once a beat index has wrapped,
  and the beat index (at most a 9-bit increment per burst). The job enters the
  detached-done FIFO with its last burst's ID take, so its done request sees the count of
  every burst. The window and offer registers load zeros when the write has issued.
* Any other result: no write; the job enters the detached-done FIFO when taken.

Done report (built). The detached-done FIFO's head requests its done when the slot's
outstanding count is zero, with the status precedence: the result's status when neither
``ST_OK`` nor ``ST_AUTH_FAIL``, with its phase; else the first write error with its phase;
else the result's status and phase; ``done_bytes_o`` = the slot's bytes written. Done
reporting takes from the in-order done-order FIFO and the detached-done FIFO by round robin
(``jice_rr_arb``, registered grant), one done per cycle. ``sched`` accepts done in any order
(:doc:`sched`, "Next release: completions in ring order per queue").

Timing: the MAC writer's lane rotation is that of the beat engine (a 16-way byte
rotate by the registered ``dptr`` bits); the beat count is decoded from ``dptr[3:0]`` (or
``[2:0]``) and ``nbytes`` with a 5-bit add; no add wider than 26 bits. The ``det_seen``
lookup of ``mres_i.slot`` is a ``JOB_SLOTS``:1 select of flops, registered with the FIFO
head. The built part adds one ``JOB_SLOTS``:1 select of the outstanding counts (for the
detached head, as for the in-order head) in front of the registered grant.

Assertions: ``det_seen`` set only at a detached job's end entry and only for a
slot without it and with its job due; a detached result only for a slot with ``det_seen``
(a chain unit result also without a MAC); the detached-done FIFO and the done-order FIFO
never overflow; a done for each job exactly once (a per-slot due flag from the job intake
to its done: done only when due, no job intake while due or with ``det_seen``), from one of
the two FIFOs; one-hot done-report grant; at most one MAC write in progress (a take only
while free, never two in a cycle); a MAC write only with ``nbytes`` in 4 .. 16; each MAC
burst 1 .. ``BB`` bytes in one beat (AWLEN 0); the burst offer held until taken; one taker
of a write ID per cycle; the two ID record writers never on one ID; a MAC burst's ID record
only for a job due. Cover points (``jice_wdma_macw``): a MAC write, a MAC write of two
beats, a CMAC result waiting for its ``det_seen``, a MAC write across a 4 KB page; of
``jice_wdma_issue``: a MAC burst's AW.

Known limitations
-----------------

* The phase of a write error is that of the burst whose B arrived first, not the burst
  first in address order.
* A burst holding both payload and tag bytes reports ``PH_TAG_WR``.
* A job's bursts after the point where its data ended are dropped, but the burst in
  progress then is completed with WSTRB = 0 beats.
* ``AXI_ADDR_W`` is at most 40 with a 128-bit bus and 39 with a 64-bit bus (elaboration
  check): the splitter increments the address bits above the span, at most 32 bits, in one
  cycle.
