Tag unit: ``jice_tag``
======================

The tag unit forms each job's tag T = MSB_t(GHASH_H(A, C) XOR E(K, J0)) (NIST SP 800-38D,
sections 7.1 and 7.2), truncates it to the job's tag length, checks it against the expected
tag of a decryption in constant time, and hands one result per job to each channel's output
sequencer in job order.

The section "Chain MAC compare" (AES-CMAC) is built in RTL with the parameter ``CMAC_EN``
and connected at ``jice_top`` (the set from the formatter's chain unit, the MAC from the
route stage, the results to the write DMA); the top-level CMAC tests exercise it. The other
sections describe the built unit.

.. contents::
   :local:

Files
-----

==================  ==================================================================
File                Content
==================  ==================================================================
``jice_tag.sv``     the unit: per-slot E(K,J0) and expected-tag registers, combine and
                    truncation, two result FIFOs, compare and output registers
``tag.f``           file list (paths from the repository root)
==================  ==================================================================

Parameters
----------

=============  =======  ==================================================================
Parameter      Default  Meaning and elaboration checks
=============  =======  ==================================================================
``NUM_SLOTS``  24       job slots of both channels, 2 .. ``MAX_SLOTS`` (32); the per-slot
                        arrays are ``NUM_SLOTS`` x 128 bits, at most 4,096, so flops
``LA_DEPTH``   16       result FIFO depth of the look-aside channel (``JOB_SLOTS``),
                        1 .. 30
``IL_DEPTH``   8        result FIFO depth of the inline channel (``INLINE_FRAMES``), 1 .. 30
``CMAC_EN``    1        the chain MAC compare is built ("Chain MAC compare"); its result
                        FIFO holds ``NUM_SLOTS`` - ``IL_DEPTH`` words of 150 bits, at most
                        4,096 bits (checked)
=============  =======  ==================================================================

The result FIFOs are flops, and each must stay within the specification's limit of 4,096
bits for an array outside a RAM wrapper (:doc:`../architecture`, "Memories"): a word is 134
bits, so ``LA_DEPTH`` and ``IL_DEPTH`` are checked at elaboration to be at most 30. The
arrays of the shipped configurations:

==========================  ==================  ==================
Array                       zonal-gateway       body-controller
==========================  ==================  ==================
E(K,J0) per slot            32 x 128 = 4,096    8 x 128 = 1,024
expected tag per slot       32 x 128 = 4,096    8 x 128 = 1,024
look-aside result FIFO      24 x 134 = 3,216    4 x 134 = 536
inline result FIFO          8 x 134 = 1,072     4 x 134 = 536
CMAC result FIFO            24 x 150 = 3,600    4 x 150 = 600
==========================  ==================  ==================

None is over the limit, so none is behind a RAM wrapper; ``jice_ram_1r1w`` would keep any of
them in flops as well (it maps only arrays over 4,096 bits to macros, :doc:`common`, "ASAP7
mapping"). Flop storage also lets a popped word be zeroed in its pop cycle, with no write
port to share and no read data register that keeps a copy ("Key material" below).

Interface
---------

.. code-block:: systemverilog

   module jice_tag #(
     parameter int unsigned NUM_SLOTS = 24,
     parameter int unsigned LA_DEPTH  = 16,
     parameter int unsigned IL_DEPTH  = 8,
     parameter bit          CMAC_EN   = 1'b1
   ) (
     input  logic clk_i, input logic rst_ni,
     // route stage: E(K,J0) with direction and tag length, at the job's J0 token
     input  logic                  ekj0_valid_i,
     input  jice_pkg::tag_ekj0_t   ekj0_i,
     // route stage: expected tag of a decryption, at the job's TAG token
     input  logic                  exp_valid_i,
     input  jice_pkg::tag_exp_t    exp_i,
     // GHASH: final sum of each job, or the NULL status of a failed job, in channel order
     input  logic                  sum_valid_i,
     input  jice_pkg::gh_sum_t     sum_i,
     // results per channel (index jice_pkg::CH_LA = 0, CH_IL = 1), job order, valid/ready
     output logic [1:0]            res_valid_o,
     input  logic [1:0]            res_ready_i,
     output jice_pkg::tag_res_t    res_o [2],
     // chain unit, route stage, write DMA: "Chain MAC compare"
     input  logic                    cmac_set_valid_i,
     input  jice_pkg::tag_cmac_t     cmac_set_i,
     input  logic                    cmac_mac_valid_i,
     input  jice_pkg::tag_cmac_mac_t cmac_mac_i,
     output logic                    mres_valid_o,
     input  logic                    mres_ready_i,
     output jice_pkg::chain_res_t    mres_o
   );

Port rules:

* No backpressure on ``ekj0_*``, ``exp_*`` and ``sum_*``; each may come in any cycle, all
  three in the same cycle.
* A job's E(K,J0) comes before its sum (the J0 token precedes the job's GHASH tokens, and
  the sum follows its LEN by at least the GHASH latency). A NULL-ended job may have no
  E(K,J0) (a job that failed before its J0 token).
* A decryption that ends normally has exactly one expected tag, before or after its sum; a
  NULL-ended job has none (a job's last token is its TAG or its NULL, never both). The
  route stage sends the expected tag zero beyond the tag length; the unit masks it again at
  its write, so bits beyond the tag length never reach the compare.
* A slot is not reused before its job's result has been taken (the output sequencer takes
  the result before the job completes), so a slot's E(K,J0) and expected tag are never
  overwritten while in use (asserted).
* Per channel, at most ``LA_DEPTH`` / ``IL_DEPTH`` sums are waiting or queued (the channel's
  jobs in flight); overflow is asserted.
* ``res_valid_o[c]``/``res_ready_i[c]`` are valid/ready: ``res_o[c]`` is held until taken.

Structure
---------

.. code-block:: text

   ekj0_i --> E(K,J0)[slot], dir[slot], tag_len[slot], valid[slot]   (flops)
   exp_i  --> exp[slot] = tag AND mask(tag_len[slot]), exp_valid[slot] (flops)
   sum_i  --> combine: (sum XOR E(K,J0)[slot]) AND mask(tag_len) --> result FIFO[chan]
                      (jice_fifo, flops, 134-bit entries)                |
              head --> dir[head.slot], tag_len[head.slot], compare with exp[head.slot]
                                                            --> output register --> res_o[chan]

Combine (cycle of ``sum_valid_i``). The entry pushed into the FIFO of ``sum_i.chan`` is
{slot, ``aborted``, word}: the word is the truncated tag (sum XOR E(K,J0)) AND mask, where
the mask keeps bytes 0 .. tag_len-1 (byte *k* at bits [127-8k -: 8]), that is bits
[127 : 128 - 8 tag_len], zero below; for an aborted entry it is the NULL status and phase
(``sum[7:0]`` and ``sum[11:8]``) in bits [11:0] and zero above, so an aborted entry holds no
tag bit. The direction and tag length are not queued: the head reads them from its slot's
registers, which the job's J0 token wrote and which stay until the slot's next J0 token; that
comes only after the slot's release, which is the result's load below (asserted: a head entry
that is not aborted finds its slot's E(K,J0) still held).

Head of each channel's FIFO (first word fall-through), one result per cycle:

=============================  ===================================================
Head entry                     Result (loaded into the output register)
=============================  ===================================================
aborted                        status and phase of the NULL, tag length 0, tag 0
encryption                     ``ST_OK``, ``PH_NONE``, tag length, tag
decryption, expected tag held  compare: ``ST_OK`` with the tag when equal,
                               ``ST_AUTH_FAIL`` with tag 0 otherwise; ``PH_NONE``
decryption, no expected tag    waits (later entries of the channel wait behind it)
=============================  ===================================================

The output register of a channel loads when it is empty or being taken; loading pops the
FIFO head, clears the slot's expected-tag valid flag and writes zeros over the slot's
E(K,J0) and expected tag (a new value for the slot in the same cycle wins, although the port
rules exclude it for E(K,J0)). Aborted jobs thus free their state with their result.

Key material. No E(K,J0), expected tag or computed tag of a job stays in the unit once its
result has been taken: the per-slot registers are zeroed at the slot's release (above), the
result FIFOs zero each word as it is popped (``jice_fifo`` ``CLEAR_ON_POP``; the computed tag
of a failed decryption is a valid tag for the forged data and never leaves the unit), and an
output register that is taken with no next result loads zeros. Each costs one more register
load per job and no cycle.

Constant-time compare. The check is (computed XOR expected), OR-reduced over all 128 bits in
one cycle, for every byte of the tag length at once (both operands are zero beyond the tag
length: the computed tag masked at the combine, the expected tag at its write); no early
exit, and the
cycle in which a result is produced depends only on when the sum and the expected tag
arrived and on ``res_ready_i``, never on the tag values. The result's tag field is selected
by the compare with an AND mask, not by a branch.

Latency
-------

* ``sum_valid_i`` at cycle t: entry at the FIFO head at t+1, ``res_valid_o`` at t+2, when
  the output register is free and, for a decryption, the expected tag arrived by t.
* An expected tag arriving at cycle e after the sum: ``res_valid_o`` at e+2 at the earliest.
* Throughput: one result per cycle per channel.

Timing. Measured at zonal-gateway with ``make synth-unit UNIT=jice_tag CONFIG=zonal-gateway``
(synthesis and OpenSTA at the slow corner, no wires; :doc:`../synthesis`), on the unit as it
was with 152-bit result FIFO entries that carried the direction and tag length and were
compared under the tag-length mask at the head (not repeated since; the head now reads the
direction and tag length from the slot registers beside its expected-tag read, and the
compare has no mask): 60,672 cells, of
which about 10,000 flops (the per-slot E(K,J0) and expected tags and the two result FIFOs),
setup met with a worst slack of +604 ps (the sum input through the combine and truncation
into a result FIFO entry) and +902 ps between registers (FIFO read pointer through the
compare to the output register, 21 cells).

ICV latency. Cycle T: a job's last TEXT token at the GHASH input (``jice_ghash`` ``in_i``,
the route stage's output register). The sum is on ``sum_valid_i`` at T+5 .. T+7 at
``MUL_STAGES`` = 2 (:doc:`ghash`, section "Latency"), so the tag result is at the output
sequencer (``res_valid_o``, an encryption, output register free) at:

=================================  ===================  ===================
last TEXT at the GHASH input (T)   MUL_STAGES = 2       MUL_STAGES = 3
to ``res_valid_o``
=================================  ===================  ===================
tail of n >= MUL_STAGES blocks     T+7                  T+8
LEN alone after a full group       T+8                  T+10
worst case (both channels)         T+9                  T+12
=================================  ===================  ===================

Both shipped configurations have ``MUL_STAGES`` = 2: the tag reaches the output sequencer
within 9 cycles of the last TEXT at the GHASH input, which leaves 7 of the requirement's 16
cycles from the last payload beat to the ICV for the sequencer's end record and the egress
(the last payload beat itself leaves the egress after cycle T). The figures are those of the
design. The GHASH part (LEN to ``sum_valid_o`` in 2 + ``MUL_STAGES`` + d cycles, so
T+5 .. T+7) is checked on every sum, as a bound and for eligible jobs as the exact value, by
the GHASH unit tests of ``make test TESTS='^ghash'``. The tag unit's 2 cycles and the inline
egress are not measured by a test of this release.

Reset
-----

``rst_ni`` clears the valid flags (per-slot expected tag, FIFOs, output registers). Data
registers are not reset; a slot's data is read only while its valid flag is set.

Assertions
----------

* Inputs known with their valids; slots < ``NUM_SLOTS``; tag length of E(K,J0) one that
  SP 800-38D allows (``tag_len_ok``).
* E(K,J0) not written over a slot that holds one; expected tag not written over one; an
  expected tag only for a decryption slot.
* A non-aborted sum only for a slot that holds its E(K,J0); a non-aborted head entry only
  for a slot that still holds it (the direction and tag length read at the head).
* No push into a full result FIFO (the depths bound the jobs in flight).
* ``res_o`` handshakes (``JICE_ASSERT_HS``); ``res_o`` known while valid.
* A popped result FIFO word is zero in the next cycle unless pushed again (in
  ``jice_fifo``).

Verification notes
------------------

The tag unit is covered by the top-level tests; its expected values come from the reference
model (tags of every length, AUTH_FAIL, aborted jobs in every phase, expected tag before and
after the sum).

Expected tag after the sum. Both channels can bring a decryption's expected tag after its
sum. A job's TAG token follows its LEN token in the channel's order, and both take the same
path (formatter output register, AES, route stage), so the expected tag is on
``exp_valid_i`` X cycles after the LEN was at the GHASH input, X being the spacing of the two
tokens at the route stage's output (their spacing at the formatter with the unrolled AES;
with the iterative AES a bypass token also waits behind older cipher blocks). The sum follows
that LEN by 2 + ``MUL_STAGES`` + d cycles (:doc:`ghash`, "Latency"; 4 .. 6 at
``MUL_STAGES`` = 2) and is at the FIFO head one cycle later, so the head waits when
X > 2 + ``MUL_STAGES`` + d, that is X >= 5 .. 7 at ``MUL_STAGES`` = 2. X is 1 when nothing
comes between the two tokens, but:

* look-aside: the token arbiter gives a cycle to an inline token first and to an HKEY
  request next (:doc:`fmt`, "Token arbiter and output register"), and the TAG token, the
  job's last, takes an output-buffer credit while the LEN of a decryption takes none. Four
  or more inline tokens between a decryption's LEN and TAG (an inline frame issued at line
  rate), or a look-aside output buffer whose credits are all taken when the TAG is due (the
  job's TEXT blocks still in the AES or in the buffer behind a slow write), delay the TAG
  past the sum;
* inline: a receive frame's LEN and TAG are consecutive inline tokens at strict priority;
  the TAG, the frame's last token, takes an inline output-buffer credit and the LEN none, so
  the TAG is late when the inline output buffer is full as it is due (egress backpressure),
  or when the AES input does not take it.

The head then waits for the expected tag ("Latency") and the result follows at e+2. Cover
properties: ``c_late_exp_la`` and ``c_late_exp_il`` (cycles in which a channel's head is a
decryption waiting for its expected tag). Hit in the suite (runs with coverage of the
top-level tests): ``c_late_exp_la`` by ``top_il_random``,
``top_il_keys`` and ``top_il_reset`` in both configurations and by ``top_read_reorder`` at
body-controller (no inline traffic there: the TAG waits for a look-aside credit);
``c_late_exp_il`` by ``top_il_random`` and ``top_il_reset`` in both configurations and by
``top_il_keys`` at body-controller. The results of those jobs and frames are checked against
the reference model like every other. The coverage plan requires both points in both
configurations (``dv/coverage/cover_points.txt``); no test aims at them on purpose.

Chain MAC compare
-----------------

Built with ``CMAC_EN`` (``CMAC_EN`` = 0 ties ``mres_valid_o`` to 0 and ignores the
set and the MAC, asserted never to come). AES-CMAC (NIST SP 800-38B, sections 6.2 and 6.3;
:doc:`cmac`) truncates the MAC and, on verify, compares it with the expected MAC in
constant time in this unit. The MAC C_n comes from the route stage (the CMAC job's MAC
token, ``comp.mac``), not from GHASH; the job's direction, tag length and expected MAC come
earlier from the formatter's chain unit; the result goes to the write DMA's detached intake
(:doc:`wdma`, "Next release: detached chain jobs and the MAC write"), not to an output
sequencer, so the look-aside result FIFO, which holds GCM results in GHASH sum order, is
not used for CMAC jobs.

.. code-block:: systemverilog

   // chain unit: the job's direction, tag length (4..16) and expected MAC, once per job,
   // before its MAC; clr = 1 clears the slot (the job ended before its MAC token)
   input  logic                    cmac_set_valid_i,   // no backpressure
   input  jice_pkg::tag_cmac_t     cmac_set_i,
   // route stage: C_n of the job's MAC token, at least L + 1 cycles after the set
   input  logic                    cmac_mac_valid_i,   // no backpressure
   input  jice_pkg::tag_cmac_mac_t cmac_mac_i,
   // results to the write DMA, valid/ready, in MAC order
   output logic                    mres_valid_o,
   input  logic                    mres_ready_i,
   output jice_pkg::chain_res_t    mres_o

Rules:

* The set writes the slot's registers that a GCM job's J0 and TAG tokens write: direction
  and tag length, and on verify the expected-tag register (masked to the tag length) with
  its valid flag. A CMAC job has no J0 or TAG token, so the registers have one writer per
  job (asserted, as for GCM). ``clr`` = 1 clears the slot's registers and valid flags.
* MAC (cycle *t*): the truncated MAC T = C_n AND mask(tag length of the slot), and on verify
  the compare (T XOR expected, OR-reduced over 128 bits in one cycle, both zero beyond the
  tag length): the constant-time compare of "Constant-time compare", on its own XOR and OR
  tree so that it never delays a GCM result. At *t* + 1 the result {slot, ``ST_OK`` or (verify,
  not equal) ``ST_AUTH_FAIL``, ``PH_NONE``, ``nbytes`` = tag length on generate and 0 on
  verify, ``data`` = T on generate and 0 on verify} is pushed into the CMAC result FIFO
  and the slot's registers are zeroed (the slot's release for this unit).
* CMAC result FIFO: ``jice_fifo`` of ``chain_res_t`` words (150 bits), flops,
  ``CMAC_DEPTH`` = ``NUM_SLOTS`` - ``IL_DEPTH`` deep (the look-aside slots: at most one
  result per look-aside job; zonal-gateway 24 x 150 = 3,600 bits), checked at elaboration
  to stay within 4,096 bits; ``CLEAR_ON_POP`` (a verify's computed MAC never enters it; a
  generate's MAC is written to memory and leaves the unit there). The head is offered on
  ``mres_*``; the write DMA takes it once the slot's in-order part has passed (its
  ``det_seen``), so the head may wait.
* Latency: ``cmac_mac_valid_i`` at *t*, ``mres_valid_o`` at *t* + 2 when the FIFO is empty.
* Result register: the result formed at *t* is registered (valid flag reset) and pushed at
  *t* + 1; the register loads zeros in the cycle after (no MAC stays in it). The set and the
  MAC never come for one slot in the same cycle (asserted). The direction and tag length
  stay in the slot's registers after the release (they are not secret); the expected MAC and
  its valid flag are zeroed.

Key material: the slot registers are zeroed at the result's push or at a ``clr``; the
FIFO word at its pop (rows in :doc:`cmac`, "Key material"). Added assertions: a
``cmac_mac`` only for a slot that had a set with ``clr`` = 0 and no MAC since; on verify
only with the slot's expected tag held; no push into a full CMAC FIFO; ``mres_o``
handshake and known while valid. Built, with these: a set with ``clr`` = 0 only for a slot
without a held set, E(K,J0) or expected tag, and no J0 or TAG token of a slot with a held
set (one writer of the slot's registers per job); a ``clr`` only for a slot with a held set;
a set's tag length 4 .. 16 and its expected MAC zero beyond it; a result with a MAC only
with ``ST_OK`` and 4 .. 16 bytes. Cover points: ``c_cmac_gen``, ``c_cmac_ver_ok``,
``c_cmac_ver_fail``, ``c_cmac_clr``, ``c_cmac_wait`` (the head waiting for the write DMA);
not yet in the coverage plan.
