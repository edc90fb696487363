Integration guide
=================

Of the section "Next release: algorithms and key import", key import and AES-CMAC are
built in RTL in both shipped configurations, AES-XTS at zonal-gateway (``XTS_EN`` = 1;
body-controller sets 0 and leaves it out). ``sw/`` has the key import's driver functions
(``jice_algs_get``, ``jice_import_blob_len``, ``jice_import_post``, the ``alg`` field of
``struct jice_job`` and the ``usage`` field of ``struct jice_ctx_info``) and the XTS ones
(``jice_xts_post``, ``jice_xts_tweak_add``); they are compiled by ``make lint``
(``lint-sw``) and not run by a test (the top-level tests build their descriptors in the
testbench); there are none for CMAC. The other sections describe the built block.

.. contents::
   :local:

Parameters
----------

All configuration is by parameters of ``jice_top``, checked at elaboration
(``JICE_STATIC_ASSERT``: a configuration outside the ranges below does not elaborate).

====================  =================================================  ==================
Parameter             Meaning                                            Range
====================  =================================================  ==================
AXI_DATA_W            AXI4 data width                                    64, 128
AXI_ADDR_W            AXI4 address width                                 32..40 (32..39 with
                                                                         AXI_DATA_W = 64)
AXI_ID_W              AXI4 ID width                                      2..4, with
                                                                         2^W >= RD_MAX_OUTSTANDING
STRM_DATA_W           AXI4-Stream data width                             64, 128
AES_UNROLLED          1 unrolled pipeline, 0 iterative round unit        0, 1
AES_KS_MASK           supported key sizes: bit 0 128, bit 1 192, bit 2   non-zero
                      256
AES_INV_EN            1 builds the AES inverse cipher (key import's      0, 1
                      unwrap steps, XTS decryption)
KWRAP_EN              1 builds key import by AES key wrap (KW, KWP);     0, 1
                      needs AES_INV_EN = 1
CMAC_EN               1 builds AES-CMAC (descriptor ALG 1)               0, 1
CHAINS                chains of the chain unit (:doc:`units/chain`)      2..16, checked
                                                                         with KWRAP_EN,
                                                                         CMAC_EN or XTS_EN
XTS_EN                1 builds AES-XTS (descriptor ALG 2); needs         0, 1
                      GHASH_LANES >= 2, AES_INV_EN = 1 and AES-128 or
                      AES-256 in AES_KS_MASK
GHASH_LANES           q, GHASH lanes                                     2..4
GF_MUL_STAGES         GF(2^128) multiplier pipeline stages               1..GHASH_LANES
NUM_CTX               key contexts                                       2..256
NUM_QUEUES            descriptor queues                                  2..8
RD_MAX_OUTSTANDING    outstanding AXI read bursts                        2, 4, 8, 16
JOB_SLOTS             look-aside jobs in flight                          2..30
INLINE_FRAMES         inline frames in flight                            ..32 - JOB_SLOTS,
                                                                         at most 30
====================  =================================================  ==================

The slot limits are the job-slot field's (32 slots of both channels) and the tag unit's: each
channel's result FIFO is a flop array of 134-bit words that must stay within the
specification's 4,096 bits (:doc:`units/tag`, "Parameters").

The address-width limit is the read and write DMA's: they increment the address bits above
a 16-beat span (256 bytes at 128 bits, 128 at 64 bits) in one cycle, and no add or
increment is wider than 32 bits in a 500 MHz cycle (:doc:`units/rdma`, :doc:`units/wdma`).
Descriptor pointers and ring bases are 64 bits in memory; pointer bits at or above
``AXI_ADDR_W`` make a descriptor malformed (:doc:`formats`).

Shipped configurations
----------------------

A configuration is a set of ``jice_top`` parameter values, defined once in ``cfg/`` and used
by lint, test, elaboration and synthesis (``make ... CONFIG=<name>``).

====================  ==============  ===============
Parameter             zonal-gateway   body-controller
====================  ==============  ===============
AXI_DATA_W            128             64
AXI_ADDR_W            40              32
AXI_ID_W              4               4
STRM_DATA_W           128             64
AES_UNROLLED          1               0
AES_KS_MASK           3'b111          3'b101
AES_INV_EN            1               1
KWRAP_EN              1               1
CMAC_EN               1               1
CHAINS                16              4
XTS_EN                1               0
GHASH_LANES           4               2
GF_MUL_STAGES         2               2
NUM_CTX               256             16
NUM_QUEUES            8               2
RD_MAX_OUTSTANDING    16              4
JOB_SLOTS             24              4
INLINE_FRAMES         8               4
====================  ==============  ===============

Clocks, resets and CDC
----------------------

* ``clk_i`` (core, 500 MHz target) and ``pclk_i`` (APB, 100 MHz target) are asynchronous.
  ``pclk_i`` must not be faster than ``clk_i`` (:doc:`units/common`, ``jice_hs_cdc``, source
  reset rule; asserted in simulation); the shipped clocks keep it with a wide margin.
* The one crossing of data is the APB request/acknowledge handshake in ``jice_hs_cdc``, whose
  held buses are sampled only after the synchronized request (or acknowledge) level has
  risen and do not change until it has fallen. The project's constraint set
  (``syn/jice_top.sdc``, :doc:`synthesis`, "Constraints") does not declare clock groups and
  gives every intended crossing a limit, not a false path:

  - ``set_max_delay`` of one ``clk_i`` period with ``-ignore_clock_latency`` from the source
    registers ``*src_req_data_q*`` (request word), ``*src_phase_q*`` (its phase bit) and
    ``*src_req_q*`` (request level) to clock ``clk``;
  - ``set_max_delay`` of one ``pclk_i`` period with ``-ignore_clock_latency`` from
    ``*dst_rsp_data_q*`` (response word), ``*dst_rsp_phase_q*`` (its phase bit) and
    ``*dst_ack_q*`` (acknowledge level) to clock ``pclk``;
  - ``set_false_path -hold`` between ``clk`` and ``pclk``, both ways;
  - ``set_false_path -from`` the reset inputs ``rst_ni`` and ``presetn_i`` (released through
    ``jice_rst_sync``).

  Every other path between the two clocks stays timed at the closest edges and shows up as
  a failing path, which is what an unintended crossing should do. Each pattern must match a
  cell (the SDC stops otherwise), so a renamed register cannot leave the crossing
  unconstrained. Do not add ``set_clock_groups -asynchronous`` in OpenSTA: it takes
  precedence over ``set_max_delay`` and leaves the buses above untimed; OpenSTA also has no
  ``set_max_delay -datapath_only``. In a timer where a data-path-only maximum delay takes
  precedence over a clock group, the clock groups may be declared together with the same
  limits.
* ``rst_ni`` (core) and ``presetn_i`` (APB) may be asserted asynchronously at any time; each
  is released inside the block through ``jice_rst_sync``. After a core reset the engine is
  idle with every context invalid and every queue disabled. The APB master may start its
  first transfer on the first ``pclk_i`` edge after ``presetn_i`` is released: the APB
  interface leaves its synchronized reset two edges later and takes a transfer whose setup
  phase it did not see in its access phase, PREADY low until then (:doc:`units/regs`, APB
  side). ``rst_ni`` may be released before, together with or after ``presetn_i``: an access
  made while the core side is in reset waits with PREADY low until the core leaves reset
  and answers it, so an interconnect's APB time-out must allow for the core reset time.
  ``top_apb_reset`` checks the three orders with a transfer on the first edge.
* ``test_en_i``: tie low in functional mode. High (scan) bypasses the reset synchronizers.
  The RTL has no clock gate: its datapath registers have valid-driven enables from which
  the integrator's flow may insert clock gates; such gates take their test enable from the
  integrator's scan mode.
* ``irq_o`` is a level in the core clock domain; synchronize it at the interrupt controller if
  that runs on another clock.

Interfaces
----------

* AXI4 master: INCR bursts of at most 16 beats, never across a 4 KB boundary, full-width
  beats (ARSIZE/AWSIZE = the bus width); read bursts carry one ARID per outstanding burst and
  may return in any order and interleaved; write responses may return in any order across
  IDs. RREADY and BREADY are constant 1 out of reset. AxPROT and AxCACHE come from the queue's
  Q_CTRL register.
* APB4 slave: 12-bit address; PREADY low until the core domain answers: about 9 APB cycles
  per access at 100 MHz APB and 500 MHz core, one or two more for a CTX_CMD access, an
  estimate from the RTL that no make target measures (:doc:`units/regs`).
* Key-load port: connect to the HSM only; keys never pass the APB.
* AXI4-Stream: ingress and egress at ``STRM_DATA_W`` with tuser (96 bits): the sideband
  on the first ingress beat, the status on the last egress beat (:doc:`formats`, "Inline
  stream sideband"; :doc:`units/stream`).

Memories and ASAP7 macros
-------------------------

Every array over 4,096 bits sits behind ``jice_ram_1p`` or ``jice_ram_1r1w``; with
``JICE_ASAP7`` defined (synthesis), the wrapper tiles the array over the platform's
fakeram7 (one port) and fakeregfile (one read and one write port) macros; smaller arrays
become flops. The mapping per array is in :doc:`units/common`. Simulation uses behavioral
models of the wrappers.

Software
--------

``sw/jice_regs.h`` is generated from ``rtl/pkg/jice_reg_pkg.sv`` by ``sw/gen_regs_h.py``;
``sw/jice_drv.c`` shows ring setup, descriptor post, completion poll and interrupt
acknowledge. The driver is C99 and also compiles as C++; ``sw/jice_drv.h`` gives its
functions C linkage.

Register access. Every register access of the driver goes through one read and one write
function that take the register's byte offset (the ``JICE_REG_*`` and ``JICE_Q_REG``
values of ``sw/jice_regs.h``). By default they are volatile 32-bit loads and stores at the
base given to ``jice_init``. A platform whose CPU does not see the registers as memory (a
bus bridge, or a simulator that drives the APB port of ``jice_top``) compiles the driver
with ``JICE_REG_HOOKS`` defined and provides the two functions declared in
``sw/jice_drv.h``::

   uint32_t jice_platform_reg_rd(volatile uint32_t *base, uint32_t off);
   void jice_platform_reg_wr(volatile uint32_t *base, uint32_t off, uint32_t val);

The driver then makes no register access of its own: ``base`` is the pointer given to
``jice_init``, passed unchanged and never dereferenced (it may be NULL), and ``off`` the
byte offset. Each call completes its APB access (PREADY) before it returns, in the order
of the calls. A C++ platform defines the two functions after including ``sw/jice_drv.h``,
which declares them with C linkage. Descriptor and completion rings stay normal memory,
reached through the CPU pointers given to ``jice_ring_setup``; ``JICE_WMB()`` and
``JICE_RMB()`` order them against the register accesses and may be defined by the
platform.

Ring setup. ``jice_ring_setup`` follows :doc:`registers`, "Per-queue registers": it clears
Q_CTRL (ENABLE with it) and waits for Q_STATUS.IDLE, reading Q_STATUS at most
``JICE_IDLE_POLLS`` times (100000 unless the platform defines it at compile time, at least
1); it then writes the ring base and size registers, prepares the completion ring as
:doc:`formats`, "Completion record" says (zeroed, PHASE 1 in the entries below CR_PROD),
sets DR_PROD to DR_CONS and CR_CONS to CR_PROD, and sets ENABLE with the WRR weight. It
returns ``JICE_EBUSY``, with the queue disabled and its ring registers unchanged, when IDLE
does not read 1 within the bound, or at the first Q_STATUS read with FLUSHING set (software
that flushed the queue first polls ``jice_queue_flush_done`` until ``JICE_OK``). The
bound counts register reads, not time: at the access time estimated under `Interfaces`_
(about 9 APB cycles at 100 MHz), 100000 reads take about 9 ms.

The driver waits for nothing else. A flush is polled: ``jice_queue_stop_flush`` starts it
and returns ``JICE_EBUSY`` while it runs, and ``jice_queue_flush_done`` reads Q_CTRL.FLUSH
once per call. The context window commands (READ, WRITE, RAISE) need no poll, as their
CTX_CMD write completes when the command has; ``jice_key_busy`` returns STATUS.KEY_BUSY as
read.

Next release: algorithms and key import
---------------------------------------

Built in RTL: key import by KW and KWP (descriptor ALG 3 and 4, :doc:`formats`, "Key
import descriptor"), AES-CMAC (descriptor ALG 1, :doc:`formats`, "CMAC descriptor (ALG
1)") and AES-XTS (descriptor ALG 2, :doc:`formats`, "XTS descriptor (ALG 2)"), with the
``jice_top`` parameters ``KWRAP_EN``, ``CMAC_EN``, ``XTS_EN`` and ``CHAINS`` and their
elaboration checks, which both shipped configurations set to ``KWRAP_EN`` = 1, ``CMAC_EN``
= 1 and ``CHAINS`` 16 (zonal-gateway) and 4 (body-controller), ``XTS_EN`` 1 at
zonal-gateway and 0 at body-controller (where XTS descriptors end with
``DESC_MALFORMED``), so CFG2 reads KWRAP_EN 1, CMAC_EN 1, XTS_EN 1 or 0 and CHAINS 16 or
4; and the key-load port's wider ports ``key_req_usage_i`` (2 bits), ``key_req_key2_i``
(256 bits) and ``key_rsp_status_o`` (3 bits): an INSTALL with usage GCM, KEK, (with
``CMAC_EN``) CMAC or (with ``XTS_EN``) XTS is carried out; one with usage XTS without
``XTS_EN``, XTS with AES-192, or XPN with usage other than GCM is answered ``BAD_USAGE``
(4); an XTS install takes Key2 from ``key_req_key2_i`` and is answered ``BAD_KEY2`` (5)
when Key2 equals Key1 over the key size; other usages ignore ``key_req_key2_i``.
``sw/jice_regs.h`` has the CFG2 field names (``JICE_CFG2_KWRAP_EN_BIT``,
``JICE_CFG2_CHAINS_LSB`` and the CMAC and XTS bits). ``sw/jice_drv.h`` has the
declarations below except the CMAC ones (``struct jice_cmac_job``, ``jice_cmac_post``);
``jice_desc_post`` posts the GCM jobs
(and any ``alg`` its caller sets), ``jice_import_post`` imports and ``jice_xts_post`` XTS
jobs, and every completion is read by ``jice_cpl_poll``.

Parameters of ``jice_top`` added (checked at elaboration):

====================  =================================================  ==================
Parameter             Meaning                                            Range
====================  =================================================  ==================
CMAC_EN               AES-CMAC built                                     0, 1
XTS_EN                AES-XTS built (needs AES_KS_MASK with 128 or 256   0, 1
                      and GHASH_LANES >= 2)
KWRAP_EN              key import by AES key wrap (KW, KWP) built         0, 1
CHAINS                chains of the chain unit (:doc:`units/chain`)      2..16 when any of
                                                                         the three is 1
====================  =================================================  ==================

Shipped values: zonal-gateway CMAC_EN 1, XTS_EN 1, KWRAP_EN 1, CHAINS 16; body-controller
CMAC_EN 1, XTS_EN 0, KWRAP_EN 1, CHAINS 4. CFG2 reads them back (:doc:`registers`). As
built, all four take these values in the ``cfg/`` files.

What an integrator sets for XTS: ``XTS_EN`` = 1 with ``AES_INV_EN`` = 1 (decryption runs
the inverse cipher under Key1's inverse-cipher key), ``GHASH_LANES`` >= 2 (Key2 is kept in
the context's H-power word, 256 bits), ``AES_KS_MASK`` with AES-128 or AES-256 (XTS-AES-128
and XTS-AES-256; an XTS install with AES-192 is answered ``BAD_USAGE``) and ``CHAINS`` 2 ..
16 (each XTS job in flight holds one chain for its tweaks); a configuration that breaks one
of these does not elaborate. Software reads CFG2.XTS_EN (``jice_algs_get``) before it posts
an XTS job; ``jice_xts_post`` refuses the job (``JICE_EINVAL``) when CFG2.XTS_EN is 0. With
``XTS_EN`` = 0 an ALG 2 descriptor ends with ``DESC_MALFORMED``.

Key-load port: ``kreq_t`` gains ``usage`` (2 bits) and ``key2`` (256 bits) and ``krsp_t``'s
status becomes 3 bits (``BAD_USAGE`` = 4, ``BAD_KEY2`` = 5) (:doc:`formats`, "Key-load
port"). An HSM written for the first release drives ``usage`` and ``key2`` with zeros and
gets the same responses as before.

Software. ``sw/jice_regs.h`` stays generated from ``jice_reg_pkg`` (the CFG2 and CTX_STATUS
fields above come with it). ``sw/jice_drv.h`` adds, names and arguments (``sw/jice_drv.c``
has the code of all but the CMAC ones, which are not yet written):

.. code-block:: c

   enum jice_alg   { JICE_ALG_GCM = 0, JICE_ALG_CMAC = 1, JICE_ALG_XTS = 2,
                     JICE_ALG_KW_IMPORT = 3, JICE_ALG_KWP_IMPORT = 4 };
   enum jice_usage { JICE_USE_GCM = 0, JICE_USE_CMAC = 1, JICE_USE_XTS = 2,
                     JICE_USE_KEK = 3 };
   /* enum jice_status adds JICE_ST_PN_INVALID = 11, JICE_ST_REPLAY = 12 (inline status
      codes of today) and JICE_ST_UNWRAP_FAIL = 13; the error phases add JICE_PH_BLOB = 11 */

   /* One key import, serialized by jice_import_post into the 64-byte descriptor. */
   struct jice_import {
     uint8_t kek_ctx;      /* CTX: the KEK context */
     uint8_t tgt_ctx;      /* TGT_CTX: the target context, not kek_ctx */
     uint8_t padded;       /* 0 KW (ALG 3), 1 KWP (ALG 4) */
     uint8_t key_size;     /* 0 AES-128, 1 AES-192, 2 AES-256 */
     uint8_t usage;        /* enum jice_usage */
     uint8_t xpn;          /* extended packet numbers, usage GCM only */
     uint16_t policy;      /* usage policy of the target */
     uint8_t ssci[4];      /* XPN: SSCI, first byte first; zero otherwise */
     uint8_t irq;          /* completion counts toward the queue interrupt */
     uint64_t cookie;
     uint64_t blob_ptr;    /* wrapped blob, any byte alignment */
     uint32_t blob_len;    /* jice_import_blob_len() of the attributes */
   };

   struct jice_algs { uint8_t cmac, xts, kwrap, chains; };

   /* Reads CFG2: which algorithms the configuration has. */
   int jice_algs_get(struct jice_dev *dev, struct jice_algs *algs);
   /* The blob length that the attributes need (0 when KW cannot wrap them). */
   uint32_t jice_import_blob_len(uint8_t padded, uint8_t key_size, uint8_t usage,
                                 uint8_t xpn);
   /* Posts an import descriptor to queue q; JICE_EINVAL when the attributes or the blob
      length are not allowed, JICE_EFULL when the ring is full. */
   int jice_import_post(struct jice_dev *dev, unsigned q, const struct jice_import *imp);

``struct jice_job`` gains ``uint8_t alg`` (``enum jice_alg``, 0 for the GCM jobs of today)
and ``struct jice_ctx_info`` gains ``uint8_t usage`` (CTX_STATUS[9:8]).

CMAC and XTS (:doc:`formats`, "CMAC descriptor (ALG 1)" and "XTS descriptor (ALG 2)"),
names and arguments only:

.. code-block:: c

   /* enum jice_status adds JICE_ST_KEY_REFUSED = 14; the key-load responses of the HSM
      side add BAD_KEY2 = 5 (XTS Key1 equal to Key2) */
   enum jice_du_size { JICE_DU_WHOLE = 0, JICE_DU_512 = 1, JICE_DU_4K = 2 };

   /* One CMAC job. */
   struct jice_cmac_job {
     uint8_t ctx;          /* a CMAC context */
     uint8_t verify;       /* 0 generate, 1 verify */
     uint8_t mac_len;      /* TAG_LEN, 4 .. 16 */
     uint8_t irq;
     uint64_t cookie;
     uint64_t msg;         /* SRCPTR: the message, or its SG list with msg_sg */
     uint32_t msg_len;     /* PLDLEN, 0 .. 2^24 - 1 */
     uint8_t msg_sg;       /* SRC_SG */
     uint16_t msg_sg_cnt;  /* SGCNT[19:10] */
     uint64_t mac_dst;     /* DSTPTR: generate, mac_len bytes; 0 on verify (the expected
                              MAC follows the message in the source) */
   };

   /* One XTS job. */
   struct jice_xts_job {
     uint8_t ctx;          /* an XTS context */
     uint8_t decrypt;
     uint8_t du_size;      /* enum jice_du_size */
     uint8_t irq;
     uint8_t tweak[16];    /* tweak value of the first data unit, little-endian bytes */
     uint64_t cookie;
     uint64_t src, dst;    /* or SG lists with src_sg, dst_sg */
     uint32_t len;         /* PLDLEN, at least 16; the last unit at least 16 bytes */
     uint8_t src_sg, dst_sg;
     uint16_t src_sg_cnt, dst_sg_cnt;
   };

   /* Serialize and post; JICE_EINVAL when a field breaks the descriptor rules (a CMAC
      MAC length outside 4..16, an XTS length or last unit below 16 bytes, XTS on a
      configuration without it), JICE_EFULL when the ring is full. */
   int jice_cmac_post(struct jice_dev *dev, unsigned q, const struct jice_cmac_job *job);
   int jice_xts_post(struct jice_dev *dev, unsigned q, const struct jice_xts_job *job);
   /* The tweak value of data unit u of a job: tweak + u, as the engine counts. */
   void jice_xts_tweak_add(uint8_t out[16], const uint8_t tweak[16], uint32_t u);

CMAC and XTS completions are polled with ``jice_cpl_poll`` like every completion; a CMAC
job's completion can come before those of jobs posted earlier on other queues (ring order
holds per queue). No function reads or writes a key: CMAC keys and XTS key pairs come from
the HSM over the key-load port (an XTS INSTALL carries Key2 in ``key2``) or by key import. The
completion of an
import is polled with ``jice_cpl_poll`` like every completion. No driver function reads or
writes a key: keys still reach the engine only from the HSM, over the key-load port or
wrapped under a KEK that the HSM installed.
