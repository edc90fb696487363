GHASH unit: ``jice_ghash``
==========================

The GHASH unit computes GHASH_H(A, C) of every job of the token stream (NIST SP 800-38D,
section 6.4) in the q-way modified Horner form of "High-Throughput GCM VLSI Architecture for
IEEE 802.1ae Applications", section III, hashes the non-96-bit IVs of the formatter, and
lends its multipliers to the H-power unit. It sends each job's sum, or the NULL status of a
failed job, to the tag unit in channel order.

.. contents::
   :local:

Files
-----

==========================  ==============================================================
File                        Content
==========================  ==============================================================
``jice_ghash.sv``           unit top: input register, job-slot H-power RAM, its read
                            arbitration and entry clears, close sequence number, zeroize
                            scrub, instances
``jice_ghash_chan.sv``      one channel: group collection, alignment, pending FIFO
``jice_ghash_issue.sv``     issue arbiter, the four data accumulator slots (H powers,
                            accumulators, issue counters), lane operands, sum register
``jice_ghash_lanes.sv``     lane operand registers, the q lane multipliers, lane sum and
                            the two reductions, control fields beside the data
``jice_ghash_ivh.sv``       IV hash and multiplier side port (spare-lane users), their
                            round robin
``jice_gf128_kmul.sv``      Karatsuba-Ofman 128 x 128 carry-less multiplier, pipelined
``jice_gf128_red.sv``       reduction of a 255-bit product by x^128 + x^7 + x^2 + x + 1
``ghash.f``                 file list (paths from the repository root)
==========================  ==============================================================

Parameters
----------

==============  =========  ===================================================================
Parameter       Default    Meaning and elaboration checks
==============  =========  ===================================================================
``LANES``       4          q, the number of lanes: 2 .. ``MAX_LANES`` (4). Zonal-gateway 4,
                           body-controller 2.
``MUL_STAGES``  2          ``GF_MUL_STAGES``, cycles from a lane's operand registers to its
                           reduced product: 1 .. ``LANES`` (the requirement's check); also
                           ``GH_JOB_GAP`` at least the value the section "Spacing
                           rule" gives for it.
``NUM_SLOTS``   24         job slots of both channels (``JOB_SLOTS + INLINE_FRAMES``),
                           2 .. ``MAX_SLOTS``; the depth of the job-slot H-power RAM.
==============  =========  ===================================================================

Interface
---------

.. code-block:: systemverilog

   module jice_ghash #(
     parameter int unsigned LANES      = 4,
     parameter int unsigned MUL_STAGES = 2,
     parameter int unsigned NUM_SLOTS  = 24
   ) (
     input  logic clk_i, input logic rst_ni,
     // token input from the route stage: one per cycle at most, no backpressure
     input  logic                        in_valid_i,
     input  jice_pkg::gh_in_t            in_i,
     // job-slot H-power RAM write port (formatter): H^1 at [127:0], H^k at [128(k-1) +: 128]
     input  logic                        hp_we_i,
     input  logic [jice_pkg::SLOT_W-1:0] hp_slot_i,
     input  logic [jice_pkg::HPOW_W-1:0] hp_data_i,     // only LANES*128 bits used
     // IV-hash port (formatter): padded IV blocks, then the IV length block with ivh_last_i
     input  logic                        ivh_valid_i,
     output logic                        ivh_ready_o,
     input  logic [jice_pkg::SLOT_W-1:0] ivh_slot_i,
     input  logic [127:0]                ivh_data_i,
     input  logic                        ivh_last_i,
     output logic                        ivh_done_o,    // one-cycle pulse: J0 ready
     output logic [127:0]                ivh_j0_o,
     // multiplier side port (H-power unit): product a*b in GF(2^128), results in order
     input  logic                        mul_valid_i,
     output logic                        mul_ready_o,
     input  logic [127:0]                mul_a_i,
     input  logic [127:0]                mul_b_i,
     output logic                        mul_rsp_valid_o,
     output logic [127:0]                mul_rsp_o,
     // final sum of each job to the tag unit, in channel order; no backpressure
     output logic                        sum_valid_o,
     output jice_pkg::gh_sum_t           sum_o,
     // zeroize scrub (key-load sequencer): request pulse, done pulse
     input  logic                        scrub_req_i,
     output logic                        scrub_done_o
   );

Port rules (the neighbours' contract; assertions check those marked [checked]):

* ``in_i`` is driven from the route stage's output register: the job-slot RAM read address
  is taken from ``in_i.slot`` in the cycle of the token.
* Per channel, a job's GHASH tokens are its AAD blocks, its TEXT blocks and LEN, or a NULL
  that ends the job early; the first has ``first`` set, no other has [checked]. A NULL with
  ``first`` set is a job of its own. A job's GHASH stream never holds both LEN and NULL
  [checked: a token without ``first`` only while the channel has a job open]. ``in_i`` is
  known with ``in_valid_i`` [checked].
* ``in_i.slot`` < ``NUM_SLOTS`` [checked]; a job keeps one slot for all its tokens.
* The formatter writes a job's H powers through ``hp_*`` at least one cycle before the job's
  first GHASH token reaches ``in_i`` and at least one cycle before its first IV-hash block;
  it does not write a slot while a job of that slot is in flight. A read and a write of one
  address in the same cycle return the old word (``jice_ram_1r1w``).
* The spacing rule ``jice_pkg::GH_JOB_GAP`` holds [checked twice: on the stream, as
  ``GH_JOB_GAP`` + 1 or more cycles from a job's LEN or NULL to the first token of the
  channel's job after next, and as "accumulator slot free at a job's first token"].
* ``ivh_valid_i``/``ivh_ready_o`` and ``mul_valid_i``/``mul_ready_o`` are valid/ready
  handshakes [checked: valid and payload held until taken]. ``ivh_slot_i`` is held for the
  whole IV hash [checked]. ``ivh_ready_o`` and ``mul_ready_o`` come from registers.
* ``mul_rsp_valid_o``, ``ivh_done_o`` and ``sum_valid_o`` have no backpressure: the receiver
  takes them in the cycle they are valid (the registers behind them are zeroed in the next
  cycle, section "Key material").
* ``scrub_req_i`` is a one-cycle pulse while no scrub runs [checked]; ``scrub_done_o`` pulses
  once per request.

Bit order
---------

A block's bit 0 in SP 800-38D (the leftmost bit, the coefficient of x^0) is bit [127] of the
register; register bit [127-i] is the coefficient of x^i. The multiplier reverses the wires
once at its input and once at its output; no logic depends on the order.

Structure
---------

.. code-block:: text

   in_i --> s1 register --> channel LA: collect (q-1 blocks) --> align --> pending FIFO (2)
     |                  \-> channel IL: collect (q-1 blocks) --> align --> pending FIFO (2)
     |                                        \ bypass (closing group)       |
     +--> H-power RAM read (first token) --> slot H registers (4 data + IV)   |
                                                        |                     v
   ivh_* --> IV block register ---\                     +----> issue arbiter (oldest ready)
   mul_* --> side FIFO (2) -------+--> spare-lane arbiter (lane 0)     |
                                                        v              v
                          lane operand registers: lane j = block x H^(q-j), lane 0 shared
                                                        |
                          q Karatsuba multipliers (MUL_STAGES, unreduced 255-bit products)
                                                        |
                     XOR of the group's lanes -> reduction -> accumulator / sum_o register
                     lane 0 alone             -> reduction -> IV accumulator / mul_rsp_o

Lanes. Lane *j* (0 .. q-1) multiplies by H^(q-j) of the issuing slot. A group of *n* blocks
(1 <= *n* <= q) occupies the *n* right-hand lanes q-n .. q-1: its block *k* (0 = oldest)
goes to lane q-n+k and so is multiplied by H^(n-k), and its first block carries the
accumulator (lane q-n). A full group uses all lanes with the accumulator in lane 0, as in
"High-Throughput GCM VLSI Architecture for IEEE 802.1ae Applications", section III; a tail
of *n* blocks uses H^n .. H. The power of each lane is fixed by the lane, and the tail
selection is which lanes take part and where the accumulator enters, so the H operand
multiplexer of a lane selects only the slot.

Lane 0 is used by the data stream only for groups of q blocks. In every other cycle it is
the spare lane: the IV hash and the multiplier side port use it, with the reduction of lane
0 alone.

Accumulator slots. Five: two per channel (ping-pong, index {channel, parity}) and one for
the IV hash. A data slot holds the job's H^1 .. H^q (flops, loaded from the RAM), the
accumulator (128 bits), the count of cycles since its last group issued, and a busy flag;
the job slot number travels with each group. Per channel a parity bit names the slot of the
current job; a token with ``first`` flips it. The slot is busy from the job's first token
until its last group (or its NULL) has issued.

Horner schedule
---------------

Blocks of a job (AAD, TEXT, then LEN; all masked, padded blocks) are gathered per channel:
the collect buffer holds up to q-1 blocks; the q-th block, or the LEN, closes the group.
The closing cycle aligns the group (the buffer and the closing block shifted into lanes
q-n .. q-1) and either issues it at once (bypass) or writes it into the channel's pending
FIFO. With Y the accumulator (zero for a job's first group):

* full group X1 .. Xq: Y' = (Y + X1) H^q + X2 H^(q-1) + ... + Xq H;
* tail of n blocks X1 .. Xn, the LEN block last: GHASH = (Y + X1) H^n + ... + Xn H.

No block count is needed in advance: a group is a tail exactly when the LEN closes it.

Worked example, q = 4. Lanes 0..3 multiply by H^4, H^3, H^2, H. A job with blocks
B1 .. B(4p+n) issues p full groups [B(4i+1) + Y | B(4i+2) | B(4i+3) | B(4i+4)] and one tail:

=====  ================================================  ====================================
n      tail group on lanes 0 .. 3                        sum
=====  ================================================  ====================================
1      [spare | - | - | LEN + Y]                         (Y + LEN) H
2      [spare | - | B(4p+1) + Y | LEN]                   (Y + B(4p+1)) H^2 + LEN H
3      [spare | B(4p+1) + Y | B(4p+2) | LEN]             (Y + B(4p+1)) H^3 + B(4p+2) H^2
                                                         + LEN H
4      [B(4p+1) + Y | B(4p+2) | B(4p+3) | LEN]           (Y + B(4p+1)) H^4 + ... + LEN H
=====  ================================================  ====================================

For example a job of 2 AAD blocks, 3 TEXT blocks and LEN (six blocks, p = 1, n = 2), with
the tokens on consecutive cycles t .. t+5 at ``in_i`` and no other traffic, MUL_STAGES = 2:
the blocks reach the collect stage at t+1 .. t+6; C2 at t+4 closes [A1 | A2 | C1 | C2],
which issues at t+4 with Y = 0; C3 waits in the collect buffer; LEN at t+6 closes
[- | - | C3 + Y | LEN], ready at t+6 because the first group's reduced sum is there from t+6
(issue + MUL_STAGES), and forwarded into lane 2's operand; the sum is on ``sum_o`` at t+9.

Recurrence. A group issued in cycle *t* has its reduced sum at the end of the lane pipeline
in cycle *t* + ``MUL_STAGES``; that value is forwarded into the accumulator lane's operand
register of the slot's next group in the same cycle and written into the slot's accumulator
for later issues. So a slot's groups issue at least ``MUL_STAGES`` cycles apart. A full
group closes at least q cycles after the previous group of its job, so a full group never
waits for its accumulator when ``MUL_STAGES`` <= q (the requirement's elaboration check),
only, at times, for the issue cycle; a tail of *n* < ``MUL_STAGES`` blocks waits up to
``MUL_STAGES`` - *n* cycles for its accumulator.

Issue arbiter
-------------

One data group (or NULL) issues per cycle. Candidates: the head of each channel's pending
FIFO and the group closing in the collect stage (bypass, only when its channel's FIFO is
empty and it is not its job's first token, whose H powers are being written that cycle; a
NULL needs no H powers and may bypass). A candidate is ready when it is a NULL, its job's
first group, or its slot's last issue is ``MUL_STAGES`` or more cycles ago. Among ready
candidates the oldest (by close order, a 4-bit close sequence number per entry) issues; the
bypass group is always the youngest. A NULL occupies the issue cycle with no lane, so that
its result leaves ``sum_o`` in channel order, ``MUL_STAGES`` + 1 cycles later like a sum.
The pending FIFO of a channel holds two groups (q blocks each, aligned, with slot, size,
last and fold flags and the close sequence number); overflow is asserted.

Bounds found by an exhaustive reachability search of this schedule (every legal token
sequence of two channels under the spacing rule, one token per cycle, q in {2, 3, 4},
``MUL_STAGES`` 1 .. q), and asserted in the RTL:

======================================  =======  =======  =======  =======
Bound                                   S = 1    S = 2    S = 3    S = 4
======================================  =======  =======  =======  =======
issue delay after close (d), any group  1        2        4        5
pending FIFO entries per channel        1        2        2        2
smallest ``GH_JOB_GAP`` that suffices   1        1        3        4
consecutive cycles with lane 0 used     2        2        2        2
======================================  =======  =======  =======  =======

(S = ``MUL_STAGES``; q = 2, 3 and 4 give the same figures where S <= q.) The search is an
analysis of the schedule, not a project test; the RTL assertions listed below check the
same bounds in every simulation.

Spacing rule
------------

Rule (``jice_pkg::GH_JOB_GAP`` = 4, kept by the formatter): per channel, at least 4 tokens of
the stream (any kind, either channel) lie between the last token of job *k* and the first
GHASH-bound token of job *k*+2. Job *k*+2 uses the accumulator slot of job *k*, and its
first token overwrites that slot's H powers; so job *k*'s last group must have issued by
then. Job *k*'s last token reaches the collect stage at cycle *c* and its last group closes
then (a decryption's TAG token comes later still, which only helps); job *k*+2's first token
reaches the collect stage at *c* + 5 or later, and the group of job *k* issues in that cycle
at the latest (the issue reads the slot's registers before the first token's write at the
end of the cycle). The search confirms that 4 suffices for every ``MUL_STAGES`` up to 4,
including both channels' tails competing for the issue cycle; the smallest sufficient value
per ``MUL_STAGES`` is in the table above. An elaboration check rejects a ``GH_JOB_GAP``
below that value.

The unit checks the rule twice, at the collect stage. On the stream: one token per cycle at
most, so ``GH_JOB_GAP`` tokens between job *k*'s last token and job *k*+2's first token put
that first token ``GH_JOB_GAP`` + 1 or more cycles after job *k*'s LEN or NULL (a
decryption's TAG, later than its LEN, only widens the gap); a saturating count per
accumulator slot of the cycles since its last job ended is checked at every token with
``first``. On the slots: at every token with ``first``, the slot of the new job is free or
frees in that cycle. The first check is the stricter: a NULL job issues in its own cycle
and frees its slot at once, so back-to-back NULL jobs closer than the rule pass the second
check and fail the first.

H powers
--------

The job-slot RAM (``jice_ram_1r1w``, ``NUM_SLOTS`` x ``LANES``*128 bits) is written through
``hp_*`` and read:

* for a token with ``first`` that is not a NULL, in the cycle it is at ``in_i``, at address
  ``in_i.slot``; the data comes out the next cycle, when the token is in the s1 register,
  and is written there into the H registers of the job's accumulator slot (the SRAM output
  goes straight into flops). The job's first group issues from the next cycle on;
* for an IV hash, in a cycle with no data read, at ``ivh_slot_i``; H^1 is written into the
  IV slot's H register.

A data read takes the port whenever it needs it; the IV read waits for a free cycle. Under
the spacing rule at most four data reads fall in any five consecutive cycles (two per
channel), so the IV read waits at most four cycles.

Lane operands and multiplier
----------------------------

Lane *j*'s operand registers load at issue: A = the group's block for lane *j*, XOR the
accumulator on the group's first lane (the forwarded sum when the slot's last issue was
exactly ``MUL_STAGES`` cycles ago, else the slot's accumulator register); B = H^(q-j) of the
slot. For the spare lane A and B come from the IV-hash or side-port user. Each operand is
registered as two halves for the low and high Karatsuba branches plus a duplicate copy for
the middle branch, so that no register bit drives more than one third of the multiplier
(the duplicates carry a keep attribute). Registers load only with a valid issue of the lane
(valid-driven enables).

``jice_gf128_kmul``: Karatsuba-Ofman recursion 128 -> 64 -> 32 -> 16 -> 8 bits (81 schoolbook
8 x 8 carry-less products), giving the unreduced 255-bit product. Pipeline registers (with
the stage valid as enable) are placed by ``MUL_STAGES``:

=============  ===============================  ==================================
MUL_STAGES     registers after                  XOR2 levels per stage (estimate)
=============  ===============================  ==================================
1              (none)                           29
2              the second combine level         14 / 15
3              the base products; the third     8 / 9 / 12
               combine level
4              base products; combine levels    8 / 6 / 6 / 9
               2 and 4
=============  ===============================  ==================================

Stage contents: pre-additions (4 XOR2 levels on the middle branch), 8 x 8 base products (an
AND and 3 XOR2 levels), four combine levels of about 3 XOR2 levels each (L + x^h(M + L + H)
+ x^2h H), then in the last stage the XOR of the group's lanes (2 levels for q = 4, lanes
not in the group masked), the reduction (``jice_gf128_red``: the 127 high bits folded twice
by x^7 + x^2 + x + 1, about 4 levels), and the operand forwarding (a 2:1 multiplexer and an
XOR into the operand register). At ASAP7's slow corner an XOR2 level with its wiring is
about 40-60 ps, so 15 levels take about 0.9 ns of the 2 ns cycle. The figures are design
estimates; synthesis timing is the check.

Measured at zonal-gateway (``LANES`` 4, ``MUL_STAGES`` 2) with ``make synth-unit
UNIT=jice_ghash CONFIG=zonal-gateway`` (synthesis and OpenSTA at the slow corner, no wires;
:doc:`../synthesis`): 100,619 cells, setup met with a worst slack of +760 ps (an input-port
path into the H-power RAM read address) and +1,192 ps between registers (into a lane 0
operand register, 17 cells).

Reductions. The group's lanes (lanes of the group, lane 0 only when it belongs to the group)
are XORed unreduced and reduced once; lane 0 is also reduced on its own for the spare-lane
users. The group's reduced sum goes to the slot accumulator (groups that are not the last)
or to the ``sum_o`` register (a job's last group), with chan, slot and ``aborted`` = 0. A
NULL gives ``aborted`` = 1 and ``sum`` = {116'b0, phase, status} from its token's data.

IV hash
-------

The IV-hash port hashes the padded IV blocks and the length block serially on the spare lane
with H (the IV slot's H^1): Y' = (Y + X) H, Y = 0 at the start, J0 = the last Y. One IV hash
at a time.

* ``ivh_ready_o`` (from registers) is high while the IV block register is empty and no
  hash's last block has been taken; the first block of a hash also starts the H^1 read of
  ``ivh_slot_i``.
* The block in the register issues on the spare lane when H^1 is loaded, the previous
  block's product is ``MUL_STAGES`` or more cycles old (its reduced value is forwarded), and
  the spare-lane arbiter grants it. Blocks are taken at one per ``max(2, MUL_STAGES)``
  cycles.
* The last block's reduced product is J0: ``ivh_j0_o`` (register) and a one-cycle
  ``ivh_done_o`` pulse, ``MUL_STAGES`` + 1 cycles after its issue; then the port is ready
  for the next hash.

A 64-byte IV (four blocks and the length block) takes about 5 x ``MUL_STAGES`` + 4 cycles
from its first block to ``ivh_done_o`` when the spare lane is free; the formatter overlaps it
with the previous job's stream.

Multiplier side port
--------------------

``mul_valid_i``/``mul_ready_o`` feed a two-entry FIFO (``jice_fifo``; ``mul_ready_o`` is its
registered not-full flag). The head issues on the spare lane when granted; its reduced lane-0
product is ``mul_rsp_o`` (register) with ``mul_rsp_valid_o``, ``MUL_STAGES`` + 1 cycles after
issue, so results come in request order. Minimum latency from the accepting edge to
``mul_rsp_valid_o``: ``MUL_STAGES`` + 2 cycles.

Spare-lane arbitration and no starvation
----------------------------------------

The spare lane is lane 0 in any cycle in which the issuing data group has fewer than q
blocks, or no data group issues. Data never waits for the spare-lane users. The IV hash and
the side port share the spare lane by round robin (a turn bit that passes to the other user
after each grant while both request).

Why the users are never starved: a data group of q blocks takes q tokens of one channel.
The reachability search above shows that lane 0 is used by data in at most 2 consecutive
cycles for every legal sequence (two channels can close full groups in two consecutive
cycles, and a third full group needs q more tokens of one channel, which come no earlier
than the next free cycle). So the spare lane is free at least once in every three cycles,
and a waiting user gets it within two free spare-lane cycles: the side FIFO head and the IV
block issue within 6 cycles of reaching the head of their queue, dependency waits of the IV
hash aside. Both bounds are asserted (a waiting counter per user).

Latency
-------

Cycle T: a job's last TEXT token at ``in_i``; LEN at T+1; the LEN in the collect stage at
T+2; the tail issues at T+2+d; ``sum_valid_o`` at T+3+d+``MUL_STAGES``. d is the issue
delay:

* d = 0 when the tail has ``MUL_STAGES`` blocks or more, or when its job's previous group
  issued ``MUL_STAGES`` cycles or more earlier, and no older group is waiting;
* d = ``MUL_STAGES`` - n for a tail of n < ``MUL_STAGES`` blocks right after a full group
  (LEN alone after the last TEXT closed a full group: d = ``MUL_STAGES`` - 1);
* d <= 2 (``MUL_STAGES`` = 2) and d <= 4 (``MUL_STAGES`` = 3) when both channels compete.

=================================  ===================  ===================
last TEXT at ``in_i`` (T) to       MUL_STAGES = 2       MUL_STAGES = 3
``sum_valid_o``
=================================  ===================  ===================
tail of n >= MUL_STAGES blocks     T+5                  T+6
LEN alone after a full group       T+6                  T+8
worst case (both channels)         T+7                  T+10
=================================  ===================  ===================

The architecture's ICV budget (LEN at T+1, tail issue after at most ``MUL_STAGES``, sum after
``MUL_STAGES`` more) gives T+5 and T+7; the unit takes one more cycle for the input register
and one for the output register, and the worst case adds the competition between channels.
With the tag unit's 2 cycles and the egress's 2, the ICV is on the wire by T+11
(``MUL_STAGES`` = 2) or T+14 (``MUL_STAGES`` = 3), within the 16 cycles after the last
payload beat, which itself leaves the egress after T.

A NULL: at ``in_i`` at cycle T, ``sum_valid_o`` (aborted) at T+2+d+``MUL_STAGES``.

Throughput: one token per cycle on ``in_i`` with any mix of the two channels, forever.

Key material
------------

No register or RAM word of the unit keeps H, a power of H, a GHASH sum or partial sum, or
an IV hash value of a job once the job has passed it. Each structure writes zeros into
itself through its normal load or write path after its last use, except the lane operand
registers and multiplier stages, which the zeroize scrub clears:

===============================  ==========================================================
Structure                        Cleared
===============================  ==========================================================
slot H powers and accumulator    in the cycle of the slot's last issue (its job's last group
(``jice_ghash_issue``)           or NULL) both load zeros; the H powers of a job starting on
                                 the slot in that cycle win. A NULL issues without waiting
                                 for the job's group still in the lanes; that group's result
                                 finds the slot free and is not written (a write needs the
                                 slot busy).
sum register                     zeros in the cycle after ``sum_valid_o``, unless a new sum
                                 loads.
job-slot H-power RAM             a job's last GHASH token (LEN or NULL) at ``in_i`` marks its
                                 slot (one flop per slot); in each cycle without an
                                 ``hp_we_i`` write, the lowest marked entry is written with
                                 zeros through the RAM's write port and unmarked. The job
                                 read its H powers at its first token (the read of that
                                 cycle returns the old word) and its IV hash before its J0
                                 token, so the entry is not read again; a formatter write to
                                 a marked slot cancels the mark. The slot's next job writes
                                 the entry only after the slot was released, dozens of cycles
                                 later, and that write cancels a mark still pending. Out of
                                 reset every entry is marked, so the RAM holds zeros after
                                 ``NUM_SLOTS`` cycles, not its power-up contents.
job-slot RAM output              the RAM's output keeps the last word read. While it holds a
                                 word read for a job, every cycle without a data or IV read
                                 reads an entry that holds zeros (one flop per entry: set by
                                 its clear, reset by a formatter write; lowest first), which
                                 loads no H register.
IV hash H and running value      zeros at the hash's last product; J0 in the cycle after
(``jice_ghash_ivh``)             ``ivh_done_o``.
side-port FIFO                   each word is zeroed as it is popped (``jice_fifo``
                                 ``CLEAR_ON_POP``); the product register in the cycle after
                                 ``mul_rsp_valid_o``.
lane operand registers,          zeroize scrub, below.
duplicates, multiplier stages
===============================  ==========================================================

The cost: the slot, sum and IV-hash registers load once more per job (no cycle of the data
path); the job-slot RAM takes one extra write per job in a cycle the formatter leaves free
(the formatter writes at most one entry per job, so the marks are cleared within a few
cycles of the end token) and about one extra read per job; two flops per job slot and two
priority selections of ``NUM_SLOTS`` bits.

Zeroize scrub
~~~~~~~~~~~~~

``scrub_req_i`` (cycle *t*): every lane that is not loaded in cycle *t* loads zeros into its
operand registers and their duplicates; a lane that issues in cycle *t* is refreshed by its
own operands. From *t*+1 a zero pass travels through the multiplier beside the valid bits:
each pipeline register loads in a cycle of its stage's valid or of the zero pass, and the
zero pass carries the product of zero registers, that is zero. So after *t* +
``MUL_STAGES`` every lane register and multiplier stage holds zeros or a product of an issue
made at *t* or later, and no result leaves the lanes for the zero pass. The scrub also
records the job-slot entries marked at *t* and waits until each of them has been written
with zeros, and until the RAM output holds zeros or a word read after *t* (or no entry
holds zeros: every entry belongs to a job in flight). ``scrub_done_o`` pulses at *t* +
``MUL_STAGES`` + 2 when these hold at once (4 cycles at ``MUL_STAGES`` = 2; measured as 5
cycles from the key-load sequencer's request state to its next state), later by the cycles
the marked entries wait for free write cycles. Data traffic is not held: the scrub runs
beside jobs of other contexts, which a single-context zeroize leaves running.

Reset
-----

``rst_ni`` (asynchronous, active low) empties everything: channel collect states and pending
FIFOs, parities, slot busy flags and issue counters, the lane pipeline valid bits, the IV
hash state, the side FIFO, the job-slot entry marks, the scrub state, and the output valid
flags. Datapath registers (blocks, H powers,
accumulators, lane operands and pipeline data) are not reset and are loaded before use; a
slot's accumulator is never read for a job's first group. After reset every slot is free.

Assertions
----------

* ``in_i`` known with ``in_valid_i``; slot < ``NUM_SLOTS``; ``first`` only when the channel
  has no open job, and a non-``first`` token only inside an open job.
* Spacing rule: a job's first token ``GH_JOB_GAP`` + 1 or more cycles after the LEN or NULL
  of the job before the channel's previous one; the accumulator slot of a new job is free (or
  frees in that cycle).
* Pending FIFO never written when full; issue delay of every group within the bound d of
  ``MUL_STAGES`` (table above), checked in every cycle a group waits, so that a group that
  never issues fails too; the close sequence numbers of the two heads at most 5 apart (the
  oldest-first compare is right for fewer than 8); lane 0 used by data at most 2 cycles in a
  row.
* One issue per cycle; spare-lane grant one-hot; a spare-lane user never granted in a cycle
  in which data uses lane 0.
* Handshakes of ``ivh_*`` and ``mul_*`` (``JICE_ASSERT_HS``); side FIFO head and IV block
  wait at most 6 cycles for the spare lane; the IV H read waits at most 4 cycles.
* ``ivh_valid_i`` with ``ivh_slot_i`` held for the whole hash; ``ivh_done_o`` only while a
  hash is in progress.
* Output valids known.
* Key material: a released slot holds zeros; the sum register is zero after its valid
  cycle; IV H, running value and J0 zero after the hash; the side product zero after its
  valid; a formatter write, a data read and an IV read never find their slot marked for
  clearing; an entry known to hold zeros is never marked, and its read-back returns
  zeros and comes only in a cycle without a data or IV read; a scrub request only while
  none runs; after a scrub every lane not issuing
  holds zero operands; a zero pass enters a multiplier only with zero operands and no
  valid, and leaves it as a zero product.

Verification notes
------------------

The unit testbench compares ``sum_o`` with the reference model's ``ghash_blocks``, ``ivh_j0_o``
with the model's GHASH of the IV blocks, and ``mul_rsp_o`` with ``jice_gf128_ref::mul``; it
drives the spacing rule at its limit on both channels, tails of every n, NULL jobs with and
without earlier tokens, IV hashes and side-port requests under full data load, and reset
under traffic.
