Inline stream unit: ``jice_stream``
===================================

``rtl/stream`` is the inline MACsec port of the engine: the AXI4-Stream ingress and egress,
the sideband decode, the split of each frame into the GCM strings A and P (C on receive)
with the confidentiality offset, the realignment of those strings into 128-bit blocks, the
inline token generator feeding the formatter's token arbiter, the MACsec state of each
frame (transmit PN check-and-store and threshold event, the packet-number recovery of
receive frames with extended packet numbers (XPN), receive replay check and update in order
with forwarding, and the raise of a receive next PN by software while frames flow), the
egress re-pack with ICV insertion or removal, the status on the last beat, the zeroed egress
of frames that fail a check, and the inline statistics events.
The frame semantics are those of :doc:`../formats` (sections "Inline stream sideband" and
the egress status) and of the reference model (:doc:`../model`, "Inline frame semantics");
this section fixes the microarchitecture, the ports and the timing.

Standards: IEEE Std 802.1AE-2018, "IEEE Standard for Local and Metropolitan Area
Networks: Media Access Control (MAC) Security", and NIST SP 800-38D, "Recommendation for
Block Cipher Modes of Operation: Galois/Counter Mode (GCM) and GMAC". The MACsec frame (DA,
SA, SecTAG with TCI/AN, SL, PN and optional SCI, secure data, ICV) is that of IEEE Std
802.1AE-2018, clause 9 (MACsec frame format); transmit PN use and receive replay protection
follow its clause 10 (secure frame generation, 10.5, and verification, 10.6, with the PN
recovery of extended packet numbers in 10.6.2); the GCM-AES cipher suites with a 64-bit SCI
and 32-bit PN as the IV and a 16-octet ICV, and the GCM-AES-XPN cipher suites with a 64-bit
PN, a 32-bit SSCI and a 96-bit salt, are those of its clause 14 (Cipher Suites: GCM-AES-128,
GCM-AES-256, GCM-AES-XPN-128, GCM-AES-XPN-256). GCM, J0 for a 96-bit IV, inc32, GHASH
and the length block are those of NIST SP 800-38D, sections 6.2 to 6.5 and 7.1 to 7.2.

.. contents::
   :local:

Function and data flow
----------------------

.. code-block:: text

   s_axis --> jice_stream_in --beats--> jice_stream_split --A/P/ICV items--> jice_stream_tok
                  | first beat                                    ^ check result  | il_tok_*
                  v                                               | (key, SCI)    v
              jice_stream_admit --ctx read--> jice_ctx --rsp--> jice_stream_state  jice_fmt
                  | frame admitted (slot)        ^ PN updates     | frame table,   (arbiter)
                  +------------------------------+--------------> | TX/RX logs,
                                                                  | check, verdict
   jice_outseq (IL) --items--> jice_stream_eg --> m_axis          ^
                                   | end record: verdict request -+

A frame passes, in order: the ingress register; the admission stage, which decodes the
sideband, allocates the frame's inline job slot, waits while its context is held, and issues
one context read; the field split, which cuts the frame into A blocks, P blocks and (on
receive) the held-back ICV; the check stage at the context answer (validity, policy, key size,
PN by context kind, transmit PN, IV), with the PN recovery of receive frames of XPN contexts
three cycles after it; the token generator, which issues the frame's tokens on ``il_tok``; the
AES, route stage, GHASH and tag unit as for any job; the inline output sequencer; and the
egress, which packs the output blocks into stream beats, appends the ICV (transmit), asks the
state unit for the frame's final status (receive: replay verdict) and puts it on the last beat.

Frames leave in arrival order: every stage is in order, the inline channel of the token
stream is in order, and the inline output sequencer and the tag unit's inline result FIFO
are in order (:doc:`route`, :doc:`tag`).

Modules
-------

One module per file, in ``rtl/stream/``, file list ``rtl/stream/stream.f``.

==========================  ==================================================================
File                        Function
==========================  ==================================================================
``jice_stream_pkg.sv``      unit-internal records: decoded frame, beat, block item, frame
                            record, check result, log entry; the sideband decode function
``jice_stream.sv``          unit top: connects the modules below; cross-module assertions
``jice_stream_in.sv``       ingress register (``jice_skid``), lane to byte order, INLINE_EN
                            gate at frame boundaries, stream protocol checks
``jice_stream_admit.sv``    sideband decode, slot allocation, hold wait, context read request,
                            read credits
``jice_stream_state.sv``    frame state: connects the three modules below; drain answer and
                            idle registers
``jice_stream_ftab.sv``     frame table: records, tail and head pointers, PN + 1 at admission,
                            length pipeline, drain match
``jice_stream_check.sv``    context read pipeline and forwarding lookup, check stage, IV, TX
                            PN push, PN event, check FIFO and credits, TX log reservations,
                            PN + window; instantiates ``jice_stream_pnrec``
``jice_stream_verdict.sv``  receive verdict (replay check, RX_EXH), TX and RX logs, PN update
                            master
``jice_stream_log.sv``      one PN update log (pending writes, coalescing, forwarding lookup);
                            instantiated in ``jice_stream_verdict`` for the TX PN and the RX
                            next PN
``jice_stream_raise.sv``    receive next-PN raise of the register file (CTX_CMD.RAISE): its
                            context read, forwarding lookup, max(next PN, written value) and
                            its push into the RX update path, ordered between two verdicts;
                            instantiated in ``jice_stream_state``
``jice_stream_pnrec.sv``    PN recovery of XPN receive frames (LPN, PN[63:32], PN + 1 and PN
                            + window), the FIFO of recovered PN[63:32], the wait of a frame
                            for the verdicts of earlier frames of its context and its second
                            recovery; instantiated in ``jice_stream_check``
``jice_stream_split.sv``    field split (A with header and offset, P, held-back ICV) and
                            realignment into 16-byte blocks: connects the two modules below
``jice_stream_realign.sv``  write side of the split: byte queue, beat rotation into blocks,
                            sliding ICV window, write position, frame length
``jice_stream_cut.sv``      read side of the split: release of A, P and ICV items, frame
                            hand-over between the sides, queue space, item skid buffer
``jice_stream_tok.sv``      token generator (J0, AAD, TEXT, LEN, TAG, NULL), key register,
                            check FIFO pop, token output register
``jice_stream_eg.sv``       egress re-pack, ICV insertion, zero fill, status on the last beat,
                            statistics events, egress output register
==========================  ==================================================================

Parameters
----------

=================  =======  ==============================================================
Parameter          Default  Meaning and elaboration checks
=================  =======  ==============================================================
``STRM_DATA_W``    128      stream data width: 64 or 128
``NUM_CTX``        256      contexts: 1 .. ``MAX_CTX``
``JOB_SLOTS``      16       look-aside slots; the inline slots follow them
``INLINE_FRAMES``  8        frames in flight: 1 .. 8, ``JOB_SLOTS + INLINE_FRAMES`` at most
                            ``MAX_SLOTS``
``KS_MASK``        3'b111   key sizes of the configuration (``AES_KS_MASK``), not zero
=================  =======  ==============================================================

Unit constants (``jice_stream_pkg``): ``IL_LEN_W`` = 14 and ``IL_MAX_FRAME`` = 16,383, the
largest ingress frame in bytes (a jumbo frame of 9,216 bytes with SecTAG and ICV fits);
``IL_CHK_DEPTH`` = 2, the check FIFO; ``IL_LOG_DEPTH`` = 4, each PN update log;
``IL_ICV_BYTES`` = 16.

Stream formats
--------------

The ingress carries one frame per AXI4-Stream packet (``tlast`` on its last beat), as the
MAC passes it: DA, SA, SecTAG and secure data, with the ICV at the end on receive, without
FCS. ``B`` = ``STRM_DATA_W/8``.

* Byte order: frame byte *k* is in beat *k* div *B*, lane *k* mod *B*, that is
  ``tdata[8j+7:8j]`` with *j* = *k* mod *B* (the AXI4-Stream byte lane order). Inside the
  unit a 16-byte block holds its byte 0 in bits ``[127:120]`` (:doc:`../formats`); the
  ingress and the egress convert.
* ``tkeep``: all ones on every beat but the last; on the last beat lanes ``0 .. n-1`` set,
  ``n`` = 1 .. *B* (contiguous from lane 0). Anything else is a protocol violation
  (asserted, not otherwise detected).
* ``tuser`` of the first beat is the sideband ``il_sideband_t``; ``tuser`` of later beats is
  ignored. Reserved sideband bits [95:91] are ignored.
* A frame has 1 .. ``IL_MAX_FRAME`` bytes; a longer frame is a protocol violation (asserted).
* Egress: the same byte order; ``tkeep`` all ones but on the last beat, which has lanes
  ``0 .. n-1``, ``n`` = 1 .. *B*, or none at all for a frame of zero bytes (a receive frame
  of 16 bytes or fewer, which has no body); ``tuser`` = ``il_egress_t`` {reserved 0, context
  index [15:8], status [7:0]} on the last beat and zero on every other beat.

Frame fields. Let *L* be the ingress length, *H* = AAD_LEN (the header: DA, SA and SecTAG,
20 bytes without and 28 with the SCI), *O* = CONF_OFS in mode 3 and 0 otherwise.

=====================  =========================================================  ========
Mode (direction)       Strings (byte ranges of the frame)                         Egress
=====================  =========================================================  ========
bypass (either)        none: the frame passes unchanged                           *L*
integrity, transmit    A = [0, *L*), P empty                                      *L* + 16
integrity, receive     body *N* = *L* - 16; A = [0, *N*), ICV = [*N*, *L*)        *N*
confidentiality,       A = [0, min(*H* + *O*, *L*)), P = the rest up to *L*       *L* + 16
transmit
confidentiality,       *N* = *L* - 16; A = [0, min(*H* + *O*, *N*)), C = the      *N*
receive                rest up to *N*, ICV = [*N*, *L*)
=====================  =========================================================  ========

On receive a frame of fewer than 16 bytes has *N* = 0 and no complete ICV; it fails
(``AUTH_FAIL``, below). IV of a context without extended packet numbers = SCI || PN[31:0]:
SCI from the context state word (its bits [63:56] first), PN from the sideband (most
significant byte first). IV of an XPN context = (SSCI || PN[63:0]) XOR salt, SSCI and salt
from the context salt word (:doc:`../formats`, "Inline stream sideband"), PN the sideband's
64-bit PN on transmit and the recovered PN on receive (below). J0 = IV || 0^31 || 1
(NIST SP 800-38D, section 7.1, step 2). The egress of a protected transmit frame is
A || C || ICV; of a receive frame A || P (the ICV stripped); A and the offset bytes leave
unchanged. A secure data shorter than the offset is authenticated only (all of it in A).

Egress of a frame failing a check made before the crypto (``CTX_INVALID``,
``POLICY_DENIED``, ``PN_INVALID``): bytes [0, min(*H*, *N*)) unchanged, where *N* is *L* on
transmit, then zeros up to *N*, then on transmit 16 zero bytes in place of the ICV.

Unit-internal records (``jice_stream_pkg``)
-------------------------------------------

===============  =============================================================================
Record           Fields
===============  =============================================================================
``il_dec_t``     decoded sideband: ctx, pn, aad_len (*H*), conf_ofs (*O*, 0 unless mode 3),
                 mode, dir, ``alen`` = *H* + *O* (9 bits; all of the frame in integrity and
                 bypass mode, flag ``a_all``), ``bypass``
``il_beat_t``    one ingress beat in internal order: ``data[127:0]`` (beat byte *k* at
                 ``[127-8k -: 8]``, zero beyond ``nbytes``; a 64-bit stream uses bytes
                 0..7), ``nbytes`` 1..16, ``first``, ``last``, ``sb`` (``il_sideband_t``,
                 meaningful with ``first``), ``alen`` (*H* + *O*, 9 bits, formed at the
                 ingress so that the split compares it without an add; with ``first``)
``il_item_t``    one split item: ``kind`` (``IT_A``, ``IT_P``, ``IT_ICV``), ``slot`` (the
                 frame's inline slot, checked by the token generator), ``data[127:0]``
                 (block order, zero beyond ``nbytes``), ``nbytes`` 1..16, ``fin`` (the
                 frame's last item), ``a_bytes`` and ``p_bytes`` (``IL_LEN_W`` bits, with
                 ``fin``); the ICV item of a receive frame of fewer than 16 bytes has
                 ``nbytes`` = *L* and zero data (no TAG is formed from it)
``il_frame_t``   frame record (frame table entry): slot, ctx, dir, bypass, aad_len, pn (64
                 bits; XPN receive: the recovered PN once ``pn_pend`` clears), ``pn_inc``
                 = PN + 1 (64 bits, saturating at 2^64-1), ``pn_max`` (the recovered PN is
                 2^64-1: the frame's RX push sets RX_EXH), ``pn_pend`` (XPN receive: the
                 final recovered PN not yet written), ``xpn_rx`` (receive frame of an XPN
                 context), ``ctx_ok``, ``chk_done``, ``pre_status``, ``exhaust``,
                 ``rx_next`` (copy, 64 bits) and ``rx_exh`` (copy of RX_EXH), ``rx_raised`` (a
                 raise overwrote the copy after the frame's check), ``rep_sum`` =
                 PN + window (65 bits), ``replay_en``, ``len_done``, ``eg_len`` (the
                 frame's egress bytes, ICV or zero ICV included), ``fill`` (zero bytes a
                 frame failing a pre-crypto check appends after its header)
``il_chk_t``     check result, check stage to token generator: slot, dir, bypass, status
                 (``ST_OK`` or the pre-check failure), aad_len, key, key size, ``iv_pend``
                 (XPN receive: IV[63:32] waits for the recovered PN[63:32]), the IV (J0
                 high 96 bits; zero unless ``ST_OK`` and not bypass)
``il_upd_t``     PN update log entry: ctx, value (64 bits), ``exh`` (RX log: the value
                 exhausts the receive PN space, RX_EXH; always 0 in the TX log),
                 ``issued`` (loaded into the update port register), ``done`` (written),
                 retire count
``il_pnview_t``  what the PN recovery sees of one frame record (frame table to
                 ``jice_stream_pnrec``): ``chk`` (recorded and checked), ``cand`` (may
                 still raise the receive next PN of its context: checked receive frame,
                 not bypass, passed its pre-crypto check, RX_EXH clear in its copy, its
                 verdict not yet taken), ctx, ``pend`` (``pn_pend``), pn, ``rx_next``
===============  =============================================================================

Ports
-----

Unit top
~~~~~~~~

.. code-block:: systemverilog

   module jice_stream #(
     parameter int unsigned STRM_DATA_W   = 128,
     parameter int unsigned NUM_CTX       = 256,
     parameter int unsigned JOB_SLOTS     = 16,
     parameter int unsigned INLINE_FRAMES = 8,
     parameter logic [2:0]  KS_MASK       = 3'b111
   ) (
     input  logic clk_i, input logic rst_ni,
     // AXI4-Stream ingress (slave)
     input  logic                         s_axis_tvalid_i,
     output logic                         s_axis_tready_o,
     input  logic [STRM_DATA_W-1:0]       s_axis_tdata_i,
     input  logic [STRM_DATA_W/8-1:0]     s_axis_tkeep_i,
     input  logic                         s_axis_tlast_i,
     input  logic [jice_pkg::TUSER_W-1:0] s_axis_tuser_i,    // il_sideband_t, first beat
     // AXI4-Stream egress (master)
     output logic                         m_axis_tvalid_o,
     input  logic                         m_axis_tready_i,
     output logic [STRM_DATA_W-1:0]       m_axis_tdata_o,
     output logic [STRM_DATA_W/8-1:0]     m_axis_tkeep_o,
     output logic                         m_axis_tlast_o,
     output logic [jice_pkg::TUSER_W-1:0] m_axis_tuser_o,    // il_egress_t, last beat
     // register file
     input  logic                         il_enable_i,       // CTRL.INLINE_EN
     output logic                         pn_evt_valid_o,    // pulse: threshold crossed
     output logic [jice_pkg::CTX_W-1:0]   pn_evt_ctx_o,
     output logic [6:0]                   il_stat_inc_o,     // pulse per frame, one bit
                                                             // per counter, register order
     output logic                         idle_o,            // nothing in flight or due
     // register file: receive next-PN raise (CTX_CMD.RAISE)
     input  logic                         raise_valid_i,
     output logic                         raise_ready_o,     // the raise unit is free
     input  logic [jice_pkg::CTX_W-1:0]   raise_ctx_i,
     input  logic [jice_pkg::PN_W-1:0]    raise_pn_i,        // the written value W
     output logic                         raise_done_o,      // pulse: the raise took effect
     output logic [jice_pkg::PN_W-1:0]    raise_next_o,      // next PN after it, with done
     // context store: interlock flops and drain answer
     input  logic [NUM_CTX-1:0]           ctx_valid_i,
     input  logic [NUM_CTX-1:0]           ctx_hold_i,
     input  logic [jice_pkg::CTX_W-1:0]   drain_ctx_i,
     output logic                         drain_busy_o,      // registered, one cycle behind
     // context store: reads (answer exactly two cycles after acceptance)
     output logic                         ctx_rd_valid_o,
     input  logic                         ctx_rd_ready_i,
     output logic [jice_pkg::CTX_W-1:0]   ctx_rd_idx_o,
     input  logic                         ctx_rsp_valid_i,   // jice_ctx il_rsp_valid_o
     input  jice_pkg::ctx_rsp_t           ctx_rsp_i,         // jice_ctx rd_rsp_o
     // context store: PN updates (read-modify-write of one state field)
     output logic                         upd_valid_o,
     input  logic                         upd_ready_i,
     output logic [jice_pkg::CTX_W-1:0]   upd_idx_o,
     output logic                         upd_rx_o,          // 0 TX PN, 1 RX next PN
     output logic [jice_pkg::PN_W-1:0]    upd_pn_o,
     output logic                         upd_exh_o,         // RX: set RX_EXH
     input  logic                         upd_done_i,        // pulse: word written
     // GHASH job-slot H-power RAM write at the context answer (data: ctx_rsp_i.hpow)
     output logic                         hp_we_o,
     output logic [jice_pkg::SLOT_W-1:0]  hp_slot_o,
     // inline tokens to the formatter's token arbiter
     output logic                         il_tok_valid_o,
     input  logic                         il_tok_ready_i,
     output jice_pkg::tok_t               il_tok_o,
     // inline output sequencer (jice_outseq, inline channel)
     input  logic                         il_out_valid_i,
     output logic                         il_out_ready_o,
     input  jice_pkg::out_item_t          il_out_i
   );

Every output is a flop except ``s_axis_tready_o`` (the skid buffer's registered ready ANDed
with the registered INLINE_EN gate), ``il_out_ready_o`` (the egress queue's room, decoded
from its fill register), ``hp_we_o``, ``hp_slot_o`` (``ctx_rsp_valid_i`` outside a raise's
answer cycle, and the slot register of the read pipeline), ``ctx_rd_valid_o``,
``ctx_rd_idx_o`` (the OR of the admission's and the raise unit's request flops, never both
set, and a 2:1 selection of their index registers by the raise unit's), and
``raise_ready_o`` (a decode of the raise unit's state register).

Ingress (``jice_stream_in``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   module jice_stream_in #(
     parameter int unsigned STRM_DATA_W = 128
   ) (
     input  logic clk_i, input logic rst_ni,
     input  logic                         s_axis_tvalid_i,
     output logic                         s_axis_tready_o,
     input  logic [STRM_DATA_W-1:0]       s_axis_tdata_i,
     input  logic [STRM_DATA_W/8-1:0]     s_axis_tkeep_i,
     input  logic                         s_axis_tlast_i,
     input  logic [jice_pkg::TUSER_W-1:0] s_axis_tuser_i,
     input  logic                         il_enable_i,
     // head beat: the admission stage takes a first beat together with the split
     output logic                         beat_valid_o,
     input  logic                         beat_ready_i,
     output jice_stream_pkg::il_beat_t    beat_o,
     output logic                         in_frame_o      // a frame is partly taken, or a
                                                          // beat waits in the skid
   );

* A ``jice_skid`` of one ``il_beat_t``: ``beat_o`` is a register; ``s_axis_tready_o`` is the
  skid's registered ready AND a gate register loaded each cycle with ``il_enable_i`` OR
  "a frame is partly taken after this cycle" (the port takes no new frame from the cycle
  after INLINE_EN is seen low; a frame already started is taken to its end).
* Per beat: byte *k* of the beat = lane *k*, lanes without ``tkeep`` zero; ``nbytes`` = the
  number of set ``tkeep`` bits; ``first`` when no frame is in progress; ``last`` =
  ``tlast``; ``sb`` = ``tuser``; ``alen`` = AAD_LEN + CONF_OFS in mode 3, else AAD_LEN (an
  8-bit add before the skid register; both used only with ``first``).
* Latency 1: a beat accepted in cycle *t* is on ``beat_o`` in *t* + 1. One beat per cycle.
* ``in_frame_o``: a frame is partly taken on ``s_axis`` or a beat is in the skid (a first
  beat waiting for admission counts, so the unit's idle has no gap before the frame is
  recorded).
* Assertions: ``tkeep`` contiguous from lane 0 and all ones before the last beat; no beat
  with ``tkeep`` zero; frame length at most ``IL_MAX_FRAME`` (a simulation-only count, the
  design does not detect it); the AXI4-Stream handshake (payload stable while valid and not
  ready); the gate never closes inside a frame.

Admission (``jice_stream_admit``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   module jice_stream_admit #(
     parameter int unsigned NUM_CTX       = 256,
     parameter int unsigned JOB_SLOTS     = 16,
     parameter int unsigned INLINE_FRAMES = 8
   ) (
     input  logic clk_i, input logic rst_ni,
     // first beat at the ingress head that the split can take in this cycle
     input  logic                         first_valid_i,   // beat_valid_o && beat_o.first
                                                           // && split beat_ready_o
     input  jice_pkg::il_sideband_t       first_sb_i,
     output logic                         first_ok_o,      // the frame may start this cycle
     // interlock flops of the context store
     input  logic [NUM_CTX-1:0]           ctx_valid_i,
     input  logic [NUM_CTX-1:0]           ctx_hold_i,
     // room: a free inline slot, a check FIFO credit (from jice_stream_state)
     input  logic                         slot_free_i,
     input  logic                         chk_credit_i,
     // context read request (to jice_ctx through jice_stream_state's pipeline)
     output logic                         rd_valid_o,
     input  logic                         rd_ready_i,
     output logic [jice_pkg::CTX_W-1:0]   rd_idx_o,
     // admitted frame, one-cycle pulse, to the frame table
     output logic                         adm_valid_o,
     output jice_stream_pkg::il_dec_t     adm_o,
     output logic [jice_pkg::SLOT_W-1:0]  adm_slot_o,
     output logic                         adm_ctx_ok_o     // index in range and valid flop
   );

* Read index: the sideband context, or 0 for a bypass frame and for an index at or above
  ``NUM_CTX``. The decode is ``il_decode`` of ``jice_stream_pkg``; ``adm_o`` is its result.
* ``first_valid_i`` includes the split's ``beat_ready_o`` (which depends on registers and
  the head beat only), so a frame is admitted exactly once, in the cycle its first beat
  enters the split (asserted in ``jice_stream``).
* ``first_ok_o`` = ``first_valid_i`` and a free slot and a check credit and the read request
  register free (or being taken), and ``ctx_hold_i`` clear for the read index, so that no
  inline read ever touches a context between its drain and the end of its install or
  zeroize. A frame whose read index is held waits here with its first beat in the ingress
  register (head-of-line: later frames wait behind it, which keeps the arrival order).
* In the cycle of ``first_ok_o``: the read request register loads (``rd_valid_o``,
  ``rd_idx_o`` = the read index), the slot pointer advances, and ``adm_*`` pulses with the
  decoded frame, the slot, and ``adm_ctx_ok_o`` = index below ``NUM_CTX`` and
  ``ctx_valid_i[index]`` sampled in this cycle.
* The slot register counts ``JOB_SLOTS .. JOB_SLOTS+INLINE_FRAMES-1`` and wraps by compare
  (no add of an offset, no modulo); ``adm_slot_o`` is that register in every cycle, and the
  split latches it with the frame's first beat. Slots are freed in the same order by the
  egress.
* Timing: the beat register, the range and bypass test of the index, two
  ``NUM_CTX``:1 selections of the interlock flops, the AND with the room flags; then the
  split's write enables and the skid's pop.
* Every frame, bypass included, makes exactly one context read, so that answers pair with
  frames by order and every inline slot's H-power entry is written before its frame's first
  GHASH token (a bypass frame's AAD tokens pass GHASH too).
* Hold and the drain interlock: the hold flop is read in the admitting cycle and the frame
  counts as in flight from the next cycle (frame table valid), the same timing the
  scheduler has for a dispatch, so ``DRAIN_SETTLE`` = 2 of :doc:`ctx` covers both.

Frame state (``jice_stream_state``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   module jice_stream_state #(
     parameter int unsigned NUM_CTX       = 256,
     parameter int unsigned JOB_SLOTS     = 16,
     parameter int unsigned INLINE_FRAMES = 8,
     parameter logic [2:0]  KS_MASK       = 3'b111
   ) (
     input  logic clk_i, input logic rst_ni,
     // admission
     input  logic                         adm_valid_i,
     input  jice_stream_pkg::il_dec_t     adm_i,
     input  logic [jice_pkg::SLOT_W-1:0]  adm_slot_i,
     input  logic                         adm_ctx_ok_i,
     output logic                         slot_free_o,
     output logic                         chk_credit_o,
     input  logic                         rd_valid_i,      // request register of admit
     input  logic                         rd_ready_i,      // jice_ctx il_rd_ready_o
     input  logic [jice_pkg::CTX_W-1:0]   rd_idx_i,
     // context answer, GHASH H-power write
     input  logic                         ctx_rsp_valid_i,
     input  jice_pkg::ctx_rsp_t           ctx_rsp_i,
     output logic                         hp_we_o,
     output logic [jice_pkg::SLOT_W-1:0]  hp_slot_o,
     // check result to the token generator (one per frame, in order)
     output logic                         chk_valid_o,
     input  logic                         chk_ready_i,
     output jice_stream_pkg::il_chk_t     chk_o,
     // frame length from the split, at the frame's last item
     input  logic                         len_valid_i,
     input  logic [jice_pkg::SLOT_W-1:0]  len_slot_i,
     input  logic [jice_stream_pkg::IL_LEN_W-1:0] len_bytes_i,   // L
     // egress: head frame, verdict, release
     output logic                         head_valid_o,
     output jice_stream_pkg::il_frame_t   head_o,
     input  logic                         vd_valid_i,      // end record of the head frame
     input  jice_pkg::status_e            vd_status_i,     // its tag or NULL status
     output logic                         vd_done_o,       // next cycle
     output jice_pkg::status_e            vd_final_o,
     output logic [6:0]                   vd_stat_o,
     input  logic                         release_i,       // head frame's last beat taken
     // PN updates to the context store
     output logic                         upd_valid_o,
     input  logic                         upd_ready_i,
     output logic [jice_pkg::CTX_W-1:0]   upd_idx_o,
     output logic                         upd_rx_o,
     output logic [jice_pkg::PN_W-1:0]    upd_pn_o,
     output logic                         upd_exh_o,
     input  logic                         upd_done_i,
     // events, interlock, idle
     output logic                         pn_evt_valid_o,
     output logic [jice_pkg::CTX_W-1:0]   pn_evt_ctx_o,
     input  logic [jice_pkg::CTX_W-1:0]   drain_ctx_i,
     output logic                         drain_busy_o,
     output logic                         idle_o,
     // receive next-PN raise: register file side, context hold flops, the read port
     input  logic                         raise_valid_i,
     output logic                         raise_ready_o,
     input  logic [jice_pkg::CTX_W-1:0]   raise_ctx_i,
     input  logic [jice_pkg::PN_W-1:0]    raise_pn_i,
     output logic                         raise_done_o,
     output logic [jice_pkg::PN_W-1:0]    raise_next_o,
     input  logic [NUM_CTX-1:0]           ctx_hold_i,
     output logic                         raise_rd_valid_o,  // a flop
     output logic [jice_pkg::CTX_W-1:0]   raise_rd_idx_o,
     output logic                         adm_hold_o         // no new admission this cycle
   );

``jice_stream_state`` connects the four modules below by name and holds only the drain
answer and idle registers (the OR of their drain matches and the AND of their idle terms,
registered), the multiplexer of the logs' lookup context (the raise unit's in its lookup
cycle, else the check stage's), the gate of the context answer to the check stage (not in
the raise's answer cycle), and the cross-module check that an admission has a free record
and a check credit. ``rd_valid_i`` is the admission's own request; the unit top ORs it with
``raise_rd_valid_o`` onto ``ctx_rd_valid_o`` and gives the admission no room while
``adm_hold_o`` is set.

Frame table (``jice_stream_ftab``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   module jice_stream_ftab #(
     parameter  int unsigned NUM_CTX       = 256,
     parameter  int unsigned JOB_SLOTS     = 16,
     parameter  int unsigned INLINE_FRAMES = 8,
     localparam int unsigned FI_W          = (INLINE_FRAMES > 1) ? $clog2(INLINE_FRAMES) : 1
   ) (
     input logic clk_i,
     input logic rst_ni,
     // admission: a new record at the tail
     input logic adm_valid_i,
     input jice_stream_pkg::il_dec_t adm_i,
     input logic [jice_pkg::SLOT_W-1:0] adm_slot_i,
     input logic adm_ctx_ok_i,
     output logic slot_free_o,
     output logic [FI_W-1:0] tail_o,  // record index of the next admitted frame
     // check result of the check stage (jice_stream_check), cycle t + 2 of the read
     input logic s2_valid_i,
     input logic [FI_W-1:0] s2_idx_i,
     input jice_pkg::status_e chk_status_i,
     input logic exhaust_i,  // transmit PN stored at or above the threshold
     input logic [jice_pkg::PN_W-1:0] rx_copy_i,  // the frame's copy of the receive next PN
     input logic rx_copy_exh_i,  // ... and of RX_EXH
     input logic replay_en_i,
     input logic xpn_rx_i,  // XPN receive frame: its PN is recovered later
     // PN + window in registered halves, the cycle after the check
     input logic c1_valid_i,
     input logic [FI_W-1:0] c1_idx_i,
     input logic [jice_pkg::PN32_W:0] c1_sum_lo_i,
     input logic [jice_pkg::PN_W-jice_pkg::PN32_W-1:0] c1_pn_hi_i,
     // recovered PN of an XPN receive frame (jice_stream_pnrec)
     input logic rec_valid_i,
     input logic [FI_W-1:0] rec_idx_i,
     input logic [jice_pkg::PN_W-1:0] rec_pn_i,
     input logic [jice_pkg::PN_W-1:0] rec_inc_i,
     input logic [jice_pkg::PN_W:0] rec_sum_i,
     input logic rec_max_i,  // the recovered PN is 2^64-1
     // RX push (the head frame's next PN or a raise), verdict taken (jice_stream_verdict)
     input logic rx_push_i,
     input logic [jice_pkg::CTX_W-1:0] rx_push_ctx_i,
     input logic [jice_pkg::PN_W-1:0] rx_push_val_i,
     input logic rx_push_exh_i,
     input logic rx_push_raise_i,  // the push is a raise's
     input logic vd_take_i,
     // the records as the PN recovery sees them, and the head record's index
     output jice_stream_pkg::il_pnview_t [INLINE_FRAMES-1:0] view_o,
     output logic [FI_W-1:0] hd_idx_o,
     // frame length from the split, at the frame's last beat
     input logic len_valid_i,
     input logic [jice_pkg::SLOT_W-1:0] len_slot_i,
     input logic [jice_stream_pkg::IL_LEN_W-1:0] len_bytes_i,
     // egress: head frame, release
     output logic head_valid_o,
     output jice_stream_pkg::il_frame_t head_o,
     input logic release_i,
     // drain match and idle
     input logic [jice_pkg::CTX_W-1:0] drain_ctx_i,
     output logic drain_hit_o,  // a recorded frame of drain_ctx_i
     output logic empty_o  // no frame recorded
   );

Check stage (``jice_stream_check``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   module jice_stream_check #(
     parameter  int unsigned       JOB_SLOTS     = 16,
     parameter  int unsigned       INLINE_FRAMES = 8,
     parameter  logic        [2:0] KS_MASK       = 3'b111,
     localparam int unsigned       FI_W          = (INLINE_FRAMES > 1) ? $clog2(INLINE_FRAMES) : 1,
     localparam int unsigned       LC_W          = $clog2(jice_stream_pkg::IL_LOG_DEPTH + 1)
   ) (
     input logic clk_i,
     input logic rst_ni,
     // admission
     input logic adm_valid_i,
     input jice_stream_pkg::il_dec_t adm_i,
     input logic [jice_pkg::SLOT_W-1:0] adm_slot_i,
     input logic adm_ctx_ok_i,
     input logic [FI_W-1:0] adm_idx_i,  // frame table record of the admitted frame
     output logic chk_credit_o,
     input logic rd_valid_i,  // admit request
     input logic rd_ready_i,  // il_rd_ready_o
     input logic [jice_pkg::CTX_W-1:0] rd_idx_i,
     // context answer, GHASH H-power write
     input logic ctx_rsp_valid_i,
     input jice_pkg::ctx_rsp_t ctx_rsp_i,
     output logic hp_we_o,
     output logic [jice_pkg::SLOT_W-1:0] hp_slot_o,
     // check result to the token generator (one per frame, in order)
     output logic chk_valid_o,
     input logic chk_ready_i,
     output jice_stream_pkg::il_chk_t chk_o,
     // check result to the frame table, in the answer's cycle
     output logic s2_valid_o,
     output logic [FI_W-1:0] s2_idx_o,
     output jice_pkg::status_e chk_status_o,
     output logic exhaust_o,  // transmit PN stored at or above the threshold
     output logic [jice_pkg::PN_W-1:0] rx_copy_o,  // the frame's copy of the receive next PN
     output logic rx_copy_exh_o,  // ... and of RX_EXH
     output logic replay_en_o,
     output logic xpn_rx_o,  // XPN receive frame: its PN is recovered later
     // PN + window in registered halves, to the frame table
     output logic c1_valid_o,
     output logic [FI_W-1:0] c1_idx_o,
     output logic [jice_pkg::PN32_W:0] c1_sum_lo_o,
     output logic [jice_pkg::PN_W-jice_pkg::PN32_W-1:0] c1_pn_hi_o,
     // recovered PN of an XPN receive frame, to the frame table
     output logic rec_valid_o,
     output logic [FI_W-1:0] rec_idx_o,
     output logic [jice_pkg::PN_W-1:0] rec_pn_o,
     output logic [jice_pkg::PN_W-1:0] rec_inc_o,
     output logic [jice_pkg::PN_W:0] rec_sum_o,
     output logic rec_max_o,  // the recovered PN is 2^64-1
     // the frame table as the PN recovery sees it, the head's index and verdict
     input jice_stream_pkg::il_pnview_t [INLINE_FRAMES-1:0] view_i,
     input logic [FI_W-1:0] hd_idx_i,
     input logic vd_take_i,
     // TX log push and forwarding lookups (jice_stream_verdict)
     output logic tx_push_o,
     output logic [jice_pkg::CTX_W-1:0] tx_push_ctx_o,
     output logic [jice_pkg::PN_W-1:0] tx_push_val_o,
     input logic [LC_W-1:0] tx_count_i,
     output logic [jice_pkg::CTX_W-1:0] look_ctx_o,
     input logic tx_look_hit_i,
     input logic [jice_pkg::PN_W-1:0] tx_look_val_i,
     input logic rx_look_hit_i,
     input logic [jice_pkg::PN_W-1:0] rx_look_val_i,
     input logic rx_look_exh_i,
     // this cycle's RX push (jice_stream_verdict): the head frame's context, PN + 1 and
     // RX_EXH, or a raise's context and value
     input logic rx_push_i,
     input logic [jice_pkg::CTX_W-1:0] rx_push_ctx_i,
     input logic [jice_pkg::PN_W-1:0] rx_push_val_i,
     input logic rx_push_exh_i,
     input logic rx_push_raise_i,  // the push is a raise's (cover points only)
     // PN threshold event
     output logic pn_evt_valid_o,
     output logic [jice_pkg::CTX_W-1:0] pn_evt_ctx_o,
     // drain match and idle of the read pipeline
     input logic [jice_pkg::CTX_W-1:0] drain_ctx_i,
     output logic drain_hit_o,  // a read of drain_ctx_i pending or in the pipeline
     output logic idle_o  // no read pending or in the pipeline
   );

The check stage's outputs to the frame table are combinational in the answer's cycle (the
frame table registers them into the record), as are the TX push to the TX log and the
lookup context; the PN + window halves, the PN event and the recovered PN come from
registers.

PN recovery (``jice_stream_pnrec``, in ``jice_stream_check``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   module jice_stream_pnrec #(
     parameter int unsigned IDX_W  = 3,  // frame table index
     parameter int unsigned DEPTH  = 2,  // frames between entry and pop at most
     parameter int unsigned FRAMES = 8   // frame table records
   ) (
     input  logic clk_i, input logic rst_ni,
     // receive frame of an XPN context at its check
     input  logic                                     in_valid_i,
     input  logic [IDX_W-1:0]                         in_idx_i,
     input  logic [jice_pkg::CTX_W-1:0]               in_ctx_i,
     input  logic [jice_pkg::PN_W-1:0]                in_rx_next_i,
     input  logic [jice_pkg::WINDOW_W-1:0]            in_win_i,
     input  logic [jice_pkg::PN32_W-1:0]              in_x_i,     // sideband PN[31:0]
     // the frame table's records, its head index, the head's verdict taken in this cycle
     input  jice_stream_pkg::il_pnview_t [FRAMES-1:0] view_i,
     input  logic [IDX_W-1:0]                         hd_idx_i,
     input  logic                                     vd_take_i,
     // recovered PN and its sums, to the frame table (not for a waiting frame)
     output logic                                     rec_valid_o,
     output logic [IDX_W-1:0]                         rec_idx_o,
     output logic [jice_pkg::PN_W-1:0]                rec_pn_o,
     output logic [jice_pkg::PN_W-1:0]                rec_inc_o,  // saturating
     output logic [jice_pkg::PN_W:0]                  rec_sum_o,  // PN + window
     output logic                                     rec_max_o,  // PN is 2^64-1
     // final recovered PN[63:32] to the head of the check FIFO, in frame order
     output logic                                     hi_valid_o,
     input  logic                                     hi_pop_i,
     output logic [jice_pkg::PN32_W-1:0]              hi_o,
     output logic [IDX_W-1:0]                         hi_idx_o
   );

Verdict and PN updates (``jice_stream_verdict``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   module jice_stream_verdict #(
     localparam int unsigned LC_W = $clog2(jice_stream_pkg::IL_LOG_DEPTH + 1)
   ) (
     input logic clk_i,
     input logic rst_ni,
     // egress: head frame, verdict, release
     input logic head_valid_i,
     input jice_stream_pkg::il_frame_t head_i,
     input logic vd_valid_i,
     input jice_pkg::status_e vd_status_i,
     output logic vd_done_o,
     output jice_pkg::status_e vd_final_o,
     output logic [6:0] vd_stat_o,
     output logic vd_take_o,  // the head frame's verdict is taken in this cycle
     input logic release_i,
     // receive next-PN raise (jice_stream_raise): verdicts held, its push, RX log room
     input logic raise_hold_i,
     input logic raise_push_i,
     input logic [jice_pkg::CTX_W-1:0] raise_ctx_i,
     input logic [jice_pkg::PN_W-1:0] raise_val_i,
     output logic rx_full_o,
     // RX push of the head frame's next PN or of a raise (to the frame table and the check
     // stage)
     output logic rx_push_o,
     output logic [jice_pkg::CTX_W-1:0] rx_push_ctx_o,
     output logic [jice_pkg::PN_W-1:0] rx_push_val_o,
     output logic rx_push_exh_o,
     output logic rx_push_raise_o,
     // TX log push from the check stage, forwarding lookups of the read pipeline
     input logic tx_push_i,
     input logic [jice_pkg::CTX_W-1:0] tx_push_ctx_i,
     input logic [jice_pkg::PN_W-1:0] tx_push_val_i,
     output logic [LC_W-1:0] tx_count_o,
     input logic [jice_pkg::CTX_W-1:0] look_ctx_i,
     output logic tx_look_hit_o,
     output logic [jice_pkg::PN_W-1:0] tx_look_val_o,
     output logic rx_look_hit_o,
     output logic [jice_pkg::PN_W-1:0] rx_look_val_o,
     output logic rx_look_exh_o,
     // PN updates to the context store
     output logic upd_valid_o,
     input logic upd_ready_i,
     output logic [jice_pkg::CTX_W-1:0] upd_idx_o,
     output logic upd_rx_o,
     output logic [jice_pkg::PN_W-1:0] upd_pn_o,
     output logic upd_exh_o,  // RX: set RX_EXH
     input logic upd_done_i,
     // drain match and idle of the logs and the update master
     input logic [jice_pkg::CTX_W-1:0] drain_ctx_i,
     output logic drain_hit_o,  // a log entry of drain_ctx_i
     output logic idle_o  // logs empty, no write pending or in progress
   );

PN update log (``jice_stream_log``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   module jice_stream_log #(
     parameter int unsigned DEPTH = 4
   ) (
     input  logic clk_i, input logic rst_ni,
     // push: a new value of the field for a context (at most one per cycle)
     input  logic                         push_i,
     input  logic [jice_pkg::CTX_W-1:0]   push_ctx_i,
     input  logic [jice_pkg::PN_W-1:0]    push_val_i,
     input  logic                         push_exh_i,      // with the value: RX_EXH
     output logic                         full_o,          // no room for an appending push
     output logic [$clog2(DEPTH+1)-1:0]   count_o,         // entries held (a register)
     // forwarding lookup: newest value of a context still in the log
     input  logic [jice_pkg::CTX_W-1:0]   look_ctx_i,
     output logic                         look_hit_o,
     output logic [jice_pkg::PN_W-1:0]    look_val_o,
     output logic                         look_exh_o,
     // oldest pending entry to the context store
     output logic                         wr_valid_o,
     input  logic                         wr_take_i,       // loaded into the port register
     output logic [jice_pkg::CTX_W-1:0]   wr_ctx_o,
     output logic [jice_pkg::PN_W-1:0]    wr_val_o,
     output logic                         wr_exh_o,
     input  logic                         wr_done_i,       // the issued entry was written
     // drain answer and idle
     input  logic [jice_pkg::CTX_W-1:0]   drain_ctx_i,
     output logic                         drain_hit_o,     // an entry of drain_ctx_i
     output logic                         empty_o
   );

Receive next-PN raise (``jice_stream_raise``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   module jice_stream_raise #(
     parameter int unsigned NUM_CTX = 256
   ) (
     input  logic clk_i, input logic rst_ni,
     // register file (CTX_CMD.RAISE): request, completion with the resulting next PN
     input  logic                         raise_valid_i,
     output logic                         raise_ready_o,    // state register is RS_IDLE
     input  logic [jice_pkg::CTX_W-1:0]   raise_ctx_i,
     input  logic [jice_pkg::PN_W-1:0]    raise_pn_i,       // W
     output logic                         raise_done_o,     // pulse, a flop
     output logic [jice_pkg::PN_W-1:0]    raise_next_o,     // max(N, W), or N
     // interlock: the context's hold flop, the admission's pending read
     input  logic [NUM_CTX-1:0]           ctx_hold_i,
     input  logic                         adm_rd_valid_i,   // admission request register
     output logic                         adm_hold_o,       // no admission this cycle
     // context read (shares the unit's read port; answer two cycles after acceptance)
     output logic                         rd_valid_o,       // a flop
     input  logic                         rd_ready_i,
     output logic [jice_pkg::CTX_W-1:0]   rd_idx_o,
     input  logic                         ctx_rsp_valid_i,
     input  jice_pkg::ctx_rsp_t           ctx_rsp_i,
     output logic                         rsp_own_o,        // the answer of this cycle is ours
     // RX log: room, lookup (the lookup context is ours in RS_LOOK)
     input  logic                         rx_full_i,
     output logic                         look_own_o,       // state RS_LOOK
     output logic [jice_pkg::CTX_W-1:0]   look_ctx_o,
     input  logic                         rx_look_hit_i,
     input  logic [jice_pkg::PN_W-1:0]    rx_look_val_i,
     input  logic                         rx_look_exh_i,
     // the verdicts held, the raise's push; this cycle's RX push (cover points, checks)
     output logic                         hold_o,           // RS_ARM .. RS_PUSH
     output logic                         push_o,           // RS_PUSH and W > N
     output logic [jice_pkg::CTX_W-1:0]   push_ctx_o,
     output logic [jice_pkg::PN_W-1:0]    push_val_o,       // W
     input  logic                         rx_push_i,
     input  logic [jice_pkg::CTX_W-1:0]   rx_push_ctx_i,
     // drain match and idle
     input  logic [jice_pkg::CTX_W-1:0]   drain_ctx_i,
     output logic                         drain_hit_o,      // RS_ARM .. RS_PUSH, same context
     output logic                         idle_o            // RS_IDLE
   );

Split (``jice_stream_split``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   module jice_stream_split #(
     parameter int unsigned STRM_DATA_W = 128
   ) (
     input  logic clk_i, input logic rst_ni,
     // beats of the ingress head; a first beat only with the admission's first_ok
     input  logic                         beat_valid_i,
     output logic                         beat_ready_o,    // registers and beat_i only
     input  jice_stream_pkg::il_beat_t    beat_i,
     input  logic [jice_pkg::SLOT_W-1:0]  beat_slot_i,     // slot of a first beat's frame
     // items to the token generator (through a jice_skid)
     output logic                         item_valid_o,
     input  logic                         item_ready_i,
     output jice_stream_pkg::il_item_t    item_o,
     // frame length to the frame table, the cycle after the frame's last beat (flops)
     output logic                         len_valid_o,
     output logic [jice_pkg::SLOT_W-1:0]  len_slot_o,
     output logic [jice_stream_pkg::IL_LEN_W-1:0] len_bytes_o
   );

``jice_stream_split`` connects its write side and read side by name; it has no logic of its
own.

Split write side (``jice_stream_realign``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   module jice_stream_realign
     import jice_pkg::*;
     import jice_stream_pkg::*;
   #(
     parameter int unsigned STRM_DATA_W = 128,
     parameter int unsigned QB_N        = 4,
     parameter int unsigned QB_W        = 2,
     parameter int unsigned FREE_W      = 3
   ) (
     input  logic                          clk_i,
     input  logic                          rst_ni,
     // beats of the ingress head; a first beat only with the admission's first_ok
     input  logic                          beat_valid_i,
     output logic                          beat_ready_o,
     input  il_beat_t                      beat_i,
     input  logic     [   SLOT_W-1:0]      beat_slot_i,   // slot of a first beat's frame
     // queue state of jice_stream_cut (flops)
     input  logic     [   FREE_W-1:0]      free_i,        // queue blocks free
     input  logic                          w_pend_i,      // W frame not yet read
     // head block read port
     input  logic     [     QB_W-1:0]      rd_blk_i,
     output logic     [BLK_BYTES-1:0][7:0] rd_data_o,
     // this cycle's beat
     output logic                          take_o,        // the head beat is taken
     output logic                          b_a_all_o,     // head beat's frame: A only
     output logic                          b_rx_o,        // ... receive, not bypass
     output logic                          cur_reg_a_o,   // beat starts in region A
     output logic                          cur_rx_o,      // beat's frame is receive
     output logic     [   FREE_W-1:0]      alloc_inc_o,   // blocks the beat allocates
     // W frame
     output logic                          w_act_o,       // partly written
     output logic     [     QB_W-1:0]      wblk_o,        // write block
     output logic     [     QB_W-1:0]      w_sblk_o,      // first block
     output logic     [IL_ALEN_W-1:0]      w_alen_o,
     output logic                          w_a_all_o,
     output logic                          w_rx_o,
     output logic     [   SLOT_W-1:0]      w_slot_o,
     // window of the last 16 frame bytes: register and value with this cycle's beat
     output logic     [BLK_BYTES-1:0][7:0] tail_o,
     output logic     [BLK_BYTES-1:0][7:0] tail_d_o,
     // frame length to the frame table, in the cycle after the frame's last beat
     output logic                          len_valid_o,
     output logic     [   SLOT_W-1:0]      len_slot_o,
     output logic     [ IL_LEN_W-1:0]      len_bytes_o
   );

Split read side (``jice_stream_cut``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   module jice_stream_cut
     import jice_pkg::*;
     import jice_stream_pkg::*;
   #(
     parameter int unsigned QB_N   = 4,
     parameter int unsigned QB_W   = 2,
     parameter int unsigned FREE_W = 3
   ) (
     input  logic                          clk_i,
     input  logic                          rst_ni,
     // this cycle's head beat and its acceptance by jice_stream_realign
     input  logic                          take_i,
     input  logic                          beat_first_i,   // head beat: first beat of a frame
     input  logic                          beat_last_i,    // ... last beat
     input  logic     [IL_ALEN_W-1:0]      beat_alen_i,    // ... with first: A length
     input  logic     [ NBYTES_W-1:0]      beat_nbytes_i,  // ... bytes
     input  logic     [   SLOT_W-1:0]      beat_slot_i,    // slot of a first beat's frame
     input  logic                          b_a_all_i,      // head beat's frame: A only
     input  logic                          b_rx_i,         // ... receive, not bypass
     input  logic                          cur_reg_a_i,    // beat starts in region A
     input  logic                          cur_rx_i,       // beat's frame is receive
     input  logic     [   FREE_W-1:0]      alloc_inc_i,    // blocks the beat allocates
     // W frame of jice_stream_realign
     input  logic                          w_act_i,        // partly written
     input  logic     [     QB_W-1:0]      wblk_i,         // write block
     input  logic     [     QB_W-1:0]      w_sblk_i,       // first block
     input  logic     [IL_ALEN_W-1:0]      w_alen_i,
     input  logic                          w_a_all_i,
     input  logic                          w_rx_i,
     input  logic     [   SLOT_W-1:0]      w_slot_i,
     // window of the last 16 frame bytes: register and value with this cycle's beat
     input  logic     [BLK_BYTES-1:0][7:0] tail_i,
     input  logic     [BLK_BYTES-1:0][7:0] tail_d_i,
     // queue state to jice_stream_realign (flops)
     output logic     [   FREE_W-1:0]      free_o,         // queue blocks free
     output logic                          w_pend_o,       // W frame not yet read
     // head block read port
     output logic     [     QB_W-1:0]      rd_blk_o,
     input  logic     [BLK_BYTES-1:0][7:0] hb_i,
     // items to the token generator
     output logic                          item_valid_o,
     input  logic                          item_ready_i,
     output il_item_t                      item_o
   );

``rd_data_o`` of the write side is the byte queue's block at ``rd_blk_o`` of the read side
(a 4:1 selection of flops); ``free_o`` and ``w_pend_o`` are flops, so ``beat_ready_o``
still comes from registers and the head beat.

Token generator (``jice_stream_tok``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   module jice_stream_tok (
     input  logic clk_i, input logic rst_ni,
     input  logic                         chk_valid_i,
     output logic                         chk_ready_o,     // pops at the frame's start
     input  jice_stream_pkg::il_chk_t     chk_i,
     input  logic                         item_valid_i,
     output logic                         item_ready_o,
     input  jice_stream_pkg::il_item_t    item_i,
     output logic                         il_tok_valid_o,
     input  logic                         il_tok_ready_i,
     output jice_pkg::tok_t               il_tok_o,
     output logic                         busy_o           // a frame is being tokenized
   );                                                      // or a token waits

The check FIFO is in ``jice_stream_check``; ``chk_valid_i`` / ``chk_i`` are its head and the
handshake is the pop, at the frame's start.

Egress (``jice_stream_eg``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   module jice_stream_eg #(
     parameter int unsigned STRM_DATA_W = 128
   ) (
     input  logic clk_i, input logic rst_ni,
     input  logic                         il_out_valid_i,
     output logic                         il_out_ready_o,
     input  jice_pkg::out_item_t          il_out_i,
     input  logic                         head_valid_i,
     input  jice_stream_pkg::il_frame_t   head_i,
     output logic                         vd_valid_o,
     output jice_pkg::status_e            vd_status_o,
     input  logic                         vd_done_i,
     input  jice_pkg::status_e            vd_final_i,
     input  logic [6:0]                   vd_stat_i,
     output logic                         release_o,
     output logic [6:0]                   il_stat_inc_o,
     output logic                         m_axis_tvalid_o,
     input  logic                         m_axis_tready_i,
     output logic [STRM_DATA_W-1:0]       m_axis_tdata_o,
     output logic [STRM_DATA_W/8-1:0]     m_axis_tkeep_o,
     output logic                         m_axis_tlast_o,
     output logic [jice_pkg::TUSER_W-1:0] m_axis_tuser_o
   );

Handshakes
~~~~~~~~~~

Valid/ready with the AXI rule (payload held while valid and not ready) on ``s_axis``,
``m_axis``, ``ctx_rd``, ``upd``, ``il_tok``, ``il_out`` and the internal beat, item and check
paths. No backpressure, one-cycle pulses: ``ctx_rsp_valid_i`` (the unit reserves room by
credits), ``hp_we_o``, ``upd_done_i``, ``adm_valid_o``, ``len_valid_o``, ``pn_evt_valid_o``,
``il_stat_inc_o``, ``release_o``. The verdict is a request and a registered answer:
``vd_valid_o`` (a flop) is held until ``vd_done_i``; the state unit takes it in a cycle in
which the RX log has room for the frame's push (receive frames that passed the pre-crypto
check) and answers with ``vd_done_o`` in the next cycle; it does not take a request in its
answer's cycle. ``first_ok_o`` is combinational from registers (the ingress head, the
interlock flops, the credit counters) and moves the first beat into the split in the same
cycle.

Field split and realignment
---------------------------

The split takes the ingress beats of one frame at a time and produces the frame's items in
order: the A blocks, then the P blocks, then on receive the ICV, the last item with ``fin``
and the byte counts ``a_bytes`` = len(A) and ``p_bytes`` = len(P). A blocks are 16-byte
pieces of A counted from frame byte 0; P blocks from the first byte of P; each region's last
block may be partial; no block holds bytes of two regions.

* Regions from the first beat's sideband: ``alen`` = *H* + *O* (mode 2: *O* = 0); A = all of
  the body in integrity and bypass mode. The A region ends at ``alen`` or at the body's end,
  whichever comes first; ``alen`` = 0 starts the frame in P.
* Byte queue: ``QB_N`` = 4 blocks of 16 bytes (64 bytes, both stream widths), a circular
  queue of blocks. Every frame and every region starts at a fresh block, so an item is
  always one whole queue block: the read side selects the head block (4:1) and masks it to
  the item's length, with no byte shift.
* Write side, one beat per cycle: the beat's A bytes go to the write position, and in the
  beat that holds the end of A its P bytes go to byte 0 of the next block. Each queue block
  has one rotation amount per cycle, from registers: the write offset ``wbyte``, or
  (-A bytes left) modulo 16 for the block that takes the P part; the data path is the beat
  register, one 16:1 byte selection per byte lane (two levels of 4:1 multiplexers; 8:1 at 64
  bits), the queue register. A writes never cross a block (frames start at a block and A
  beats before the last are full); a P beat may write the rest of one block and the start of
  the next. A beat is taken when the free blocks cover the blocks it opens (one, or two for a
  beat with the end of A or a P beat that crosses a block); the free count is a register.
* Read side: the head block of the current region is released when its 16 bytes are there,
  or the rest of region A (``rem``) when that is at most 16, or after ``tlast`` the rest of
  the body. On receive (not bypass) the count of releasable bytes starts at -16, so a byte is
  released only with 16 more frame bytes behind it, or after ``tlast`` when it is not among
  the last 16. The decision compares registers only (releasable bytes, ``rem`` and 16); the
  counts after the release (bytes left, ``rem`` - 16, the A and P byte counts with the
  block) are formed beside the decision from the same registers and only selected by it.
* Timing: the beat is taken late in the cycle (through the admission's ``first_ok``), so
  every count is formed both with and without the beat and ``take`` selects one; the
  longest path of the four front modules together is 35 two-input gate levels (Yosys
  ``ltp`` after generic mapping; 38 for ``jice_fmt`` by the same measure). ``make synth
  CONFIG=zonal-gateway`` on the design with this unit met setup at the slow corner: the worst
  path into ``u_stream`` has +740 ps of slack (``m_axis_tready_i`` into the egress queue, an
  input-port path through the port budget of the SDC), :doc:`../synthesis`, "Whole engine".
* ICV: a 16-byte register holds the last 16 bytes written (at each beat: the old register
  and the beat shifted by the beat's length, 16:1 per byte); at ``tlast`` it is the ICV. The
  ICV item (``IT_ICV``, ``fin``) follows the last body item; its bytes in the queue are
  dropped with the frame. A receive frame of at most 16 bytes yields only its ICV item (a
  frame under 16 bytes: ``nbytes`` = *L*, zero data).
* The write side may run one frame ahead of the read side: the next frame's first beats go
  into free blocks while the read side finishes the previous frame's last blocks and ICV; a
  third frame waits until the read side takes the second.
* ``len_valid_o`` pulses in the cycle after the frame's last beat is taken, with *L*.
* One item per cycle; the release decision sees only the item skid's registered ready, so
  the token generator's ready does not reach the queue logic in the same cycle. A beat with
  the end of A is taken in one cycle, but gives two items (the last A block and the first P
  block), and a receive frame has its ICV item: per frame the items outnumber the beats by
  at most one (transmit) or two (receive), which the queue absorbs; the ingress stalls only
  when the queue is full.
* Latency: a beat taken in cycle *t* is in the queue in *t* + 1, where the item it
  completes is decided, and on ``item_o`` in *t* + 2.

Items of a bypass frame: all bytes as A blocks (no hold-back, no ICV). Items of a frame whose
check fails carry the frame as usual; the token generator uses only the header.

Check stage and frame table
---------------------------

Frame table: ``INLINE_FRAMES`` records (flops, ``il_frame_t``), indexed by inline slot
(admission order, a tail and a head pointer that wrap by compare), written at admission (static
fields; PN + 1 one cycle later, below), at the check (status, copies; PN + window one cycle
later; for a receive frame of an XPN context the recovered PN, PN + 1 and PN + window three
cycles after the check, or after its second recovery when it waits), three cycles after the frame's
last beat (``len_done``, ``eg_len``, ``fill``), read in order by the egress (``head_o``: the record
of the oldest frame, a registered pointer and an ``INLINE_FRAMES``:1 selection), freed by
``release_i``. ``slot_free_o`` while fewer than ``INLINE_FRAMES`` frames are recorded.

Context read pipeline. The admitted frame's fields (slot, context, PN, direction, bypass,
``ctx_ok``, *H*) wait in a register beside the admission's read request (one read is pending
at a time). A read accepted in cycle *t* (``rd_valid_i && rd_ready_i``) moves them, with the
read index, into a two-stage shift register aligned with the context store's read pipeline;
stage 2 meets ``ctx_rsp_valid_i`` in *t* + 2 (asserted: one answer per read, exactly two
cycles after acceptance, with the read index). In *t* + 1 the forwarding lookup of both logs
for the frame's context is registered into stage 2 (the log contents and the pushes of cycle
*t* + 1: the RX push of the frame's context in *t* + 1 is the "s1 snoop"); the RX log and the
RX push carry RX_EXH with the next PN, and every forwarding path takes the two together.
``hp_we_o`` = ``ctx_rsp_valid_i``, ``hp_slot_o`` = stage 2's slot: the frame's H powers go into the
GHASH job-slot RAM in the answer's cycle.

Check, in the answer's cycle *t* + 2 (the order of :doc:`../model`, "Inline frame
semantics", and the packet-number rules of :doc:`../formats`):

#. Bypass: status ``ST_OK``, no other check, no state change.
#. ``adm_ctx_ok`` clear (index at or above ``NUM_CTX``, or ``valid`` clear when admitted):
   ``ST_CTX_INVALID``.
#. ``policy.allow_il`` clear, or ``allow_enc`` clear on transmit, or ``allow_dec`` clear on
   receive, or a key size that is 3 or outside ``KS_MASK``, or a usage other than
   ``USE_GCM`` (:doc:`../formats`, "Context usage"): ``ST_POLICY_DENIED``.
#. PN range by the context kind (the answer's ``state.xpn``): without extended packet
   numbers, PN 0 or above 2^32-1 (either direction); XPN transmit, PN 0; XPN receive,
   sideband PN[63:32] not zero: ``ST_PN_INVALID``. An XPN transmit PN has no 32-bit limit.
#. Transmit: last transmitted PN *T* = the TX log's forwarded value if it hit, else the
   answer's ``tx_pn``; PN <= *T* (64-bit compare): ``ST_PN_INVALID``. This holds for both
   context kinds; once *T* is 2^64-1 (an XPN context that sent PN 2^64-1) no PN is above it
   and every later frame fails (exhaustion).
#. Otherwise ``ST_OK``. Transmit: push (ctx, PN) into the TX log (check-and-store: the PN is
   the context's last transmitted PN from this cycle on); ``exhaust`` = PN >= ``pn_thresh``;
   when also *T* < ``pn_thresh`` (the threshold is crossed by this frame),
   ``pn_evt_valid_o`` pulses in the next cycle with the context index. Receive: the record's
   ``rx_next`` and ``rx_exh`` = the RX push of this cycle when it is for the same context
   (the "s2 snoop"), else the RX log's forwarded pair if it hit, else the answer's
   ``rx_next_pn`` and ``rx_exh``; ``replay_en`` from the answer. The same ``rx_next`` and
   the answer's ``replay_win`` are the inputs of the PN recovery of an XPN receive frame
   (below).

The threshold compare (``exhaust`` = PN >= ``pn_thresh``, the event when *T* <
``pn_thresh``) is on 64 bits for both context kinds, so it works for XPN PNs above 2^32.

IV (the result's ``iv``, zero unless ``ST_OK`` and not bypass): a context without extended
packet numbers SCI || PN[31:0]; an XPN context (``ssci`` || PN[63:0]) XOR ``salt`` of the
answer's salt word, an XOR beside the check's control path. On XPN receive the sideband
PN[63:32] of a passing frame is zero, so the word is (SSCI || 0^32 || *x*) XOR salt, and the
XOR of the recovered PN[63:32] into bits [63:32] at the FIFO head completes it (XOR is
linear: no salt bit waits in the recovery).

The check result (``il_chk_t``: status, key (zero unless ``ST_OK`` and not bypass) and key
size from the answer, the IV, ``iv_pend``, slot, direction, bypass, *H*) goes to the token
generator through the check FIFO (``jice_fifo``, ``IL_CHK_DEPTH`` entries of flops,
first-word fall-through), which is bypassed when empty: ``chk_valid_o`` and ``chk_o`` show
the result in the answer's cycle *t* + 2, and a result not taken in that cycle is stored and
offered again, unchanged, from the FIFO. ``iv_pend`` is set for a receive frame of an XPN
context (not bypass, ``ctx_ok``): such a result is never bypassed; it is stored and
offered (``chk_valid_o``) only when the recovery's FIFO holds its PN[63:32], which is then
XORed into the IV and popped with it. The recovery and its FIFO are in frame order and a
result behind a waiting one waits too, so frames still start in arrival order; transmit
frames and frames of other contexts keep the bypass. Admission takes a check credit per
frame (``jice_credit``), returned when the token generator pops the entry, so the answer,
which has no backpressure, always finds room, and at most ``IL_CHK_DEPTH`` frames are
between their check and their pop, which sizes the recovery's FIFO.

Timing: the answer register, a 2:1 forwarding multiplexer, 64-bit compares and the status
priority, then the token generator's start decision; no add in the check. The 64-bit sums are
split into registered 32-bit halves: PN + 1 (``pn_inc``) adds the low half in the admission
cycle and the high half with its carry in the next; PN + ``replay_win`` (``rep_sum``, 65 bits)
adds the low half in the check cycle and the high half in the next. Both are needed only at
the verdict, dozens of cycles later. ``chk_valid_o`` depends on registers only (the FIFO's
valid and head, the recovery FIFO's valid, stage 2 and the answer's ``xpn``), not on the
check's compares.

PN recovery of XPN receive frames (``jice_stream_pnrec``; IEEE Std 802.1AE-2018, clause
10.6.2). The PN a receive frame of an XPN context is verified with is the one recovered from
the *LPN* of its context as it stands when the frame is checked in frame order, that is with
the next-PN updates of every earlier frame of the context applied, also of those still in
flight at the frame's context read. *LPN* = next PN - window, or 0 when the window is at or
above next PN; PN[63:32] = ``LPN[63:32]`` + (``LPN[31]`` AND NOT ``x[31]``), PN[31:0] = *x*
= the sideband PN[31:0].

The rule depends on *LPN* only through *K* = floor(*LPN* / 2^31): the recovered PN is the
one value with PN[31:0] = *x* in [*K* 2^31, *K* 2^31 + 2^32) (with ``LPN[31]`` clear the
interval is [``LPN[63:32]`` 2^32, (``LPN[63:32]`` + 1) 2^32); with it set the values with
``x[31]`` set lie in the block of ``LPN[63:32]`` and those with it clear in the next). The
unit recovers first from *N*, the frame's copy of next PN at its check (``rx_next`` above:
the answer, the RX log's forwarding and the two snoops, so every verdict made up to the
check cycle is in it). Next PN only rises, and the earlier frames of the context whose
verdicts are still to come can only raise it to their own ``pn_inc`` (their PN + 1,
saturating), each if it passes; so the final next PN, once they have their verdicts, is *N*
or the ``pn_inc`` of one of them. Let *P* be the PN recovered from *N* and *h* =
``P[63:31]`` (33 bits, and without the 32-bit wrap of PN[63:32] below). A later next PN
*N'* >= *N* gives a *K'* >= *K*, and its recovered PN is still *P* exactly when *P* lies in
[*K'* 2^31, *K'* 2^31 + 2^32), that is when *K'* <= *h*, that is when *N'* <
*T* = (*h* + 1) 2^31 + window (*N* itself is below *T*). Hence the exact rule:

* The frame's recovery from *N* is final unless an earlier frame *j* of its context, whose
  verdict was not yet taken in the check cycle, has ``pn_inc`` >= *T*, or has no final
  recovered PN yet (it waits itself). The unit compares the recovered PN *P_j* of each such
  frame with *T* - 1 (``pn_inc`` >= *T* is *P_j* >= *T* - 1, except that the saturated
  ``pn_inc`` of *P_j* = 2^64-1 is 2^64-1: the compare is dropped when *T* - 1 >= 2^64 - 1,
  where no 64-bit next PN reaches *T*).
* Otherwise the frame waits: its recovered PN is not used; once no frame ahead of it in
  arrival order (the frame table from its head) of the same context has a verdict pending,
  its copy of next PN, which every RX push of the context overwrote (below), is the final
  next PN, and the frame is recovered again from it. That second result is final: no
  earlier frame of the context can change next PN any more.

Such a wait needs an earlier frame in flight whose recovered PN is at or above *T* - 1,
which lies 2^31 - 1 + window above the start of the 2^31 block of the frame's own PN: the
earlier frame's PN in a later 2^31 block than the frame's, by more than the window, that is
PNs falling in arrival order across a multiple of 2^31. Frames whose PNs rise in arrival
order never wait, nor do frames of other contexts, transmit frames and frames after an
earlier frame that failed its check before the crypto or whose verdict was already taken;
no frame waits for any other reason.

The earlier frames (the wait mask) are taken in the check cycle *c*: every record of the
frame table that is checked (its ``chk_done`` is set, so it is ahead of the frame in arrival
order, as the check is in order), of the same context, a receive frame that is not bypassed,
passed its pre-crypto check, has RX_EXH clear in its copy, and whose verdict was not taken
before *c* nor in *c* (a verdict in *c* is in *N* through the s2 snoop; one in *c* + 1 or
later is not, so that frame stays in the mask). A frame released is gone from the table at
least three cycles after its verdict, so every record of the mask still holds its frame two
cycles later, when the compare is made (asserted).

=======  ==============================================================================
Cycle    Stage
=======  ==============================================================================
*c*      the inputs are registered (``rx_next`` is formed late in the check cycle, after
         the verdict's push decision, so no add follows it in that cycle) with the wait
         mask
*c* + 1  in parallel, registered: the 33-bit subtract ``rx_next[31:0]`` - window (its
         borrow gives ``LPN[63:32]`` = ``rx_next[63:32]`` - 1), ``rx_next[63:32]`` - 1,
         + 1 and + 2 (the last two with their carries), ``rx_next[63:32]`` = 0, *x* + 1
         and *x* + window (33 bits each), and the parts of *T* - 1 that depend on the
         window only: (window - 1)[30:0], *e* = 0, 1 or 2 for a window of 0, 1 to 2^31,
         above 2^31, and *s* = ``x[31]`` + *e* (2 bits)
*c* + 2  PN[63:32] by a 3:1 selection: ``rx_next[63:32]`` - 1 (borrow, no increment), + 1
         (increment, no borrow), else ``rx_next[63:32]`` (also when *LPN* saturates: a
         borrow with ``rx_next[63:32]`` zero, where ``LPN[31]`` counts as 0); *T* - 1 =
         {PN[63:32] + ``s[1]``, ``s[0]``, (window - 1)[30:0]} (65 bits) by the same
         selection from the four registered neighbours of ``rx_next[63:32]``; then the
         compare of *T* - 1 with the recovered PN of each record in the mask (the
         record's ``pn``, or for the frame one cycle ahead, in stage 3, its stage
         registers) and the OR: the wait flag. PN[63:32], the wait flag and the window
         are registered and pushed into the FIFO of recovered halves (``IL_CHK_DEPTH``
         entries, flops)
*c* + 3  without the wait flag: the FIFO head is at the check FIFO's head: the result is
         offered (the token generator can load J0 at the end of this cycle, three cycles
         later than a bypassed result); the high halves of PN + 1 and PN + window are
         added from the registered carries and written into the record with the
         recovered PN (``pn``, ``pn_inc``, ``rep_sum``, ``pn_max``; ``pn_pend``
         cleared). With the wait flag nothing is written (``pn_pend`` stays set) and the
         FIFO head is not offered
=======  ==============================================================================

Second recovery (a FIFO head with the wait flag; one at a time): in a cycle in which no
record ahead of the waiting frame (in the ring from the frame table's head to it) is a
frame of its context with a verdict pending (``cand`` of ``il_pnview_t``; a verdict taken
in cycle *v* clears it from *v* + 1, when the push of *v* is in the copies) and no check
enters stage *c*, the waiting frame enters stage *c* again with its record's ``rx_next``,
the window from its FIFO entry, *x* = the record's PN[31:0] and an empty mask. Three cycles
later its PN[63:32] is loaded into a register that the FIFO head is offered from, and its
record is written as above; the FIFO entry and the register are popped with the check
result. A later waiting frame starts its second recovery after that pop. Frames behind a
waiting frame keep going through the recovery (their FIFO entries queue behind it) and
through the compare, where a waiting or re-recovering earlier frame of the same context
(its ``pn_pend`` still set, or the wait flag in stage 3) makes them wait too.

No deadlock: a waiting frame waits only for frames ahead of it in arrival order. Their
check results were popped before its own (the check FIFO is in order), so the token
generator has issued all their tokens before it stopped at the waiting frame; the AES, the
route stage, GHASH, the tag unit, the output sequencer and the egress take them in order
and need nothing of a later frame; their verdicts are made in order at the egress head. So
those verdicts come, and the wait ends. The waiting frame keeps its frame record, its check
credit and its place in the check FIFO: only the frames behind it wait, at the token
generator (and, once the credits or records are used up, at admission). Cost: the waiting
frame starts its tokens about four cycles after the last of those verdicts instead of
three cycles after its check, about one frame latency (70 cycles and more at zonal-gateway)
later, and the frames behind it by as much.

``pn_inc`` of the recovered PN saturates at 2^64-1: the all-ones PN is the only one whose
increment carries out of 64 bits, and its ``pn_inc`` is all ones (an OR after the
high-half add, from an AND of the registered PN[63:32] and the low half's carry); the same
AND is ``pn_max``, which makes the frame's RX push set RX_EXH (below). The recovery adds no
cycle to transmit frames nor to frames of contexts without extended packet numbers; a
receive frame of an XPN context that does not wait starts its tokens three cycles later.
No add is wider than 32 bits and none is followed by a compare or a selection in its cycle:
the stage *c* + 2 compares follow only selections of registered sums (a 3:1 and a 4:1
multiplexer level, then a 65-bit magnitude compare per record and an OR of
``INLINE_FRAMES`` terms, then the FIFO's input register); the record's write enable after
the stage *c* + 3 add, a 2:1 choice, is the same as for ``pn_inc`` and ``rep_sum`` of other
frames; the second recovery's entry is a compare of context indices and ring positions, an
OR and a multiplexer of the waiting record's ``rx_next`` into the stage *c* registers.

Length. ``len_valid_i`` (with *L*) may come in the frame's admission cycle (a frame of one
beat). In the next cycle *L* - 16, *L* + 16 and *L* >= 16 are registered; then *N* (*L* on
transmit and bypass, *L* - 16 or 0 on receive), ``eg_len`` (*N*, plus 16 on transmit) and
min(*H*, *N*) are selected and registered; then ``fill`` = ``eg_len`` - min(*H*, *N*) is
written with ``len_done``. ``fill`` is used only by a frame that fails its check.

MACsec state: logs, forwarding and order
----------------------------------------

The context store holds the transmit PN and the receive next PN in the state word (:doc:`ctx`),
and with the receive next PN the RX_EXH bit; the unit changes them only through its update
port, which the context store carries out as a read-modify-write of that one field
(operation ``IL_PN``, below; an RX update writes the next PN and sets RX_EXH when it carries
it), so APB attribute writes to other fields are never lost. Wherever the unit carries a
receive next PN (the RX log entries and its lookup, the RX push, the snoops of the read
pipeline, the per-frame copies, the update register) it carries RX_EXH beside it, and every
selection takes the two from the same source. Between a frame's read and the word's write, other
frames of the same context may already be in flight; the logs and the per-frame copies keep every
frame's view current:

* Two logs (``jice_stream_log``, ``IL_LOG_DEPTH`` entries each, in age order): TX PN values
  and RX next-PN values. A push appends (ctx, value); when the youngest entry has the same
  context and has not yet been issued, the push replaces its value instead (coalescing: a
  run of frames of one context costs one write). Values of one context only rise (and an
  RX entry with ``exh`` is never followed by a push of its context: no frame advances next
  PN once RX_EXH is set), so the newest entry is the current value.
* Update master: when no write is in progress, the oldest unissued entry of a log is loaded
  into the update port register (``upd_*_o`` from flops; the entry is then issued and no
  push changes it); with both logs waiting, the log not served last goes first. One
  ``IL_PN`` at a time: the next entry is loaded after ``upd_done_i``. ``upd_done_i`` marks
  the issued entry written; an entry leaves the log two cycles after its write, so every
  read accepted before the write has made its lookup (lookups happen one cycle after
  acceptance) while the entry was there, and a read accepted after the write reads the new
  word.
* Lookup: the newest entry of the context (a compare per entry and a priority selection),
  registered.
* Per-frame copy (receive): ``rx_next`` and ``rx_exh`` of every recorded frame of the
  context whose check is done are overwritten by each RX push of that context (a frame's
  or a raise's) in the cycle of the push. Together
  with the lookup at the read and the snoop of the pushes in the two cycles of the read
  pipeline, a frame's copy always equals the value the state word will hold once every
  earlier update has been written.
* Transmit check-and-store is made at the check, in arrival order; a later frame of the
  context checks against the forwarded PN, so two frames of one context can never both pass
  with the same or a falling PN.
* Receive verdict at frame end, in order (the egress asks for the head frame only), one per
  two cycles at most, none while a raise holds the verdicts ("Receive next PN raise"). In
  the cycle the request is taken, from the record of the head frame and ``vd_status_i``:

  - bypass: ``ST_OK``, statistics bit IL_BYPASS;
  - a pre-check failure: that status, IL_DROP;
  - transmit: ``vd_status_i`` (``ST_OK``), IL_TX_FRAMES and, with ``exhaust``,
    IL_PN_EXHAUST;
  - receive: replay check passed = ``!replay_en`` or (``rx_exh`` clear and ``rep_sum`` >=
    ``rx_next``: a 65-bit compare; this equals PN >= max(next PN - window, 0), IEEE Std
    802.1AE-2018, clause 10.6, without a subtraction); failed: ``ST_REPLAY``, IL_REPLAY
    (ranks above the ICV result); so with RX_EXH set in the frame's copy and replay
    protection on the frame fails whatever its PN and window, and with replay protection
    off the replay check is not applied. Else ``vd_status_i``: ``ST_OK`` (IL_RX_FRAMES),
    any other status ``vd_status_i`` (IL_AUTH_FAIL: an ICV mismatch, or a receive frame of
    fewer than 16 bytes). With ``ST_OK``, ``rx_exh`` clear and PN >= ``rx_next`` (a 64-bit
    compare beside the first) the RX log gets (ctx, ``pn_inc``, ``exh`` = ``pn_max``) in
    the same cycle: next PN = PN + 1 on 64 bits, no modulo, so after PN 2^32-1 the next PN
    is 2^32 and every later 32-bit PN is a replay while replay protection is on. The push
    also updates the copies of the later frames of that context. For a receive frame of an
    XPN context PN, ``rep_sum`` and ``pn_inc`` are those of the recovered 64-bit PN
    (written into the record three cycles after its check, or after its second recovery,
    asserted before its verdict), and ``pn_inc`` saturates: PN 2^64-1 leaves next PN at
    2^64-1 and, through ``pn_max``, sets RX_EXH, so no later frame of the context passes
    the replay check (with any window) while replay protection is on. A frame with RX_EXH
    in its copy never pushes, so next PN no longer changes.

  ``vd_done_o``, ``vd_final_o`` and ``vd_stat_o`` are registered (next cycle).
* Full logs: admission reserves a TX log entry for each transmit frame (not bypass) until
  its check: ``chk_credit_o`` = a check credit is free and the TX log's entries plus the
  reservations are below ``IL_LOG_DEPTH`` (a 4-bit sum of two registers), so the check's
  push always finds room; the verdict of a receive frame that passed its check waits while
  the RX log is full (the egress holds the frame's last beat). The logs drain through the
  context store independently of the stream, so a full log only delays.

Drain answer: ``drain_busy_o`` (registered) is set while a frame whose read index is
``drain_ctx_i`` is admitted and not yet answered, or a recorded frame uses that context (not
bypass, index in range, from admission to release), or either log holds an entry of it (an
issued entry stays until two cycles after its write). The top level ORs it with the
scheduler's answer (:doc:`ctx`, "Drain interlock"). A zeroize therefore waits for the
context's pending PN writes as well as its frames, so no PN write lands on a zeroed word.
``idle_o`` of ``jice_stream_state`` (registered): no recorded frame, no read pending or in
the pipeline, both logs empty, no update in progress; the unit top adds the ingress not
inside a frame and the token generator not busy.

Receive next PN raise
---------------------

Key agreement software raises a receive SA's lowest acceptable PN while its frames flow
(IEEE Std 802.1AE-2018, the KaY's update of a receive SA's next PN). The register file's
CTX_CMD RAISE (:doc:`../registers`, "Receive next PN raise") hands the context *c* and the
64-bit value *W* to ``jice_stream_raise`` (``raise_valid_i``/``raise_ready_o``), which
makes next PN max(*N*, *W*), *N* being the next PN of *c* with every earlier update applied,
and puts the result into the RX update path as one more RX push. The push goes where a
frame's verdict push goes (the RX log with its coalescing, the snoops of the read pipeline,
the copies of the frame records) and reaches the state word by the RX log's ``IL_PN``
write, so every forwarding path carries it and no frame update can write a lower value
over it. RX_EXH is carried as 0 by a raise's push (an ``IL_PN`` never clears it), and a
raise of a context with RX_EXH set makes no push.

To know *N* exactly the raise reads the context through the unit's own context read port
and looks up the RX log one cycle later, as a frame does; to make its push the newest
update of the context it holds the verdicts from before its read until its push, so no
frame push falls between its lookup and its push. States (``raise_st_e`` of
``jice_stream_pkg``), one core cycle each unless it waits:

==========  ==================================================================================
State       Action
==========  ==================================================================================
RS_IDLE     ``raise_ready_o`` high; a request is registered (*c*, *W*)
RS_WAIT     waits while the hold flop of *c* is set (an install or zeroize of *c* in progress;
            the verdicts are not held); then RS_ARM
RS_ARM      verdicts held (``hold_o``) and no frame admitted (``adm_hold_o``); back to RS_WAIT
            if the hold flop of *c* is set; to RS_READ when the admission has no read request
            pending and the RX log is not full (``rx_full_i``, from a register; it cannot fill
            while the verdicts are held, so the push finds room)
RS_READ     ``rd_valid_o`` (a flop) with index *c* on the unit's read port until accepted;
            no admission in this state unless the read is accepted in this cycle. Cycle
            *a*: the read is accepted
RS_LOOK     *a* + 1: the logs' lookup context is *c*; the RX log's hit, value and RX_EXH are
            registered (no RX push can happen in this cycle: the verdicts are held)
RS_ANS      *a* + 2: the context answer is the raise's (``rsp_own_o``; the check stage does
            not see it and writes no H powers); *N* = the registered log value on a hit, else
            the answer's ``rx_next_pn``, and RX_EXH likewise; registered: ``up`` = RX_EXH
            clear and *W* > *N* (a 64-bit compare after a 2:1 selection), and the result
            ``up`` ? *W* : *N*
RS_PUSH     *a* + 3 = *P*: with ``up``, the RX push (*c*, *W*, RX_EXH 0), ``push_o`` from the
            state register and ``up``; ``raise_done_o`` and ``raise_next_o`` (the result) in
            the next cycle, from flops; back to RS_IDLE
==========  ==================================================================================

Why *N* is exact: a log entry leaves the log two cycles after its write, so the raise's
lookup in *a* + 1 finds every update not yet in the word the read returned (the same
guarantee as for a frame's read); the verdicts are held from RS_ARM to *P*, and frame
updates are made only at verdicts, so nothing is pushed between the lookup and *P*. The
last frame update before the hold (a verdict push in the cycle the raise enters RS_ARM,
the raise meeting a frame update) is in the log by RS_ARM and ordered before the raise.

Ordering against frames, for each path that can carry the raise to a frame of *c*:

* a frame whose check (context answer) is in *P*: the s2 snoop takes the raise's push
  into its copy (its read was accepted in *a* + 1, the cycle after the raise's);
* a frame whose read was accepted in *a* + 2 (lookup in *P*): the s1 snoop;
* a frame whose read is accepted later: the RX log lookup finds the raise's entry (or an
  entry that replaced it, higher), or, once it is written, the state word;
* a frame already checked and recorded in *P*: its copy is overwritten in *P* (the copies
  of the frame table), so its verdict, made after *P*, uses the raised value; its
  ``rx_raised`` flag is set (simulation check of the PN recovery, below).

A frame's verdict is never taken from RS_ARM to *P*, so each verdict is either before *P*
(without the raise) or after it (with it): this is the order of :doc:`../registers`,
"Receive next PN raise", "Which frames see a raise". A frame's good verdict after *P*
pushes only when its PN is at or above its copy of next PN, so a frame checked before *P*
with a lower PN never lowers the raised value. The PN recovery of an XPN receive frame is
made with the copy at its check (or at its second recovery, whose entry takes the record's
copy as it stands at the start of that cycle, so a raise pushed in that same cycle is not
in it): a raise after that does not change the frame's recovered PN, only its replay check.

Cost: per raise the verdicts wait five cycles (RS_ARM to *P*) and the admission one
(RS_ARM), longer while the RX log is full or an admission read waits for the port; the
register file sees the raise done seven core cycles after its request with nothing
waiting.
A raise comes once per MKPDU of a peer (about once per second), so no rate target is
affected. A raise that waits in RS_WAIT for an install or zeroize of *c* holds nothing.

Drain and idle: ``drain_hit_o`` from RS_ARM to *P* for the raise's context (the raise's
push, like a frame's, then stays in the RX log until written, which the log's drain match
covers); a raise waiting in RS_WAIT is not in the drain match, so an install or zeroize of
*c* that waits for its drain never waits for the raise. ``idle_o`` only in RS_IDLE; the
unit's idle includes it.

Token generation
----------------

The token generator works on one frame at a time, in order: it pops the head check result at
the frame's start, loads the key and IV registers, and issues the frame's tokens from the
items, one per cycle while ``il_tok_ready_i`` is high (the formatter's arbiter takes an inline
token whenever it has the credit and the spacing rule allows; :doc:`fmt`). Every token has
``comp.chan`` = ``CH_IL``, ``comp.slot`` = the frame's slot, ``comp.dir`` = the frame's
direction (encryption on transmit), the key size of the frame (``KS_128``, code 0, for frames
that issue no J0 or TEXT), and ``comp.first`` on the frame's first GHASH-bound token. J0 and
TEXT tokens carry the frame's key; every other token (AAD, LEN, TAG, NULL) carries a zero key,
so the output register never holds a key after the frame's last token.

Protected frame (check ``ST_OK``, not bypass):

=======  =================================================  =================================
Token    ``block`` (AES input)                              companion (``comp``)
=======  =================================================  =================================
J0       IV || 32'h0000_0001                                ``nbytes`` = 16 (ICV length)
AAD      unused (zero)                                      ``data`` = A block, ``nbytes``
TEXT     IV || ctr, ctr = 2, 3, ... (inc32)                 ``data`` = P (C) block, ``nbytes``
LEN      unused                                             ``data`` = [8 len(A)]_64 ||
                                                            [8 len(P)]_64; ``last`` on transmit
TAG      unused                                             ``data`` = the ICV, ``nbytes`` =
                                                            16; ``last`` (receive)
=======  =================================================  =================================

The items give AAD (``IT_A``) and TEXT (``IT_P``) one to one; after the item with ``fin`` the
generator issues LEN (from ``a_bytes``, ``p_bytes``, shifted by three) and on receive TAG
(from the ``IT_ICV`` item, which is the ``fin`` item). The counter is a 32-bit increment of
the low word (inc32, NIST SP 800-38D, section 6.2); a frame of ``IL_MAX_FRAME`` bytes needs
1,024 blocks, so the low word never wraps.

Other frames:

* Pre-check failure: AAD tokens for the header only (the A blocks that start below *H*,
  ``nbytes`` cut at *H* and ``data`` zeroed beyond it, so no byte after the header enters
  the token stream), every other item dropped (one per cycle) up to the ``fin`` item, then
  NULL with
  ``data[7:0]`` = the status, ``data[11:8]`` = ``PH_DISPATCH``, ``last``. No J0 and no TEXT:
  nothing is computed under the context's key and the frame's PN, so no ciphertext or tag of
  the frame leaves the engine.
* Bypass: an AAD token per item (the whole frame), then NULL with ``ST_OK``, ``PH_NONE``,
  ``last``. The GHASH sum of a NULL-ended job is discarded (the tag unit gives the NULL's
  status and a zero tag).
* Receive frame of fewer than 16 bytes (its ``IT_ICV`` item short): J0 was issued; instead of
  LEN and TAG the generator issues NULL with ``ST_AUTH_FAIL``, ``PH_NONE``, ``last``.

The NULL has ``comp.first`` when no GHASH-bound token of the frame was issued (a header of zero
bytes). The key and IV registers are loaded with the frame's key and IV at its start (zeros for
a frame that issues no J0) and with zeros when its last token is issued, so no key and no IV
(key material for an XPN context) stays in the unit after its frame. ``il_tok_o`` is a register
loaded only with a token; the next frame's J0 can follow the previous frame's last token in the
next cycle when its check result is there. A frame without J0 (bypass, pre-check failure)
spends one cycle popping its check result before its first token.

States: idle (pop the next check result; J0 in the same cycle for a protected frame), items
(one AAD, TEXT or drop per item; on receive the ``IT_ICV`` item gives LEN and stays at the
head), LEN (transmit, after the ``fin`` item, from its registered byte counts), TAG (receive,
pops the ICV item), NULL (bypass and pre-check failure, after the ``fin`` item). Timing: the
item skid's output register, the check FIFO head and the state decide the kind; the token
register loads in the cycle ``il_tok_ready_i`` (a function of the formatter's registers and
of ``il_tok_o``) allows it. The counter and the header count are registered increments.
Assertions: the handshakes, the token order per frame (J0 first, AAD before TEXT, TEXT before
LEN, TAG after LEN, ``last`` only on LEN, TAG or NULL, one NULL at most and never after LEN,
``first`` exactly on the first GHASH-bound token), the item's slot equal to the frame's, no
key in a check result that is not ``ST_OK``, zero key and IV registers while idle, and a zero
key and block on every token other than J0 and TEXT.

Egress re-pack, ICV and status
------------------------------

The egress takes the inline output sequencer's items (the frame's AAD and TEXT output
blocks, then its end record) for the head frame of the frame table, and packs their valid
bytes into beats. Because the route stage zeroes bytes beyond ``nbytes`` and A, P and ICV
are each counted from their own start, the egress needs only ``nbytes`` per item: byte *i*
of the egress frame is the next unused byte in item order.

* Egress queue: ``EQ`` = two beats plus 16 bytes (48 / 32), bytes beyond its fill level
  zero. An item is taken while at most ``EQ`` - 16 bytes are queued; its bytes are ORed in
  at the fill level left after this cycle's beat (a byte shifter; the fill level less a beat
  is kept in its own register, so no subtraction comes before the shifter). A beat leaves
  from the queue's head into the output register (``m_axis_*`` from flops, valid/ready, one
  beat per cycle); an item that reaches an empty queue gives its full beat in the same
  cycle, so a frame's first egress beat is valid the cycle after its first item. The queue
  holds one frame at a time: the next frame's items are taken from the cycle after the
  release.
* A full beat may leave when more bytes of the frame follow it: more than a beat queued; a
  transmit frame (not bypass) before its end record (the ICV, or the zero ICV, follows); or
  ``len_done`` and the bytes sent with this beat below ``eg_len`` (a compare of two
  registers: the bytes sent are counted one beat ahead).
* End record (taken like an item): ``vd_valid_o`` with its status from the next cycle until
  ``vd_done_i``. Transmit with a passed check: the 16 tag bytes of the end record (the ICV)
  are appended in the cycle the end record is taken. Receive and bypass: nothing. A
  pre-check failure: after the answer, ``fill`` zero bytes, up to 16 per cycle (on
  transmit the count includes the 16-byte zero ICV). When every byte is queued, the last
  beat leaves with ``tlast``, its ``tkeep`` and ``tuser`` = {context index,
  ``vd_final_i``}; it is loaded in the answer's cycle when nothing is left to append, so
  the last beat is valid three cycles after its end record was taken.
* A frame with no egress byte (receive, 16 bytes or fewer) leaves as one beat with
  ``tkeep`` zero and ``tlast``.
* ``release_o`` and ``il_stat_inc_o`` (= ``vd_stat_i``) pulse in the cycle after the last
  beat's handshake; the frame table frees the slot.
* Assertions: the item's slot equals the head frame's; data items only before the end
  record; the ICV of 16 bytes; the frame's bytes sent equal ``eg_len``; ``tkeep`` shape;
  ``tuser`` zero before the last beat; handshakes of ``il_out``, ``m_axis`` and the verdict.

Frames that fail on receive (``AUTH_FAIL``, ``REPLAY``) have already sent their decrypted
payload when the verdict is known; only the last beat carries the failure, as the
requirement states. The MAC must discard such a frame.

Key material
------------

The key of a context, and for an XPN context its SSCI, salt and every IV or counter block
formed from them, are key material. The unit's registers that hold a copy, and when each is
cleared:

========================  ====================================  ============================
Register (module)         Holds                                 Cleared
========================  ====================================  ============================
check FIFO                key and IV of checked frames          each word as it is popped
(``jice_stream_check``)                                         (``CLEAR_ON_POP``)
key register              the frame's key                       at the frame's last token
(``jice_stream_tok``)
IV register               the frame's IV: (SSCI || PN) XOR      at the frame's last token
(``jice_stream_tok``)     salt on an XPN context
token register            the last token's key and block (J0    the frame's last token (LEN,
(``jice_stream_tok``)     or counter block)                     TAG or NULL) has a zero key
                                                                and block
========================  ====================================  ============================

The check result of a frame that is not ``ST_OK`` (or is bypassed) carries a zero key and a
zero IV, and the PN recovery holds only PN values and the window (no salt bit: the salt is
XORed in at the check and the recovered PN[63:32] at the FIFO head). The salt and SSCI reach
the unit only on the context store's answer register (``ctx_rsp_i.salt``), which the store
clears (:doc:`ctx`). These clearings at last use are the unit's part of a zeroize: a zeroize
of a context waits for the unit's drain answer, which covers every frame of the context
from admission to release, so when it writes zeros no register above holds a value of that
context; zeroize-all drains every context. The zeroize remanence test scans the look-aside
structures; these four rest on their assertions (``jice_stream_tok``: zero key and IV
registers while idle, zero key and block on the frame's last token) and on the FIFO's clear.

Worked example
--------------

IEEE Std 802.1AE-2018, annex C, the 60-octet frame with confidentiality protection and
GCM-AES-128 (the reference model's self-test uses it): transmit, mode 2, *H* = 28 (DA, SA,
SecTAG with SCI), *L* = 76 (header and 48 bytes of secure data), zonal-gateway (16-byte
beats).

* Ingress: 5 beats; the last has ``tkeep`` = 16'h0fff (lanes 0..11, frame bytes 64..75).
* Split items: A blocks [0, 16) and [16, 28) (``nbytes`` 16, 12); P blocks [28, 44),
  [44, 60), [60, 76), the last with ``fin``, ``a_bytes`` = 28, ``p_bytes`` = 48.
* Tokens: J0 (block = SCI 12153524c0895e81 || PN b2c28465 || 00000001), AAD, AAD, TEXT with
  counters 2, 3, 4 in the low word, LEN = 00000000000000e0 || 0000000000000180 (224 and
  384 bits): 7 tokens for 5 beats.
* Egress, 92 bytes in 6 beats: beat 1 = A bytes 16..27 and C bytes 0..3; beat 4 = C bytes
  36..47 and ICV bytes 0..3; beat 5 = ICV bytes 4..15 with ``tkeep`` = 16'h0fff, ``tlast``,
  ``tuser`` = {context, ``ST_OK``}. The ICV is the annex's 4f8d55e7d3f06fd5a13c0c29b9d5b880.
* Receive of the egress frame: *L* = 92, *N* = 76; the split holds the last 16 bytes back
  and gives them as the ``IT_ICV`` item; tokens J0, AAD, AAD, TEXT x 3, LEN, TAG; egress
  76 bytes in 5 beats (the last 12 bytes), status ``ST_OK``.

Buffering
---------

==============================  ===========================  ================================
Buffer                          Size                         Bounds
==============================  ===========================  ================================
ingress register                one beat (``jice_skid``)     the stream handshake
split item skid                 two items (``jice_skid``)    the token generator's ready
split byte queue                4 blocks of 16 bytes         block being formed, ICV
                                                             hold-back, one beat, alignment
frames in flight                ``INLINE_FRAMES`` (8 / 4)    admission to the last egress beat
check FIFO                      ``IL_CHK_DEPTH`` = 2         key and check result ahead of the
                                                             token generator
context read pipeline           2 stages                     fixed by the context store
PN recovery and its FIFO        3 stages, ``IL_CHK_DEPTH``   recovered PN[63:32] of XPN
                                entries                      receive frames, wait flag and
                                                             window (check credits)
TX and RX PN logs               ``IL_LOG_DEPTH`` = 4 each    pending and recent PN writes
inline output buffer            ``IL_OBUF_DEPTH`` (64 / 16)  formatter credits (:doc:`fmt`)
egress queue                    two beats plus 16 bytes      the egress handshake
==============================  ===========================  ================================

The frame table and the logs are flops (at most 8 x 327 bits and 2 x 4 x 77 bits), as are the
PN recovery's three stages with the second recovery's register (about 650 bits) and its FIFO
of recovered PN[63:32] with the wait flag and the window (``IL_CHK_DEPTH`` x 68 bits at
zonal-gateway); the only RAM the inline path uses is the inline output buffer of
:doc:`route`.

Throughput: one ingress beat per cycle while tokens flow, less the frame's own J0, LEN and
TAG tokens and the extra items of the split (the A/P boundary and the ICV, absorbed by its
queue): a transmit frame with a 1,500-byte payload (1,530 bytes with SecTAG and SCI) needs
98 tokens for 96 beats at 128 bits. On ``m_axis`` a transmit frame's last beat waits for
its tag (the end record, about nine cycles after the last TEXT token reached GHASH), and
the next frame's beats follow it, so back-to-back 1,518-byte frames run at about 96 beats
per 104 cycles: measured 0.925 egress beats per cycle against the target of 0.92, and
64-byte frames at 10.12 cycles per frame against 13 (``make test TESTS='^top_il_perf$'
CONFIG=zonal-gateway``). Short
frames are limited by ``INLINE_FRAMES`` over the first-beat-to-last-beat time (about 8
frames per 75 cycles at zonal-gateway). The iterative AES of body-controller limits the
inline channel to its cipher rate (4 blocks per 4*Nr cycles), which the look-aside channel
shares at lower priority.

Latency budget
--------------

Zonal-gateway, transmit, AES-256, egress ready, formatter credits available. Cycle 0 is the
handshake of the frame's first ingress beat.

=====  ===========================================================================  =======
Cycle  Event                                                                        Stage
=====  ===========================================================================  =======
0      first beat accepted                                                          ingress
1      beat in the ingress register; admission; read request register loads         admit
2      context read accepted (``ctx_rd_valid_o``), RAM read                         ctx
3      RAM output register; forwarding lookup                                       ctx
4      answer; check (the check FIFO is bypassed when empty); J0 (IV || 1)          check
       and key loaded into ``il_tok_o`` (the split's first A item is on ``item_o``
       from cycle 3)
5      J0 on ``il_tok``, taken into the formatter's output register; AAD block 0    fmt
       loaded into ``il_tok_o``
6, 7   J0, then AAD block 0 accepted by the AES                                     AES
64     AAD block 0 at the AES output (57 cycles)                                    AES
65     route stage register: output-buffer write                                    route
67     inline output sequencer output (:doc:`route`: *t* + 2), taken by the egress  outseq
68     first egress beat valid (egress register; an item reaching the empty egress  egress
       queue gives its beat in the same cycle)
=====  ===========================================================================  =======

First ingress beat to first egress beat: 68 cycles against the requirement's 72 (measured:
68 cycles, ``make test TESTS='^top_il_perf$' CONFIG=zonal-gateway``). The bound is for
frames of at least one beat (16 bytes); a shorter frame's first egress beat carries ICV
bytes and leaves with the tag. One more
cycle each when the context store's port is granted to an internal operation in cycle 2
(:doc:`ctx`, one cycle at most: an attribute access or a PN update of the inline unit) or
the spacing rule holds the frame's first GHASH-bound token for a FILL (back-to-back tiny
frames): 70 at worst, with nothing else waiting. On receive the
split's ICV hold-back puts the first A item on ``item_o`` in cycle 4 instead of 3, still
before the check result, so the tokens start as on transmit; the egress's wait for a second
item before a full beat may leave adds about a cycle; the requirement sets no receive
target. A transmit frame of an XPN context has the same budget (its IV is an XOR in the
check cycle). A receive frame of an XPN context waits for its recovered PN: its J0 is loaded
into ``il_tok_o`` in cycle 7 instead of 4, so its first egress beat is about three cycles
later (about 72 by this count, from the stage latencies; not measured by a make target). A
frame that waits for the verdicts of earlier frames of its context (rare, "Check stage and
frame table") starts about four cycles after the last of them instead.

ICV after the last payload beat (transmit). *T*: the frame's last TEXT token in the route
stage register (the GHASH input). The last TEXT output is at the egress input at *T* + 2.
The tag result reaches the output sequencer at *T* + 7 to *T* + 9 (``MUL_STAGES`` = 2,
:doc:`tag`, "Latency"), its end record is on the sequencer's output one cycle later; the egress
takes it with its tag (the ICV is queued), the verdict request register adds one, the
verdict answer one and the egress register one: the last beat is valid three cycles after
the end record, at *T* + 11 to *T* + 13, and a full beat holding the ICV's first bytes can
leave a cycle earlier. Counted from the cycle the egress takes the frame's last TEXT item
(its last payload bytes) to the cycle the beat with the ICV's last byte is valid on
``m_axis``: at most 12 cycles against the requirement's 16, from the units' documented
latencies. ``make test TESTS='^top_il_perf$' CONFIG=zonal-gateway`` measured at most 7
cycles from the last payload beat to the ICV's last byte (the test's own measure, described
with it).

Context store and formatter: what they must add
-----------------------------------------------

``jice_ctx`` (:doc:`ctx`, :doc:`../interfaces`):

.. code-block:: systemverilog

     // inline unit context reads: strict priority over the formatter's reads
     input  logic                         il_rd_valid_i,
     output logic                         il_rd_ready_o,
     input  logic [jice_pkg::CTX_W-1:0]   il_rd_idx_i,
     output logic                         il_rsp_valid_o,   // data on rd_rsp_o
     // inline unit PN updates: read-modify-write of one state field
     input  logic                         il_upd_valid_i,
     output logic                         il_upd_ready_o,
     input  logic [jice_pkg::CTX_W-1:0]   il_upd_idx_i,
     input  logic                         il_upd_rx_i,      // 0 tx_pn, 1 rx_next_pn
     input  logic [jice_pkg::PN_W-1:0]    il_upd_pn_i,
     input  logic                         il_upd_exh_i,     // rx_next_pn: set rx_exh
     output logic                         il_upd_done_o     // pulse in the write's cycle

* Reads: ``il_rd_ready_o`` = ``!int_gnt_q``; ``rd_ready_o`` = ``!int_gnt_q &&
  !il_rd_valid_i`` (the formatter's read waits one cycle for an inline read; inline reads
  come at most one per frame, so at most every other cycle). The internal sequencer's grant
  rule counts an inline request like a formatter request. An inline read has the formatter
  read's pipeline: accepted in *t*, answer in *t* + 2 on the shared ``rd_rsp_o`` register
  with ``il_rsp_valid_o`` instead of ``rd_rsp_valid_o`` (a one-bit requester flag through
  the read pipeline). At most one answer per cycle, so the GHASH H-power write below never
  meets the formatter's.
* Updates: a new internal operation ``IL_PN``: read the state word; write it with
  ``tx_pn`` (``il_upd_rx_i`` = 0) or ``rx_next_pn`` (1) replaced by ``il_upd_pn_i``, and
  with ``rx_next_pn`` also ``rx_exh`` set when ``il_upd_exh_i`` is (never cleared by an
  ``IL_PN``; install and zeroize clear it, an attribute write keeps it);
  ``il_upd_done_o`` in the write's cycle. Priority of operations: key commands, then
  ``IL_PN``, then attribute accesses. ``il_upd_ready_o`` while the sequencer can take the
  operation. An ``IL_PN`` may run during a drain wait (the drain wait issues no operation),
  which the drain interlock needs (a zeroize waits for the context's pending PN writes).
* The assertion "no formatter read of a context after its drain and before the end of its
  install or zeroize" covers inline reads too (admission waits on the hold flop of the read
  index, so it holds).
* The limitation "the inline unit has no port to store the transmit PN or the receive
  replay state" of :doc:`ctx` is removed by these ports.

``jice_fmt``: no change. The inline channel stays the pass-through of :doc:`fmt`
("Inline channel"): complete tokens from this unit, the formatter adds the inline credit
check and the spacing rule. The formatter's order assertions apply to the look-aside channel
only; an inline job may be AAD tokens ended by a NULL (no J0), which GHASH and the tag unit
accept (:doc:`ghash`: a job's tokens may end early with a NULL; :doc:`tag`: a NULL-ended job
may have no E(K,J0)).

``jice_top`` (as built): ``u_stream`` (``jice_stream``) on the core reset, with the
configuration's ``STRM_DATA_W``, ``NUM_CTX``, ``JOB_SLOTS``, ``INLINE_FRAMES`` and key-size
mask; the AXI4-Stream ingress and egress ports go straight to it; ``il_enable`` from the
register file, ``pn_evt_*`` and ``il_stat_inc`` to it; the inline output sequencer's
``out_*`` to ``il_out_*``; the context store's inline read and PN update ports
(``il_rd_*``, ``il_rsp_valid_o`` with the shared answer register ``ctx_rsp``, ``il_upd_*``);
the interlock flops and ``drain_ctx`` to it, and the context store's ``drain_busy_i`` = the
scheduler's answer OR the unit's (both registered); the engine's idle (``STATUS.IDLE``) =
no key command, every queue idle and the unit's ``idle_o``. The GHASH job-slot H-power
write: ``hp_we`` = formatter OR unit, ``hp_slot`` = the unit's slot when its write is set,
else the formatter's, ``hp_data`` = the formatter's ``hp_data_o``, which is the answer
register's ``hpow`` (both writers are answers of that one register). Assertions: the two
writes never coincide; an inline write's data equals ``ctx_rsp.hpow``.

Errors and special frames
-------------------------

=============================  ==============================================================
Case                           Behavior
=============================  ==============================================================
context index >= ``NUM_CTX``   ``CTX_INVALID`` (an index out of range reads context 0; the
or context not valid           answer only fills the H-power entry); header kept, rest
                               zeroed; IL_DROP
policy or key size             ``POLICY_DENIED``; zeroed as above; IL_DROP
transmit PN not above the      ``PN_INVALID``; zeroed; no PN stored; IL_DROP
last transmitted PN
receive replay                 ``REPLAY``; decrypted payload already sent; next PN unchanged;
                               IL_REPLAY; with RX_EXH set (XPN context after a good frame
                               with PN 2^64-1) and replay protection on, every receive frame
                               of the context
receive ICV mismatch           ``AUTH_FAIL``; decrypted payload already sent; next PN
                               unchanged; IL_AUTH_FAIL
receive frame of fewer than    ``AUTH_FAIL`` (or ``REPLAY``); no payload
16 bytes
context held (install or       the frame waits at admission; the ingress stalls
zeroize pending)
INLINE_EN cleared              frames in progress finish; no new frame is taken
stream protocol violation      asserted (``tkeep`` shape, frame length); not otherwise
                               detected
reset                          frames in flight are lost; ``s_axis_tready_o`` and
                               ``m_axis_tvalid_o`` low until reset is released
=============================  ==============================================================

Software must change ``CTX_TX_PN`` or ``CTX_RX_PN`` of a context by a CTX_CMD WRITE only while
none of its frames is in flight (for instance with INLINE_EN cleared and STATUS.IDLE set): a
frame in flight writes its own value later. A raise of the receive next PN (CTX_CMD RAISE,
"Receive next PN raise") is made with frames in flight. The SCI of the context must be the
SCI the frames' SecTAGs carry (or imply); the unit does not parse the SecTAG.

Assertions
----------

* Handshakes (``JICE_ASSERT_HS``): ``s_axis``, ``m_axis``, the internal beat, item and check
  paths, ``ctx_rd``, ``upd``, ``il_tok``, ``il_out``.
* Ingress stream rules (above); reserved sideband bits are not checked.
* Context answer only when the read pipeline's stage 2 is valid, and never without it; one
  read per admitted frame.
* Frames in flight at most ``INLINE_FRAMES``; slot pointers in range; a slot not reused while
  recorded; the check FIFO never overflows (credits); the logs never overflow; at most one
  ``IL_PN`` outstanding.
* Token order per inline frame: J0 (if any) first, AAD before TEXT, TEXT before LEN, TAG after
  LEN, ``last`` on the frame's final token only, one NULL at most and never with LEN; token
  slot in ``JOB_SLOTS .. JOB_SLOTS+INLINE_FRAMES-1``; ``chan`` = ``CH_IL``.
* Transmit check-and-store: a stored PN is above the forwarded last PN of its context.
* PN rules and IV by context kind: the IV of a passing frame of a context without extended
  packet numbers is SCI || PN[31:0], that of an XPN context (SSCI || PN) XOR salt, and zero
  for a frame that does not pass; an XPN receive frame with a sideband PN[63:32] set fails
  with ``PN_INVALID`` (or ``POLICY_DENIED``, ranked above); an XPN transmit frame with a
  nonzero PN above the last transmitted PN passes (no 32-bit limit).
* PN recovery (``jice_stream_pnrec``, simulation copies of its inputs): the recovered PN[63:32]
  equals ``LPN[63:32]`` + (``LPN[31]`` AND NOT ``x[31]``) computed on 64 bits; ``pn_inc``
  equals PN + 1, or 2^64-1 for PN 2^64-1 (saturation); ``pn_max`` is set exactly for PN
  2^64-1; ``rep_sum`` equals PN + window on 65 bits; its FIFO never overflows; the two
  non-default selections, the sources of stage *c* (check or second recovery) and the
  selection of *T* - 1 are one-hot.
* The wait (``jice_stream_pnrec``): the wait mask holds only records ahead of the frame in
  arrival order (ring order from the frame table's head) that are still recorded and
  checked when the compare is made; the wait flag in simulation, independently of the
  threshold: for every record of the mask with a final recovered PN, the PN recovered from
  that record's ``pn_inc`` as next PN (the formula on 64 bits) is the frame's PN when the
  frame does not wait, and for at least one it differs (or one has no final PN) when it
  waits; a second recovery starts only for the waiting FIFO head, only when no record ahead
  of it of its context may still raise next PN, never while another runs, and its result
  carries the head's frame index; a FIFO head with the wait flag is never offered before
  its second result; one second recovery at a time.
* Frame order through the recovery: a recovered PN[63:32] is popped with the check result of
  its own frame (the frame index it carries), is waiting only while the check FIFO holds a
  result, and never with a bypassed result; the final recovered record is written before
  the frame's verdict; at the verdict of a receive frame of an XPN context that passed its
  check, its PN equals the formula applied to *x*, the window and the frame's copy of next
  PN at that time, which is the final next PN of the earlier frames (simulation copies:
  exactness of the recovery), unless a raise overwrote the frame's copy after its check
  (``rx_raised``: the recovery then predates the raised value by the rule above).
* RX_EXH: an RX push carries ``exh`` exactly when the frame's PN is 2^64-1 (then its
  ``pn_inc`` is 2^64-1); a frame whose copy has RX_EXH set never pushes, and with replay
  protection on fails with ``ST_REPLAY``; an RX_EXH bit in the answer is in the frame's
  copy (no forwarding path loses it); log coalescing never clears ``exh``; the TX log and
  a TX update never carry it; in the context store an IL_PN of ``rx_next_pn`` writes
  ``rx_exh`` = old OR ``il_upd_exh_i``, an attribute write keeps it and an install clears
  it.
* Raise (``jice_stream_raise``): the request handshake (``JICE_ASSERT_HS``, context and
  value stable until taken) and the read handshake; its read starts only with the context's
  hold flop clear and no admission read pending, and never at the same time as one; its
  answer comes in RS_ANS with its index, and the check stage sees no answer then; the check
  stage's stage 1 is empty in RS_LOOK (the lookup port is the raise's); no frame push in
  RS_LOOK, RS_ANS and RS_PUSH; its push has room in the RX log, carries RX_EXH 0, is above
  the *N* it read (next PN never falls) and is never made with RX_EXH set; a raise's and
  a frame's push never coincide (``jice_stream_verdict``); no verdict is taken while
  ``raise_hold_i`` is set.
* Egress: items belong to the head frame; ``tuser`` zero except on the last beat.
* Every module carries the assertion macros of ``rtl/common/jice_assert.svh``.

Tests
-----

The test plan's section "Use case 2: inline frame protection" lists the features; the unit
has these top-level tests (expected values from ``jice_macsec_ref`` and the independent
vectors, never from the design):

* ``top_il_scapy``: every frame of ``dv/tests/cases/macsec_vectors.txt`` (generated by
  ``dv/tests/gen_macsec.py`` with scapy's MACsec layer: both directions, integrity only,
  confidentiality with offsets 0, 30 and 50, AES-128, -192 and -256, 2 to 1,502 bytes of
  secure data, forged and replayed frames, transmit PN cases) driven through the port with
  the contexts installed over the key-load port and their attributes set over APB; the
  egress frame, status word, context state (APB read-back) and statistics compared with the
  file and with the model (at body-controller the AES-192 frames are predicted by the model
  as ``POLICY_DENIED``).
* ``top_il_random``: random frames (lengths around block and beat boundaries, every mode,
  offsets 0 to 64, both directions, all configured key sizes, tiny frames) with ingress
  gaps, egress backpressure and look-aside traffic running; checks strict priority (frame
  latency unaffected by a 4 KiB look-aside job) and arrival order.
* ``top_il_state``: back-to-back frames of one context (TX and RX forwarding through the
  read pipeline, the logs and the copies; coalescing), PN equal, below and above the last
  transmitted PN, threshold reached and crossed (PN_EVT and its interrupt), replay window
  edges, replay protection off, PN 2^32-1, a full log.
* ``top_il_errors``: invalid and out-of-range contexts, every policy bit, unsupported key
  sizes, runt receive frames; zeroed egress; statistics registers.
* ``top_il_keys``: install and zeroize of a context under inline traffic (frames wait at
  admission, the drain covers pending PN writes), zeroize-all.
* ``top_il_perf``: zonal-gateway, AES-256 transmit: first ingress beat to first egress beat
  (target 72) and last payload beat to ICV (target 16), measured in cycles and checked against
  the requirement's figures.
* ``top_il_reset``: core reset and INLINE_EN cleared with frames in flight.
* ``top_il_xpn`` and ``top_il_xpn_state``: frames of XPN contexts (scapy's XPN vectors;
  the packet-number state across 2^32 and 2^31 boundaries, replay, exhaustion, installs).
* ``top_il_xpn_inflight``: XPN receive PN recovery in frame order with the frame that moves
  LPN across a multiple of 2^31 still in flight (back to back, gaps, long and short frames,
  frames of other contexts between, a forged first frame, replay protection on and off).
* ``top_il_pn_raise``: raises of a receive context's next PN over APB (CTX_CMD RAISE) while
  its frames flow, for contexts with 32-bit PNs and XPN contexts: raised above, equal to and
  below the current next PN, with RX_EXH set, back to back with frames of the context and
  of other contexts, while the RX log is full and while an install of the context is
  pending; each verdict predicted by the model with the order of :doc:`../registers`,
  "Which frames see a raise", and CTX_RX_PN after the raise, the statistics and the state
  word compared with the model.
* ``top_il_xpn_limit``: RX_EXH (receive PN 2^64-1, then REPLAY whatever the window,
  CTX_STATUS[7], cleared by install and zeroize, kept over an RX_PN write) and transmit at
  2^64-1.

Cover points: every mode and direction per key size; offsets 0, 30, 50 and a secure data
shorter than the offset; each residue of the frame length modulo the beat width and of A and
P modulo 16; a forwarding hit on each log and in the read pipeline; a coalesced push; a full
log; a held context at admission; egress backpressure on the last beat; a zero-byte egress
frame; an XPN transmit frame (``jice_stream_check.xpn_tx_c``) and one with a PN above 2^32-1
(``xpn_tx_hi_c``); an XPN receive frame whose PN[63:32] is recovered as ``LPN[63:32]`` + 1
(``jice_stream_pnrec.c_hi_up``) and one recovered as ``LPN[63:32]`` with ``LPN[31]`` set
(``c_hi_same``); an XPN transmit frame checked against a last transmitted PN of 2^64-1
(``xpn_tx_exhaust_c``). The RTL also covers a saturated *LPN* (``c_lpn_sat``), a borrow
into ``LPN[63:32]`` (``c_lpn_borrow``) and the saturated next PN (``c_inc_sat``).

Each receive next-PN forwarding path has its own cover point: the RX log lookup hit
registered at *t* + 1 without an RX push of the frame's context in that cycle
(``jice_stream_check.rx_look_c``); an RX push of the frame's context in *t* + 1, the s1
snoop (``jice_stream_check.rx_snoop1_c``); an RX push of the frame's context in the check
cycle *t* + 2, the s2 snoop (``jice_stream_check.rx_snoop_c``); an RX push while a later
frame is recorded, updating the copies (``jice_stream_ftab.rx_copy_c``). ``rx_fwd_c`` (the
registered hit of either s1 source) stays. The wait and the exhaustion: an XPN receive
frame that waits for the verdicts of earlier frames of its context
(``jice_stream_pnrec.rec_wait_c``) and its second recovery (``jice_stream_pnrec.rec_retry_c``);
an RX push that sets RX_EXH (``jice_stream_verdict.rx_exh_set_c``); a receive frame
refused because RX_EXH is set (``jice_stream_verdict.rx_exh_c``); ``top_il_xpn_inflight``
reaches the first two and ``top_il_xpn_limit`` the last two (``dv/coverage/cover_points.txt``).

The raise has these cover points: a raise that raises next PN (``jice_stream_raise.c_raise_up``),
one with *W* at or below next PN (``c_raise_keep``) and one on a context with RX_EXH set
(``c_raise_exh``); *N* from the RX log (``c_raise_look``) and from the state word
(``c_raise_store``); a raise that waits for its context's hold (``c_raise_held``) and one
that waits in RS_ARM for room in the RX log (``c_raise_full``); a raise meeting a frame
update in the same cycle: a frame's RX push of the raise's context in the cycle the raise
enters RS_ARM (``c_raise_meet``); a verdict request held back by a raise
(``jice_stream_verdict.c_raise_hold``). Each forwarding path of a raise to a frame: the
s2 snoop (``jice_stream_check.c_raise_snoop2``), the s1 snoop (``c_raise_snoop1``), the
RX log lookup of a frame returning the raise's value (``c_raise_look``), the copy of a
checked frame overwritten (``jice_stream_ftab.c_raise_copy``); and a frame whose copy was
raised after its check failing with REPLAY (``jice_stream_verdict.c_raise_replay``).

Limitations
-----------

* A context without extended packet numbers has 32-bit PNs in the 64-bit fields. A received
  PN of 2^32-1 sets next PN to 2^32, which exhausts the SA: with replay protection on every
  later frame is a replay, with it off frames still pass and next PN stays at 2^32. IEEE Std
  802.1AE requires the SA to be replaced before its PN is exhausted; the PN threshold event
  exists to prompt that on transmit.
* A context with extended packet numbers (GCM-AES-XPN) has 64-bit PNs. Transmit is exhausted
  after PN 2^64-1 (every later frame ``PN_INVALID``); receive is exhausted after a good
  frame with PN 2^64-1 (RX_EXH: with replay protection on every later frame ``REPLAY``;
  with it off frames are still verified by their ICV and next PN stays 2^64-1). Only a new
  install clears RX_EXH (:doc:`../formats`).
* XPN receive: a frame whose PN could be changed by the verdicts of earlier frames of its
  context still in flight (an earlier frame's recovered PN at or above *T* - 1, "Check stage
  and frame table") waits for those verdicts and is recovered again: it starts its tokens
  about one frame latency later, and the frames behind it wait with it at the token
  generator. The compare is exact: a frame waits only when a pending earlier frame, by
  passing, would change its recovered PN (or has no final PN yet itself).
* XPN receive: the recovered PN[63:32] is a 32-bit sum, so with next PN near 2^64 and an
  ``LPN[63:32]`` of 2^32-1 that the rule increments, it wraps to 0 (a PN below next PN, which
  fails the replay check with replay protection on). A receive frame of an XPN context
  starts its tokens three cycles after its check result.
* The unit does not parse the SecTAG: AAD_LEN, PN and the mode come from the sideband, the
  SCI from the context.
* A held context stalls the whole port until its install or zeroize ends (zeroize-all: about
  2,269 cycles at zonal-gateway, :doc:`ctx`).
* A failed receive frame's payload leaves before its verdict; the MAC discards it on the
  status of the last beat.
* A raise holds the verdicts for five cycles and the admission for one; a frame checked
  before a raise keeps its recovered PN (XPN) and is checked for replay against the raised
  value. Which frames in flight a raise reaches is not visible at the ports beyond the
  bounds of :doc:`../registers`, "Which frames see a raise".
