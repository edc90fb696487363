Unit interfaces
===============

This section fixes the ports between the units of ``jice_top``. Types are those of
``jice_pkg``; every valid/ready pair follows the AXI rule (the payload is held stable while
valid is high and ready low; valid never waits for ready). A port without a ready has no
backpressure: its consumer takes every beat. All units are in the core clock domain
(``clk_i``, ``rst_ni``) except the APB side of the register file.

The section "Next release: chain unit, key import and algorithms" is built in RTL for key
import and AES-CMAC, and for AES-XTS with ``XTS_EN`` (zonal-gateway). The other sections
describe the built ports.

.. contents::
   :local:

Unit map and data flow
----------------------

.. code-block:: text

   regs  --q_cfg/flush-->  sched  --drd_req-->  rdma  --AR/R--> AXI
   sched --job (rd)-->  rdma  --fld items-->  fmt
   sched --job (fmt)--> fmt   --ctx req-->  ctx  --ctx rsp--> fmt
   sched --job (wr)-->  wdma  <--dst segs--  rdma
   fmt   --tokens-->  AES  -->  route  --> ghash --> tag --> outseq(LA) --> wdma --AW/W/B--> AXI
   route --obuf writes--> outseq(LA), outseq(IL)     route --E(K,J0), exp tag--> tag
   route --H--> ctx (H-power unit)   ctx --mul side port--> ghash   ctx --HKEY req--> fmt
   wdma  --job done-->  sched  --cpl write req--> wdma --cpl B--> sched --events--> regs

Job slots and the abort vector
------------------------------

A look-aside job is bound to a job slot ``0 .. JOB_SLOTS-1`` at dispatch and keeps it until
the write DMA has reported it done (after every B response of its data and tag writes) and
``sched`` has read the slot's fields into the completion record; the completion write and its
B response then need no slot. Inline frames use slots ``JOB_SLOTS ..
JOB_SLOTS+INLINE_FRAMES-1``. A slot identifies the job in every unit.

``sched`` drives ``abort_slot[MAX_SLOTS]`` (level): bit *s* is set while the job in slot *s*
is being flushed. The read DMA treats it like a read error of that job (no further reads,
remaining beats discarded, one error item with ``ST_ABORTED`` ends the job's field stream if
the stream has not ended yet); the formatter, when it sees the bit for the job it is
formatting, ends the job with a NULL token carrying ``ST_ABORTED`` and discards the job's
remaining field items. Once set for a job, the bit stays set until the slot is released.

Dispatch rule: every dispatched job enters, in dispatch order, the three dispatch FIFOs of
``sched`` (towards ``rdma``, ``fmt`` and ``wdma``). A job whose ``status`` is not ``ST_OK``
at dispatch (malformed descriptor, invalid context) has no field items and no destination
segments: ``rdma`` drops it at once, ``fmt`` issues one NULL token for it, ``wdma`` writes
no data for it and waits for its end record.

Queue scheduler: ``jice_sched``
-------------------------------

.. code-block:: systemverilog

   module jice_sched #(
     parameter int unsigned NUM_QUEUES = 8,
     parameter int unsigned JOB_SLOTS  = 16,
     parameter int unsigned NUM_CTX    = 256,
     parameter int unsigned AXI_ADDR_W = 40
   ) (
     input  logic clk_i, input logic rst_ni,
     // register file
     input  logic                         eng_enable_i,              // CTRL.ENABLE
     input  jice_pkg::q_cfg_t             q_cfg_i        [NUM_QUEUES],
     input  logic [NUM_QUEUES-1:0]        q_flush_i,                 // pulse
     output jice_pkg::q_stat_t            q_stat_o       [NUM_QUEUES],
     output logic [NUM_QUEUES-1:0]        q_cpl_evt_o,    // pulse: a completion whose
                                                          // descriptor IRQ bit was set, after
                                                          // its B response
     output logic [NUM_QUEUES-1:0]        q_flush_done_o, // pulse
     // descriptor prefetch through the read DMA
     output logic                         drd_req_valid_o,
     input  logic                         drd_req_ready_i,
     output logic [jice_pkg::QUEUE_W-1:0] drd_req_qid_o,
     output logic [jice_pkg::PTR_W-1:0]   drd_req_addr_o,   // 64-byte aligned
     output logic [2:0]                   drd_req_cnt_o,    // 1..4 descriptors, one burst,
                                                            // never across a ring wrap or 4 KB
     output logic [2:0]                   drd_req_axprot_o,
     output logic [3:0]                   drd_req_axcache_o,
     input  logic                         drd_valid_i,      // one descriptor per beat,
     output logic                         drd_ready_o,      // in request order
     input  jice_pkg::desc_t              drd_desc_i,
     input  jice_pkg::status_e            drd_err_i,        // ST_OK, ST_RD_SLVERR, ST_RD_DECERR
     input  logic [jice_pkg::QUEUE_W-1:0] drd_qid_i,
     // context interlock (flops in the context store)
     input  logic [NUM_CTX-1:0]           ctx_valid_i,      // usable by jobs
     input  logic [NUM_CTX-1:0]           ctx_hold_i,       // install pending: do not dispatch
     input  logic [jice_pkg::CTX_W-1:0]   drain_ctx_i,      // context being drained
     output logic                         drain_busy_o,     // a dispatched look-aside job of
                                                            // drain_ctx_i has not completed
                                                            // (registered, one cycle behind)
     // dispatch, one FIFO per consumer, same order
     output logic                         rd_job_valid_o,
     input  logic                         rd_job_ready_i,
     output jice_pkg::job_t               rd_job_o,
     output logic                         fmt_job_valid_o,
     input  logic                         fmt_job_ready_i,
     output jice_pkg::job_t               fmt_job_o,
     output logic                         wr_job_valid_o,
     input  logic                         wr_job_ready_i,
     output jice_pkg::job_t               wr_job_o,
     output logic [jice_pkg::MAX_SLOTS-1:0] abort_slot_o,
     // job done (write DMA, in dispatch order)
     input  logic                         done_valid_i,
     output logic                         done_ready_o,
     input  logic [jice_pkg::SLOT_W-1:0]  done_slot_i,
     input  jice_pkg::status_e            done_status_i,
     input  jice_pkg::phase_e             done_phase_i,
     input  logic [31:0]                  done_bytes_i,     // bytes written (payload + tag)
     // completion record writes through the write DMA
     output logic                         cpl_valid_o,
     input  logic                         cpl_ready_i,
     output logic [jice_pkg::PTR_W-1:0]   cpl_addr_o,       // 16-byte aligned
     output jice_pkg::cpl_t               cpl_o,
     output logic [jice_pkg::QUEUE_W-1:0] cpl_qid_o,
     output logic [2:0]                   cpl_axprot_o,
     output logic [3:0]                   cpl_axcache_o,
     input  logic                         cpl_rsp_valid_i,  // B of a completion write, in
     input  logic [jice_pkg::QUEUE_W-1:0] cpl_rsp_qid_i,    // request order
     input  jice_pkg::status_e            cpl_rsp_err_i     // ST_OK, ST_WR_SLVERR, ST_WR_DECERR
   );

Dispatch checks: the descriptor checks of :doc:`formats` give ``ST_DESC_MALFORMED``; a valid
descriptor whose context has ``ctx_valid_i`` low gives ``ST_CTX_INVALID``; a context with
``ctx_hold_i`` set holds the queue (not the others). The policy check needs the context word
and is made by the formatter. A queue is eligible when enabled, not stopped, not halted,
holding a prefetched descriptor, and with completion-ring space for every job in flight plus
one.

Read DMA: ``jice_rdma``
-----------------------

.. code-block:: systemverilog

   module jice_rdma #(
     parameter int unsigned AXI_DATA_W         = 128,
     parameter int unsigned AXI_ADDR_W         = 40,
     parameter int unsigned AXI_ID_W           = 4,
     parameter int unsigned RD_MAX_OUTSTANDING = 16,
     parameter int unsigned JOB_SLOTS          = 16
   ) (
     input  logic clk_i, input logic rst_ni,
     // AXI4 read channels (master)
     output logic [AXI_ID_W-1:0]          m_axi_arid_o,
     output logic [AXI_ADDR_W-1:0]        m_axi_araddr_o,
     output logic [7:0]                   m_axi_arlen_o,
     output logic [2:0]                   m_axi_arsize_o,
     output logic [1:0]                   m_axi_arburst_o,  // INCR
     output logic                         m_axi_arlock_o,   // 0
     output logic [3:0]                   m_axi_arcache_o,
     output logic [2:0]                   m_axi_arprot_o,
     output logic                         m_axi_arvalid_o,
     input  logic                         m_axi_arready_i,
     input  logic [AXI_ID_W-1:0]          m_axi_rid_i,
     input  logic [AXI_DATA_W-1:0]        m_axi_rdata_i,
     input  logic [1:0]                   m_axi_rresp_i,
     input  logic                         m_axi_rlast_i,
     input  logic                         m_axi_rvalid_i,
     output logic                         m_axi_rready_o,   // constant 1 out of reset
     // descriptor prefetch (from/to sched; ports mirror jice_sched's drd_*)
     input  logic                         drd_req_valid_i,
     output logic                         drd_req_ready_o,
     input  logic [jice_pkg::QUEUE_W-1:0] drd_req_qid_i,
     input  logic [jice_pkg::PTR_W-1:0]   drd_req_addr_i,
     input  logic [2:0]                   drd_req_cnt_i,
     input  logic [2:0]                   drd_req_axprot_i,
     input  logic [3:0]                   drd_req_axcache_i,
     output logic                         drd_valid_o,
     input  logic                         drd_ready_i,
     output jice_pkg::desc_t              drd_desc_o,
     output jice_pkg::status_e            drd_err_o,
     output logic [jice_pkg::QUEUE_W-1:0] drd_qid_o,
     // jobs to read (from sched)
     input  logic                         job_valid_i,
     output logic                         job_ready_o,
     input  jice_pkg::job_t               job_i,
     input  logic [jice_pkg::MAX_SLOTS-1:0] abort_slot_i,
     // field stream to the formatter, job order
     output logic                         fld_valid_o,
     input  logic                         fld_ready_i,
     output jice_pkg::fld_item_t          fld_o,
     // destination segments to the write DMA, job order
     output logic                         dst_valid_o,
     input  logic                         dst_ready_i,
     output jice_pkg::dst_seg_t           dst_o
   );

Per job with ``status == ST_OK``: the SG lists are read first (AAD, source, destination, each
only when its SG flag is set), then the IV (when not inline), AAD, payload and, on decryption,
the expected tag (``tag_len`` bytes of the source after the payload). Field items: dense
128-bit blocks in internal block order (first byte in bits [127:120]), each field zero-padded
at its end, ``nbytes`` 1..16, ``fld_last`` on the field's last block, ``job_last`` on the job's
last item. A job with no bytes to read has no field items. Destination segments: for every ``ST_OK``
job, its segments in order ending with ``last`` (a non-SG destination is one segment ``{dst_ptr,
total}``; total = ``pld_len`` plus ``tag_len`` on encryption; a total of zero is one segment of
length 0). When the job stops early (a read error of its destination SG list or of any other read,
an SG mismatch, an abort), the segments already delivered stay delivered and one segment with
``err`` set and ``last`` set ends the job's list. A read error (SLVERR, DECERR) or ``SG_MISMATCH``
on a field or SG list, the destination SG list included: one field item with ``err`` set and the
phase ends that job's field stream (``nbytes`` 0, ``fld_last`` and ``job_last`` set, ``fld`` the
field being read; an ``ST_ABORTED`` item has phase ``PH_NONE``); no further read of the job is
issued; its remaining beats are discarded. Every data item of a field is 16 bytes except the field's
last. The read DMA supports ``AXI_ADDR_W`` up to 40 at 128 bits and 39 at 64 bits (checked at
elaboration).

Write DMA: ``jice_wdma``
------------------------

.. code-block:: systemverilog

   module jice_wdma #(
     parameter int unsigned AXI_DATA_W = 128,
     parameter int unsigned AXI_ADDR_W = 40,
     parameter int unsigned AXI_ID_W   = 4,
     parameter int unsigned JOB_SLOTS  = 16
   ) (
     input  logic clk_i, input logic rst_ni,
     // AXI4 write channels (master)
     output logic [AXI_ID_W-1:0]          m_axi_awid_o,
     output logic [AXI_ADDR_W-1:0]        m_axi_awaddr_o,
     output logic [7:0]                   m_axi_awlen_o,
     output logic [2:0]                   m_axi_awsize_o,
     output logic [1:0]                   m_axi_awburst_o,
     output logic                         m_axi_awlock_o,
     output logic [3:0]                   m_axi_awcache_o,
     output logic [2:0]                   m_axi_awprot_o,
     output logic                         m_axi_awvalid_o,
     input  logic                         m_axi_awready_i,
     output logic [AXI_DATA_W-1:0]        m_axi_wdata_o,
     output logic [AXI_DATA_W/8-1:0]      m_axi_wstrb_o,
     output logic                         m_axi_wlast_o,
     output logic                         m_axi_wvalid_o,
     input  logic                         m_axi_wready_i,
     input  logic [AXI_ID_W-1:0]          m_axi_bid_i,
     input  logic [1:0]                   m_axi_bresp_i,
     input  logic                         m_axi_bvalid_i,
     output logic                         m_axi_bready_o,   // constant 1 out of reset
     // jobs (from sched), destination segments (from rdma), output items (LA sequencer)
     input  logic                         job_valid_i,
     output logic                         job_ready_o,
     input  jice_pkg::job_t               job_i,
     input  logic                         dst_valid_i,
     output logic                         dst_ready_o,
     input  jice_pkg::dst_seg_t           dst_i,
     input  logic                         out_valid_i,
     output logic                         out_ready_o,
     input  jice_pkg::out_item_t          out_i,
     // job done to sched, after all B responses of the job's data and tag writes
     output logic                         done_valid_o,
     input  logic                         done_ready_i,
     output logic [jice_pkg::SLOT_W-1:0]  done_slot_o,
     output jice_pkg::status_e            done_status_o,
     output jice_pkg::phase_e             done_phase_o,
     output logic [31:0]                  done_bytes_o,
     // completion record writes (from sched)
     input  logic                         cpl_valid_i,
     output logic                         cpl_ready_o,
     input  logic [jice_pkg::PTR_W-1:0]   cpl_addr_i,
     input  jice_pkg::cpl_t               cpl_i,
     input  logic [jice_pkg::QUEUE_W-1:0] cpl_qid_i,
     input  logic [2:0]                   cpl_axprot_i,
     input  logic [3:0]                   cpl_axcache_i,
     output logic                         cpl_rsp_valid_o,
     output logic [jice_pkg::QUEUE_W-1:0] cpl_rsp_qid_o,
     output jice_pkg::status_e            cpl_rsp_err_o
   );

The output items of a job are its data blocks (internal block order, ``nbytes`` valid) and
then one end record (``job_end``; ``data`` holds the tag, ``nbytes`` the tag length,
``status``/``phase`` the job's status so far). The write DMA scatters the data to the job's
destination segments with WSTRB, then on encryption with ``ST_OK`` writes the tag after the
payload, counts the job's B responses, and reports done. Status, in order of precedence: the
end record's error (any status but ``ST_OK`` and ``ST_AUTH_FAIL``); then the error of a
destination segment (a destination-list error found after the job's field stream had ended
cannot reach the end record; phase ``PH_SG``, or ``PH_NONE`` for ``ST_ABORTED``); then the
first write error of the job (``ST_WR_SLVERR`` or ``ST_WR_DECERR`` with ``PH_DATA_WR``, or
``PH_TAG_WR`` for a burst that holds a tag byte); then the end record's status. Bytes written
counts the bytes of every write beat whose B response was OKAY. Every data item of a job is
16 bytes except its last (asserted).

Formatter: ``jice_fmt``
-----------------------

.. code-block:: systemverilog

   module jice_fmt #(
     parameter int unsigned NUM_CTX     = 256,
     parameter int unsigned NUM_QUEUES  = 8,
     parameter int unsigned LANES       = 4,
     parameter int unsigned JOB_SLOTS   = 16,
     parameter logic [2:0]  KS_MASK     = 3'b111,
     parameter int unsigned LA_OBUF_DEPTH = 64,
     parameter int unsigned IL_OBUF_DEPTH = 64
   ) (
     input  logic clk_i, input logic rst_ni,
     // look-aside jobs (sched) and their field items (rdma)
     input  logic                         job_valid_i,
     output logic                         job_ready_o,
     input  jice_pkg::job_t               job_i,
     input  logic                         fld_valid_i,
     output logic                         fld_ready_o,
     input  jice_pkg::fld_item_t          fld_i,
     input  logic [jice_pkg::MAX_SLOTS-1:0] abort_slot_i,
     // context read (one per job); response two or more cycles later, in request order
     output logic                         ctx_req_valid_o,
     input  logic                         ctx_req_ready_i,
     output logic [jice_pkg::CTX_W-1:0]   ctx_req_idx_o,
     input  logic                         ctx_rsp_valid_i,
     input  jice_pkg::ctx_rsp_t           ctx_rsp_i,
     // H powers of the job into the GHASH job-slot RAM
     output logic                         hp_we_o,
     output logic [jice_pkg::SLOT_W-1:0]  hp_slot_o,
     output logic [jice_pkg::HPOW_W-1:0]  hp_data_o,
     // IV hash (GHASH port; see jice_ghash)
     output logic                         ivh_valid_o,
     input  logic                         ivh_ready_i,
     output logic [jice_pkg::SLOT_W-1:0]  ivh_slot_o,
     output logic [127:0]                 ivh_data_o,
     output logic                         ivh_last_o,
     input  logic                         ivh_done_i,
     input  logic [127:0]                 ivh_j0_i,
     // HKEY requests of the H-power unit (ctx): E(K, 0^128), or a zero-key flush token
     input  logic                         hkey_valid_i,
     output logic                         hkey_ready_o,
     input  logic [255:0]                 hkey_key_i,
     input  jice_pkg::key_size_e          hkey_key_size_i,
     input  logic                         hkey_flush_i,
     // inline channel tokens (stream unit); strict priority
     input  logic                         il_tok_valid_i,
     output logic                         il_tok_ready_o,
     input  jice_pkg::tok_t               il_tok_i,
     // output buffer credits returned by the sequencers (pulse per freed entry)
     input  logic                         la_credit_i,
     input  logic                         il_credit_i,
     // token stream to the AES
     output logic                         tok_valid_o,
     input  logic                         tok_ready_i,      // low only for the iterative AES
     output jice_pkg::tok_t               tok_o
   );

The formatter issues a token only with a credit of the token's channel output buffer when the
token writes an entry there: look-aside TEXT tokens and every job's last token (the job-end
marker); inline AAD and TEXT tokens and the last token. It keeps the GHASH spacing rule
``GH_JOB_GAP`` with ``TOK_FILL`` tokens. Token arbiter: inline channel, then HKEY requests,
then look-aside.

Route stage: ``jice_route``
---------------------------

.. code-block:: systemverilog

   module jice_route (
     input  logic clk_i, input logic rst_ni,
     input  logic                 aes_valid_i,
     input  logic [127:0]         aes_block_i,     // keystream / E(K,J0) / H
     input  jice_pkg::comp_t      aes_comp_i,
     output logic                 gh_valid_o,
     output jice_pkg::gh_in_t     gh_o,
     output logic                 ekj0_valid_o,
     output jice_pkg::tag_ekj0_t  ekj0_o,
     output logic                 exp_valid_o,
     output jice_pkg::tag_exp_t   exp_o,
     output logic                 h_valid_o,       // HKEY result, not for flush tokens
     output logic [127:0]         h_o,
     output logic [1:0]           obuf_we_o,       // per channel
     output jice_pkg::obuf_t      obuf_o
   );

One registered stage. TEXT: out = data XOR keystream, bytes beyond ``nbytes`` forced to zero;
GHASH gets the ciphertext (the output on encryption, the input on decryption). AAD and LEN go
to GHASH; inline AAD also to the inline output buffer. NULL goes to GHASH (``GH_NULL``). A
token with ``last`` writes a job-end marker into its channel's output buffer. J0 goes to the
tag unit with its tag length (``nbytes``), TAG to the tag unit, HKEY to the H-power unit,
FILL nowhere.

Output sequencer: ``jice_outseq``
---------------------------------

.. code-block:: systemverilog

   module jice_outseq #(
     parameter int unsigned DEPTH = 64
   ) (
     input  logic clk_i, input logic rst_ni,
     input  logic                 wr_valid_i,   // from the route stage, no backpressure
     input  jice_pkg::obuf_t      wr_i,
     output logic                 credit_o,     // pulse per entry freed
     input  logic                 res_valid_i,  // tag unit result of this channel
     output logic                 res_ready_o,
     input  jice_pkg::tag_res_t   res_i,
     output logic                 out_valid_o,
     input  logic                 out_ready_i,
     output jice_pkg::out_item_t  out_o
   );

The buffer is a ``jice_ram_1r1w`` of ``DEPTH`` entries. The sequencer emits a job's data
entries as they come, and at the job-end marker waits for that job's tag result and emits the
end record, then goes on with the next job.

Context store and key-load port: ``jice_ctx``
---------------------------------------------

.. code-block:: systemverilog

   module jice_ctx #(
     parameter int unsigned NUM_CTX = 256,
     parameter int unsigned LANES   = 4,
     parameter logic [2:0]  KS_MASK = 3'b111
   ) (
     input  logic clk_i, input logic rst_ni,
     // key-load port (top level)
     input  logic                         kreq_valid_i,
     output logic                         kreq_ready_o,
     input  jice_pkg::kreq_t              kreq_i,           // with xpn, salt (SSCI, salt)
     output logic                         krsp_valid_o,
     input  logic                         krsp_ready_i,
     output jice_pkg::krsp_t              krsp_o,
     // formatter context reads
     input  logic                         rd_valid_i,
     output logic                         rd_ready_o,
     input  logic [jice_pkg::CTX_W-1:0]   rd_idx_i,
     output logic                         rd_rsp_valid_o,
     output jice_pkg::ctx_rsp_t           rd_rsp_o,         // key, hpow, state, salt word
     // inline unit context reads: strict priority over the formatter's reads
     input  logic                         il_rd_valid_i,
     output logic                         il_rd_ready_o,
     input  logic [jice_pkg::CTX_W-1:0]   il_rd_idx_i,
     output logic                         il_rsp_valid_o,   // answer on rd_rsp_o, t+2
     // inline unit PN updates: read-modify-write of one state field
     input  logic                         il_upd_valid_i,
     output logic                         il_upd_ready_o,
     input  logic [jice_pkg::CTX_W-1:0]   il_upd_idx_i,
     input  logic                         il_upd_rx_i,      // 0 tx_pn, 1 rx_next_pn
     input  logic [jice_pkg::PN_W-1:0]    il_upd_pn_i,
     input  logic                         il_upd_exh_i,     // rx_next_pn: set rx_exh
     output logic                         il_upd_done_o,    // pulse in the write's cycle
     // APB context attribute window (regs)
     input  logic                         attr_valid_i,
     output logic                         attr_ready_o,
     input  logic                         attr_write_i,
     input  logic [jice_pkg::CTX_W-1:0]   attr_idx_i,
     input  logic [5:0]                   attr_wmask_i,     // CTX_WMASK bits
     input  jice_pkg::ctx_state_t         attr_wdata_i,     // only attribute fields used
     output logic                         attr_rsp_valid_o, // pulse, reads and writes
     output jice_pkg::ctx_state_t         attr_rsp_o,       // key and H never included
     output logic                         attr_rsp_ctx_valid_o,
     output logic                         attr_rsp_pending_o,
     // interlock
     output logic [NUM_CTX-1:0]           ctx_valid_o,
     output logic [NUM_CTX-1:0]           ctx_hold_o,
     output logic [jice_pkg::CTX_W-1:0]   drain_ctx_o,
     input  logic                         drain_busy_i,     // look-aside or inline job of
                                                            // drain_ctx_o in flight
     // H-power unit: HKEY tokens through the formatter, H back from the route stage
     output logic                         hkey_valid_o,
     input  logic                         hkey_ready_i,
     output logic [255:0]                 hkey_key_o,
     output jice_pkg::key_size_e          hkey_key_size_o,
     output logic                         hkey_flush_o,
     input  logic                         h_valid_i,
     input  logic [127:0]                 h_i,
     // GHASH multiplier side port (master)
     output logic                         mul_valid_o,
     input  logic                         mul_ready_i,
     output logic [127:0]                 mul_a_o,
     output logic [127:0]                 mul_b_o,
     input  logic                         mul_rsp_valid_i,
     input  logic [127:0]                 mul_rsp_i,
     // GHASH zeroize scrub (request pulse, done pulse)
     output logic                         gh_scrub_o,
     input  logic                         gh_scrub_done_i,
     // status and events
     output logic                         key_busy_o,
     output logic                         key_done_evt_o    // pulse per response
   );

``kreq_i`` (``kreq_t``) carries, besides the command, context, key size, key and policy,
the ``xpn`` flag and ``salt`` (``ctx_salt_t``: SSCI at [127:96], salt at [95:0]) of an
INSTALL (:doc:`formats`, "Key-load port"). An INSTALL stores ``xpn`` in the state word and
the SSCI and salt in the context salt array when ``xpn`` = 1, zeros when ``xpn`` = 0;
ZEROIZE and ZEROIZE_ALL ignore both. The responses do not depend on them. ``rd_rsp_o.salt``
is the context salt word of the context read, zero for a context without extended packet
numbers (``rd_rsp_o.state.xpn`` clear); it has the read timing of the key (answer two
cycles after acceptance). ``attr_rsp_o`` carries ``xpn`` (read only) and never the SSCI or
salt.

Register file: ``jice_regs``
----------------------------

.. code-block:: systemverilog

   module jice_regs #(
     parameter int unsigned NUM_QUEUES = 8,
     parameter logic [31:0] CFG0_VALUE = '0,   // configuration readback, built in jice_top
     parameter logic [31:0] CFG1_VALUE = '0,
     parameter logic [31:0] CFG2_VALUE = '0
   ) (
     // scan: bypass of the APB reset synchronizer
     input  logic        test_en_i,
     // APB4 slave, pclk domain (pclk_i not faster than clk_i: jice_hs_cdc reset rule)
     input  logic        pclk_i,
     input  logic        presetn_i,
     input  logic        psel_i,
     input  logic        penable_i,
     input  logic        pwrite_i,
     input  logic [11:0] paddr_i,
     input  logic [31:0] pwdata_i,
     input  logic [3:0]  pstrb_i,
     input  logic [2:0]  pprot_i,
     output logic [31:0] prdata_o,
     output logic        pready_o,
     output logic        pslverr_o,
     // core domain
     input  logic clk_i, input logic rst_ni,
     output logic                         eng_enable_o,
     output logic                         il_enable_o,
     output jice_pkg::q_cfg_t             q_cfg_o        [NUM_QUEUES],
     output logic [NUM_QUEUES-1:0]        q_flush_o,
     input  jice_pkg::q_stat_t            q_stat_i       [NUM_QUEUES],
     input  logic [NUM_QUEUES-1:0]        q_cpl_evt_i,
     input  logic [NUM_QUEUES-1:0]        q_flush_done_i,
     input  logic                         idle_i,
     input  logic                         key_busy_i,
     input  logic                         key_done_evt_i,
     // context attribute window master (to jice_ctx attr_*)
     output logic                         attr_valid_o,
     input  logic                         attr_ready_i,
     output logic                         attr_write_o,
     output logic [jice_pkg::CTX_W-1:0]   attr_idx_o,
     output logic [5:0]                   attr_wmask_o,
     output jice_pkg::ctx_state_t         attr_wdata_o,
     input  logic                         attr_rsp_valid_i,
     input  jice_pkg::ctx_state_t         attr_rsp_i,
     input  logic                         attr_rsp_ctx_valid_i,
     input  logic                         attr_rsp_pending_i,
     // receive next-PN raise (to jice_stream raise_*; CTX_CMD RAISE)
     output logic                         raise_valid_o,
     input  logic                         raise_ready_i,
     output logic [jice_pkg::CTX_W-1:0]   raise_ctx_o,
     output logic [jice_pkg::PN_W-1:0]    raise_pn_o,
     input  logic                         raise_done_i,     // pulse
     input  logic [jice_pkg::PN_W-1:0]    raise_next_i,     // next PN after the raise
     // inline unit events
     input  logic                         pn_evt_valid_i,
     input  logic [jice_pkg::CTX_W-1:0]   pn_evt_ctx_i,
     input  logic [6:0]                   il_stat_inc_i,    // one bit per statistics counter
     output logic                         irq_o
   );

Next release: chain unit, key import and algorithms
---------------------------------------------------

Built in RTL for key import and AES-CMAC, and connected at ``jice_top`` under the names of
the table: every connection below, the CMAC ones (``cmac_set_*``, ``cmac_mac_*``,
``mres_*``) included, with ``aes_dir`` on every token, ``out_ikey_o`` and ``h_ikey_o`` for
every install, and the parameters ``CHAINS``, ``KWRAP_EN`` and ``CMAC_EN`` (``CHAINS`` in
``jice_top``, ``jice_fmt`` and ``jice_rdma``; ``KWRAP_EN`` in ``jice_top``, ``jice_fmt``,
``jice_ctx`` and ``jice_sched``; ``CMAC_EN`` in ``jice_top``, given to ``jice_sched``,
``jice_fmt``, ``jice_ctx``, ``jice_tag`` and ``jice_wdma``; ``XTS_EN`` in ``jice_top``,
given to ``jice_sched``, ``jice_ctx`` and ``jice_fmt``, 1 at zonal-gateway and 0 at
body-controller; the chain unit ``jice_fmt_chain`` has ``XTS_EN`` and its XTS ports,
:doc:`units/chain`, "Ports"; ``jice_fmt`` passes ``XTS_EN`` to the chain unit and its
stages and connects the XTS ports inside the formatter, :doc:`units/fmt`, "Next release:
CMAC and XTS jobs"). Built with ``XTS_EN``: the XTS descriptor checks of ``jice_sched``,
and in ``jice_ctx`` the XTS install with ``kreq_t.key2`` and ``imp_res_t.key2``,
``KRSP_BAD_KEY2`` and ``imp_refused_o`` (with ``imp_done_o``, for an import of an XTS key
pair with Key1 equal to Key2; 0 without ``XTS_EN``). New signals between the units, by
connection; the types are added to ``jice_pkg``
(list below). Every valid/ready pair follows the rule at the top of this page; a port
without a ready has no backpressure.

.. code-block:: text

   fmt (chain) --tok (ret, chain)--> AES --> route --ret--> fmt (chain)
   fmt (chain) --crd_req--> rdma --crd items--> fmt (chain)
   sched --imp_req/imp_take--> ctx --imp_gnt--> sched
   fmt (chain) --imp_res--> ctx --imp_done, kill--> fmt (chain)
   route --h_ikey--> ctx          AES --out_ikey--> route
   fmt (chain) --cres--> wdma <--mres-- tag <--cmac_mac-- route   wdma --det_seen--> fmt
   fmt (chain) --cmac_set--> tag   ctx --imp_refused--> fmt

==================  ==============================  =========================================
From -> to          Signals                         Meaning
==================  ==============================  =========================================
fmt -> AES          ``tok_o.aes_dir``               ``aes_dir_e``: ``AES_FWD`` 0 forward
                                                    cipher, ``AES_INV`` 1 inverse cipher; an
                                                    inverse token's ``key`` is the
                                                    inverse-cipher key (:doc:`units/aes`)
AES -> route        ``out_ikey_o`` (256)            the last Nk words of the key expansion of
                                                    a forward cipher token, with its block
route -> ctx        ``h_ikey_o`` (256)              with ``h_valid_o``: the install key's
                                                    inverse-cipher key
route -> fmt        ``ret_valid_o``,                AES output of a return token
                    ``ret_o`` (``chain_ret_t``)     (``comp.ret``), one cycle after the AES
                                                    output; no backpressure
fmt -> rdma         ``crd_req_valid_o``,            one read extent of a chain, 1 .. 256
                    ``crd_req_ready_i``,            bytes
                    ``crd_req_o`` (``crd_req_t``)
rdma -> fmt         ``crd_valid_o``,                dense items tagged by chain; no
                    ``crd_o`` (``crd_item_t``)      backpressure (the chain has room)
sched -> ctx        ``imp_req_o``                   level: an import waits at a queue head
ctx -> sched        ``imp_gnt_o``                   level: the key-load sequencer is reserved
                                                    for an import
sched -> ctx        ``imp_take_o``                  pulse: the import was taken
fmt -> ctx          ``imp_res_valid_o``,            the end of an import's unwrap: install
                    ``imp_res_ready_i``,            (with target, attributes, key, salt,
                    ``imp_res_o`` (``imp_res_t``)   Key2) or no install (with or without
                                                    the AES flush)
ctx -> fmt          ``imp_done_o``                  pulse: the import's install (or flush)
                                                    has ended
ctx -> fmt          ``kill_valid_o``,               pulse in the cycle a zeroize clears a
                    ``kill_all_o``,                 context's valid flag (or every one):
                    ``kill_ctx_o`` (``CTX_W``)      chains of that context end
wdma -> fmt         ``det_seen_o`` (``MAX_SLOTS``)  per slot: the detached job's in-order
                                                    part has passed the write DMA
fmt -> wdma         ``cres_valid_o``,               the result of a chain job (import, early
                    ``cres_ready_i``,               end of a CMAC job), any order
                    ``cres_o`` (``chain_res_t``)
fmt -> tag          ``cmac_set_valid_o``,           a CMAC job's direction, tag length and
                    ``cmac_set_o``                  expected MAC, or a clear of its slot
                    (``tag_cmac_t``)
route -> tag        ``cmac_mac_valid_o``,           C_n of a CMAC job's MAC token
                    ``cmac_mac_o``
                    (``tag_cmac_mac_t``)
tag -> wdma         ``mres_valid_o``,               a CMAC job's result (MAC on generate),
                    ``mres_ready_i``,               in MAC order
                    ``mres_o`` (``chain_res_t``)
ctx -> fmt          ``imp_refused_o``               with ``imp_done_o``: the import's
                                                    install was refused (XTS Key1 = Key2)
regs <- top         ``CFG2_VALUE``                  CMAC_EN, XTS_EN, KWRAP_EN, CHAINS
==================  ==============================  =========================================

Port lists: ``jice_fmt`` adds the chain unit's ``ret_*``, ``crd_*``, ``imp_*`` (with
``imp_refused_i``), ``kill_*``, ``det_seen_i``, ``cres_*`` and ``cmac_set_*`` ports of
:doc:`units/chain` ("Ports") and the parameters ``CHAINS``, ``KWRAP_EN``, ``CMAC_EN``,
``XTS_EN``; ``jice_route`` adds ``aes_ikey_i``, ``h_ikey_o``, ``ret_valid_o``, ``ret_o``,
``cmac_mac_valid_o``, ``cmac_mac_o``; ``jice_outseq`` adds no port (detached and
self-result markers are emitted from the entry itself); ``jice_tag`` adds
``cmac_set_*``, ``cmac_mac_*`` and ``mres_*`` (:doc:`units/tag`, "Chain MAC compare");
``jice_wdma`` adds ``mres_*``, ``cres_*`` and ``det_seen_o`` (:doc:`units/wdma`, "Next
release: detached chain jobs and the MAC write"); ``jice_rdma`` adds the ``crd_*`` ports
and the parameter ``CHAINS`` (its chain realigner's carry per chain) of :doc:`units/rdma`;
``jice_sched`` adds ``imp_req_o``, ``imp_gnt_i``, ``imp_take_o`` and the parameters ``KS_MASK``,
``CMAC_EN``, ``XTS_EN``, ``KWRAP_EN``; ``jice_ctx`` adds ``imp_req_i``, ``imp_gnt_o``,
``imp_take_i``, ``imp_res_valid_i``, ``imp_res_ready_o``, ``imp_res_i``, ``imp_done_o``,
``kill_valid_o``, ``kill_all_o``, ``kill_ctx_o``, ``h_ikey_i``, ``imp_refused_o`` and the same three
enables. ``jice_sched``'s done port accepts jobs in any order (:doc:`units/sched`, "Next release:
completions in ring order per queue"). ``kreq_i``/``krsp_o`` (top-level key-load port) carry the
wider ``kreq_t`` (``usage``, ``key2``) and ``krsp_t`` (3-bit status): the HSM's side of the port
changes width, and a first-release HSM drives ``usage`` and ``key2`` with zeros (usage GCM).

Shared definitions added to ``jice_pkg`` (the RTL implements exactly these):

=========================  ========================================================================
Definition                 Content
=========================  ========================================================================
``MAX_CHAINS``, CHAIN_W    16, 4: chains and the chain index width
``alg_e`` (3 bits)         ``ALG_GCM`` 0, ``ALG_CMAC`` 1, ``ALG_XTS`` 2, ``ALG_KW_IMPORT`` 3,
                           ``ALG_KWP_IMPORT`` 4 (5..7 reserved)
``usage_e`` (2 bits)       ``USE_GCM`` 0, ``USE_CMAC`` 1, ``USE_XTS`` 2, ``USE_KEK`` 3
``aes_dir_e`` (1 bit)      ``AES_FWD`` 0, ``AES_INV`` 1
``status_e``               ``ST_UNWRAP_FAIL`` = 8'd13
``phase_e``                ``PH_BLOB`` = 4'd11
``krsp_e`` (3 bits)        the four codes of today, ``KRSP_BAD_USAGE`` = 3'd4 and
                           ``KRSP_BAD_KEY2`` = 3'd5
``status_e`` (CMAC, XTS)   ``ST_KEY_REFUSED`` = 8'd14
``desc_ctrl_t``            ``alg`` in [15:13] (was ``rsvd15``); ``du_size`` in [7:6] (was
                           ``rsvd7``)
``du_size_e`` (2 bits)     ``DU_WHOLE`` 0, ``DU_512`` 1, ``DU_4K`` 2 (3 reserved)
``CMSG_WORDS``             4: CMAC message buffer words per chain
``XTW_BUFS``, XTW_DEPTH    2, 4: XTS tweak buffers and their depth
``imp_attr_t`` (128)       [7:0] ``tgt_ctx``, [9:8] ``key_size``, [11:10] ``usage``, [12] ``xpn``,
                           [15:13] reserved, [31:16] ``policy``, [63:32] SSCI bytes (byte 28 in
                           [39:32]), [127:64] reserved: descriptor bytes 24..39 as they are
``job_t``                  ``alg`` and ``du_size`` added (516 bits); an import's
                           ``imp_attr_t`` in ``iv``; an XTS job's tweak in ``iv``
``comp_t``                 ``ret`` (1), ``chain`` (``CHAIN_W``), ``cend`` (1), ``mac`` (1),
                           ``xts`` (1), ``sres`` (1) added: 154 bits
``tok_t``                  ``aes_dir`` added
``obuf_t``                 ``det`` (1), ``sres`` (1) added: 141 bits
``out_item_t``             ``det`` (1) added
``ctx_state_t``            ``usage`` in [311:310] (reserved bits [319:312])
``ctx_rsp_t``              ``ikey`` (256) added
``kreq_t``                 ``usage`` (``usage_e``) and ``key2`` (256) added
chain unit records         ``chain_ret_t``, ``crd_req_t`` (with ``cont``, ``fend``,
                           ``sgl``), ``crd_item_t`` (with ``fld``, ``sgl``), ``imp_res_t``,
                           ``chain_res_t``, ``tag_cmac_t``: :doc:`units/chain`, "Ports"
``tag_cmac_mac_t``         ``slot`` (``SLOT_W``), ``mac`` (128): :doc:`units/cmac`, "Ports
                           added by CMAC"
=========================  ========================================================================

The SSCI in ``imp_attr_t`` is in memory byte order (byte 28 first); the formatter passes it
to ``imp_res_t.salt.ssci`` with byte 28 in [31:24], the order of ``kreq_t``.

CMAC's ``tag_cmac_t`` and ``tag_cmac_mac_t`` are in the list above; the CMAC result is a
``chain_res_t`` (no ``tag_cmac_res_t``). The internal records ``fmt_copen_t`` (with ``aux``,
``tag_len``, ``sg``, ``sg_cnt``) and ``xopen_t`` are in ``jice_fmt_pkg`` (:doc:`units/cmac`,
"Opening a CMAC chain"; :doc:`units/xts`, "Tweak chains").

Next release: safety mechanisms
-------------------------------

Specified; not yet built in RTL (:doc:`units/safety`). Ports and definitions that the
safety mechanisms add; the built ports above are unchanged until then.

Top-level pins of ``jice_top`` (with the key-load port and ``irq_o``):

.. code-block:: systemverilog

     // key-load port: odd parity per byte of each key word (KEY_PARITY; ignored without it)
     input  logic [      KEY_W/8-1:0] key_req_key_par_i,   // bit i: key bits [8i+7:8i]
     input  logic [      KEY_W/8-1:0] key_req_key2_par_i,  // bit i: Key2 bits [8i+7:8i]
     input  logic [     SSCI_W/8-1:0] key_req_ssci_par_i,  // bit i: SSCI bits [8i+7:8i]
     input  logic [     SALT_W/8-1:0] key_req_salt_par_i,  // bit i: salt bits [8i+7:8i]
     // safety alarms (core clock domain, from flops)
     output logic                     alarm_ce_o,          // high the cycle after a cycle
                                                           // with a corrected error
     output logic                     alarm_fatal_o        // IRQ_STATUS.ECC_FATAL

Parameter ``KEY_PARITY`` (bit) of ``jice_top``, 1 in both shipped configurations (a new
line ``KEY_PARITY=1`` in each ``cfg/`` file, and in every bench that takes the
configuration's parameters), passed to ``jice_ctx``.

Internal ports:

=====================  ======================================================================
Unit                   Added ports
=====================  ======================================================================
``jice_ram_1p``,       ``flip_i`` (stored width): XOR mask on the stored word of this cycle's
``jice_ram_1r1w``      write, after the encoder; 0 in every other cycle and with ``ECC = 0``
``jice_fifo``          parameters ``ECC``, ``OUT_REG``; ``flip_i`` (stored width) applied to
                       the pushed word
every owner of a       ``ecc_evt_o`` (``ecc_evt_t``, one per class it owns, from a register);
class (ctx, rdma,      ``ecc_inj_i`` (``ecc_inj_t``, from ``jice_regs``); ``ecc_inj_done_o``
sched, aes, outseq,    (one bit per class it owns, a one-cycle pulse in the cycle after the
ghash, fmt, stream,    flipped write)
tag)
``jice_regs``          ``ecc_evt_i[ECC_CLASSES]``, ``ecc_inj_o``,
                       ``ecc_inj_done_i[ECC_CLASSES]``, ``alarm_ce_o``, ``alarm_fatal_o``;
                       CTX_STATUS.FAULT from ``attr_rsp_fault_i``
``jice_ctx``           ``kreq_i`` gains the four parity fields; ``ctx_fault_o[NUM_CTX]`` (to
                       the scheduler, the formatter and the inline unit, from flops);
                       ``attr_rsp_fault_o``; ``h_err_i`` (the HKEY token's companion word
                       was uncorrectable, from the route stage, with ``h_valid_i``);
                       ``rd_rsp_o`` gains ``ue`` (an uncorrectable word in the answer) and
                       ``fault``
``jice_sched``         ``ctx_fault_i[NUM_CTX]`` (dispatch check ``CTX_FAULT``)
``jice_route``         ``kill_i`` (slot killed by GHASH, class ``SLOT_KEY``), ``h_err_o``
``jice_ghash``         ``kill_o`` (valid and slot)
=====================  ======================================================================

Shared definitions to add to ``jice_pkg`` when the safety mechanisms are built (fixed from
this list):

============================  ================================================================
Definition                    Content
============================  ================================================================
``ECC_CLASSES``               14
``ecc_class_e``               4 bits: 0 ``EC_CTX_KEY`` .. 13 ``EC_TAGRES`` (:doc:`units/safety`,
                              "Array classes")
``ecc_evt_t``                 ``ce`` (2 bits), ``ue``, ``ce_addr`` (16), ``ue_addr`` (16)
``ecc_inj_t``                 ``armed``, ``cls`` (``ecc_class_e``), ``dbl``, ``pos0`` (10),
                              ``pos1`` (10), ``lock``
``status_e``                  ``ST_ECC_ERR`` = 15, ``ST_CTX_FAULT`` = 16
``phase_e``                   ``PH_CTX`` = 12, ``PH_BUF`` = 13
``krsp_e``                    ``KRSP_BAD_PARITY`` = 6, ``KRSP_ECC_ERR`` = 7
``kreq_t``                    ``key_par`` (32), ``key2_par`` (32), ``ssci_par`` (4),
                              ``salt_par`` (12)
``comp_t``, ``obuf_t``        unchanged; the control copies hold their fields but ``data``
============================  ================================================================

``jice_ram_macro_pkg`` (common cells) gains ``ram_rd_lat(depth, width, ecc)``
(:doc:`units/safety`, "Read latency").
