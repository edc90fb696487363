AES unit: ``rtl/aes``
=====================

The AES unit encrypts the cipher tokens of the token stream (J0, TEXT, HKEY) under the key and
key size that each token carries, and passes every other token (bypass token) with its
companion field only. It is built as a fully unrolled pipeline (zonal-gateway) or as one
iterative round unit with four blocks interleaved (body-controller), chosen by a parameter.
Both expand the key on the fly beside the data, so the key may change on every token.

The structure follows two reference documents: "Design of a High-Performance AES-GCM
Authenticated Encryption Hardware Core in 90 nm CMOS" (Nguyen Anh Thai et al.), section 2.1
(fully pipelined AES, four pipeline stages per round of which three are the composite-field
S-box), and "High-Throughput GCM VLSI Architecture for IEEE 802.1ae Applications" (Zhang, Li,
Wang), section IV.A (round units: an initial AddRoundKey unit, full rounds, a final round
without MixColumns) and section IV.B (loop-free sub-pipelined key expansion with the same
cut-sets as the cipher). AES itself is FIPS-197.

.. contents::
   :local:

Files
-----

===========================  ================================================================
File                         Content
===========================  ================================================================
``jice_aes.sv``              top: parameter checks, picks the architecture, interface
                             assertions
``jice_aes_unrolled.sv``     stage 0, 14 round units, control pipeline, companion FIFO
``jice_aes_iter.sv``         stage 0, one round unit in a ring, slot and release control,
                             companion FIFO
``jice_aes_round.sv``        one round unit: SubBytes (three stages), ShiftRows, MixColumns
                             and AddRoundKey (stage 4), key expansion step beside it
``jice_aes_keyexp.sv``       one key expansion step (four stages, one SubWord)
``jice_aes_sbox.sv``         ``NBYTES`` composite-field S-boxes, three stages with enables
``jice_aes_pkg.sv``          round-number encoding, key window layout, key-size helpers
``aes.f``                    file list (read by ``rtl/jice.f`` after the packages and the
                             common cells)
===========================  ================================================================

Interface
---------

.. code-block:: systemverilog

   module jice_aes #(
     parameter bit          UNROLLED = 1'b1,   // 1: unrolled pipeline, 0: iterative round unit
     parameter logic [2:0]  KS_MASK  = 3'b111, // supported key sizes, bit jice_pkg::KS_MASK_128..
     parameter int unsigned COMP_W   = jice_pkg::COMP_W
   ) (
     input  logic                  clk_i,
     input  logic                  rst_ni,
     input  logic                  in_valid_i,
     output logic                  in_ready_o,
     input  logic                  in_cipher_i,
     input  logic [127:0]          in_block_i,
     input  logic [255:0]          in_key_i,
     input  jice_pkg::key_size_e   in_key_size_i,
     input  logic [COMP_W-1:0]     in_comp_i,
     output logic                  out_valid_o,
     output logic [127:0]          out_block_o,
     output logic [COMP_W-1:0]     out_comp_o
   );

=================  ======  ========  ==========================================================
Port               Dir     Width     Meaning
=================  ======  ========  ==========================================================
``clk_i``          in      1         core clock
``rst_ni``         in      1         active-low asynchronous reset (control state only)
``in_valid_i``     in      1         a token is offered
``in_ready_o``     out     1         the token is taken when ``in_valid_i`` and ``in_ready_o``
                                     are high. Unrolled: constant 1. Iterative: a function of
                                     registers only, never of ``in_valid_i`` or
                                     ``in_cipher_i`` (see `Iterative architecture`_)
``in_cipher_i``    in      1         1: encrypt ``in_block_i``; 0: bypass token (no cipher
                                     register is enabled, ``out_block_o`` is undefined)
``in_block_i``     in      128       AES input block, byte 0 in [127:120] (FIPS-197 input
                                     byte order)
``in_key_i``       in      256       key bytes from bit 255 down: AES-128 in [255:128],
                                     AES-192 in [255:64], AES-256 in [255:0]; the unused low
                                     bits are ignored
``in_key_size_i``  in      2         ``KS_128``, ``KS_192``, ``KS_256``; must be supported by
                                     ``KS_MASK`` for a cipher token (assertion); ignored for a
                                     bypass token
``in_comp_i``      in      COMP_W    companion field (``comp_t``), never looked at
``out_valid_o``    out     1         a token leaves; no backpressure, the consumer takes it
``out_block_o``    out     128       E(K, block) for a cipher token; undefined for a bypass
                                     token
``out_comp_o``     out     COMP_W    the token's companion field
=================  ======  ========  ==========================================================

``out_valid_o``, ``out_block_o`` (the last stage-4 register) and ``out_comp_o`` (a register
behind the companion FIFO's read port) come straight from registers. Output order
is input order in both architectures, for any mix of key sizes and bypass tokens.

Parameters: ``UNROLLED`` selects the architecture; ``KS_MASK`` the supported key sizes (any
non-zero mask, in both architectures; the shipped configurations use ``3'b111`` unrolled and
``3'b101`` iterative); synthesis removes the logic of the key sizes the mask lacks.

Latency and throughput
----------------------

Latency is counted from the cycle in which a token is accepted (``in_valid_i`` and
``in_ready_o`` high) to the cycle in which ``out_valid_o`` is high for it.

=====================  ============================  ==========================================
                       Unrolled                      Iterative
=====================  ============================  ==========================================
cipher token           57 (``AES_UNROLLED_LAT``),    at least 1 + 4*Nr: 41 (AES-128),
                       every key size                49 (AES-192), 57 (AES-256)
bypass token           57                            at least 3
maximum                57, fixed                     under 180 (cipher), under 135 (bypass);
                                                     see `Iterative latency bound`_
throughput             one token per cycle in and    four cipher blocks per 4*Nr cycles
                       out, any mix                  (one per Nr cycles on average); bypass
                                                     tokens one per cycle when no older
                                                     cipher block holds the output
=====================  ============================  ==========================================

The iterative minimum holds when the token finds the unit without older tokens waiting and, for
a cipher block, with a round slot free at stage 1 (see below).

Unrolled architecture
---------------------

Stage 0 is the initial AddRoundKey (``block ^ key[255:128]``) and loads the key window. Round
units 1..14 follow, four stages each: register *k* of the pipeline (``k`` = 0..56) holds the
token after stage 0 (``k`` = 0) or after stage ``s`` of unit ``r`` (``k`` = 4(r-1) + s). A
block with Nr rounds takes its final round (no MixColumns) in unit Nr; in units Nr+1..14 it
passes unchanged: the S-box stages carry the byte (its two nibbles in the high and sum
fields, see below) and stage 4 forwards it. So every token, of every key size or bypassed,
leaves after 57 cycles, and mixed key sizes stay in order. Each unit's round number is a
constant, so synthesis keeps a unit's pass multiplexers only if a supported key size ends
before it, and its final-round multiplexer only if one ends in it.

Pipeline stage map of one round unit (widths per unit):

=======  ==================================================  ======  =====  ===================
Stage    Logic                                               Data    Key    Register content
=======  ==================================================  ======  =====  ===================
0        block ^ key[255:128]; key window load (once,        128     256    state; window
         before unit 1)
1        S-box stage 1 (isomorphic mapping, GF(2^4)          192     304    {h, h^l, d} per
         products); key: SubWord input, known-word terms                    byte; key: window
                                                                            words 4..7,
                                                                            Q0..Q3, SubWord
                                                                            stage 1
2        S-box stage 2 (GF(2^4) inversion)                   192     304    {h, h^l, d^-1}
3        S-box stage 3 (products, inverse mapping, affine);  128     256    SubBytes result;
         key: new words n = Q ^ SubWord                                     new window
4        ShiftRows, MixColumns, AddRoundKey (round key       128     256    round output;
         from the stage-3 key register)                                     window
=======  ==================================================  ======  =====  ===================

Control pipeline: per register a valid bit, a cipher bit (valid cipher token) and the key size,
all reset. The companion field does not travel with the pipeline (see `Companion FIFO`_).

Composite-field S-box
---------------------

The S-box is the multiplicative inverse in GF(2^8) followed by the FIPS-197 affine transform.
The inverse is computed in the composite field GF((2^4)^2), as in "Design of a
High-Performance AES-GCM Authenticated Encryption Hardware Core in 90 nm CMOS", section 2.1:
the operations of GF(2^8) are carried out in subfields of lower order so that no look-up table
is needed, and the S-box takes three of the round's four pipeline stages. No look-up table is
used in the data path or the key path. The field constants below are this design's choice (the
reference gives the structure):

* GF(2^4) = GF(2)[x]/(x^4 + x + 1); a nibble holds the coefficient of x^i in bit i.
* GF((2^4)^2) = GF(2^4)[y]/(y^2 + y + lambda), lambda = {C} (x^3 + x^2); a byte {h, l}
  (h in bits [7:4]) is h*y + l.
* Isomorphic mapping: column k of the 8x8 matrix over GF(2) is beta^k, where beta = {34} (in
  the composite encoding) is a root of the AES polynomial x^8 + x^4 + x^3 + x + 1; of the eight
  roots it gives the fewest matrix entries. Output bit i is the XOR of the input bits in row i
  (bit 7 first):

  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========
  row 7       row 6       row 5       row 4       row 3       row 2       row 1       row 0
  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========
  10100000    00001100    01110010    10101110    11000100    01001010    10111100    10010001
  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========

* The inverse mapping and the affine matrix are merged into one matrix (the constant {63}
  is added after it):

  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========
  row 7       row 6       row 5       row 4       row 3       row 2       row 1       row 0
  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========
  10010110    10110000    01001110    00001101    01010011    10000111    00100001    00110011
  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========

* Inverse in GF((2^4)^2): (h*y + l)^-1 = (h*d^-1)*y + (h + l)*d^-1 with
  d = lambda*h^2 + h*l + l^2 (0 maps to 0, as the AES S-box requires).

Stages: stage 1 maps the byte and computes d (squares and the product by lambda are linear;
h*l is one GF(2^4) multiplier) and registers {h, h+l, d}; stage 2 inverts d in GF(2^4) (its
algebraic normal form: AND terms of up to three bits, XORed) and registers {h, h+l, d^-1};
stage 3 forms h*d^-1 and (h+l)*d^-1 (two GF(2^4) multipliers), applies the merged matrix and
adds {63}. Pass-through (a block past its last round): stage 1 writes the byte into the {h,
h+l} fields, stage 2 never changes them, stage 3 outputs them.

Key expansion
-------------

Each round unit has a key expansion step (``jice_aes_keyexp``) with the same four stages. The
key travels as an eight-word window (256 bits, word 0 in [255:224]); every block carries its
own window and key size, so the key may change on every token and no stall or reload exists.
Stage 0 places the key words w[0..Nk-1] in window words 8-Nk..7. At the input of round unit
*r* the window holds:

=========  =====================  ================  ==================  =====================
Key size   Window at unit r       Partners w[i-Nk]  Round key (words)   New words n0..n3
=========  =====================  ================  ==================  =====================
AES-128    w[4r-4..4r-1] in       words 4..7        n0..n3              w[4r..4r+3]
           words 4..7
AES-192    w[4r-6..4r+1]          words 2..5        words 6, 7, n0, n1  w[4r+2..4r+5]
AES-256    w[4r-4..4r+3]          words 0..3        words 4..7          w[4r+4..4r+7]
=========  =====================  ================  ==================  =====================

The unit passes on {words 4..7, n0..n3}, which is the window of unit *r+1* for every key size.
Each step has exactly one SubWord (four S-boxes), or none:

* AES-128: n0 = w[i-4] ^ SubWord(RotWord(word 7)) ^ Rcon[r].
* AES-256: SubWord(word 7) for n0; with RotWord and Rcon[(r+1)/2] for odd *r*, without
  either for even *r* (i mod 8 = 4).
* AES-192 (Nk = 6): the SubWord index i = 6m falls on n0 in rounds 1, 4, 7, 10 (input
  word 7, Rcon[m] with m = (2r+1)/3), on n2 in rounds 2, 5, 8, 11 (input n1, Rcon[m] with
  m = (2r+2)/3) and on none of the new words in rounds 3, 6, 9, 12.

The Rcon index per round is a constant table (a case on the round number), not a division.

AES-192 at full rate: its SubWord input is not always a word of the window. When SubWord falls
on n2, its input n1 = word 7 ^ partner 0 ^ partner 1 is formed in stage 1 from words the
window already holds (two XOR levels before the S-box), so the S-box starts in the round's
first stage like every other round. The window runs two words ahead of the round keys for
AES-192 (and four for AES-256), so every round key is known or formed within the round: no
step needs a word of a later step.

Stage 1 also folds every known-word term of the new words into Q0..Q3: nk = Qk ^ SubWord where
the schedule has it (all four words when SubWord is on n0, n2 and n3 when it is on n2), else
nk = Qk; Rcon is folded into Q. Stage 3 then needs one AND and one XOR level after the S-box,
and the stage-3 key register holds the new window. Stage 4 takes the round key from that
register (words 4..7, 2..5 or 0..3 by key size), so AddRoundKey is one XOR with a register and
the round key selection runs beside MixColumns.

The key S-box is the same three-stage composite-field S-box; its third stage output is
combined with Q before the stage-3 key register (``OUT_REG`` = 0 of ``jice_aes_sbox``).

Iterative architecture
----------------------

One round unit (``jice_aes_round``, the same as in the unrolled pipeline) whose stage-4
register feeds its own stage-1 input: four blocks take the four stages in turn (a round slot is
a position in this ring), each with its own round number (4 bits), key size, key window and
companion FIFO index; the round number selects the key expansion variant and the final round.

* Stage 0 (initial AddRoundKey and window load, as in the unrolled pipeline) holds one cipher
  block. It enters the ring when the slot arriving at stage 1 is empty or its block leaves in
  that cycle; the ring's stage-1 input is then stage 0, else the recirculated block.
* A block that finishes its last round and is the oldest token leaves from the stage-4
  register. A block that finishes but is not the oldest (an older block has more rounds, or
  older bypass tokens wait) keeps circulating with round ``RND_DONE`` (15): it passes the round
  unchanged and enables only the data registers.
* Bypass tokens take no round slot; they wait only in the companion FIFO.
* Release: each cycle the oldest token (companion FIFO read pointer) is released if it is a
  bypass token (no block in stage 0 or the ring carries its index), or if it is the block in
  the stage-2 register during or after its last round. The release is decided two cycles before
  the token leaves: the companion FIFO is read and its data registered while the block moves
  from the stage-2 to the stage-4 register. At most one token is released per cycle, in index
  order, so output order is input order.
* ``in_ready_o`` = (companion FIFO holds fewer than 64 tokens) and (stage 0 is empty or its
  block enters the ring in this cycle). It is computed from registers only; it is low while a
  cipher block waits in stage 0 for a slot, also for a bypass token behind it.

Throughput: a block holds its slot for 4*Nr cycles and the slot is refilled in the cycle it is
freed, so back-to-back blocks of one key size leave four per 4*Nr cycles.

Iterative latency bound
~~~~~~~~~~~~~~~~~~~~~~~

Let a token be accepted in cycle *a*. Facts of the design: (1) at most 64 tokens are in the
unit, and at most five cipher blocks (four slots, stage 0), so at most 63 older tokens, of them
at most 4 cipher blocks, all of which end their last round by cycle a + 54 in the stage-2
register; (2) a bypass token is released at most one cycle after both its acceptance and the
previous token's release; a cipher block at most 3 cycles after both the previous token's
release and its own last round at the stage-2 register; (3) a cipher block waiting in stage 0
enters the ring within four cycles when a slot is free, else at the latest two cycles after
the release of the oldest block in the ring; (4) a token leaves two cycles after its release.
Hence all older tokens are released by a + 129; a bypass token leaves by a + 132;
a cipher block enters the ring by a + 118, ends its last round by a + 172 and leaves by
a + 177. The bound is not tight: steady streams stay far below it.

Companion FIFO
--------------

The companion field never rides the cipher registers. Both architectures write it at
acceptance into a ``jice_ram_1r1w`` of 64 entries x ``COMP_W`` (a RAM macro at synthesis, by
the wrapper), with a write pointer, and read it in order:

* Unrolled: read when the token is in register 54, two cycles before it leaves; the read data
  is registered (``comp_q``, enabled by the token's valid) and leaves with the block. At most
  55 entries are in use.
* Iterative: read when the token is released; registered the same way. Every token carries its
  FIFO index (6 bits) in stage 0 and the ring; a count of the tokens in the unit (0..64) gates
  ``in_ready_o``.

No RAM output drives logic before a register. A read and a write never address the same entry
in one cycle.

Clock-gating enables
--------------------

Every datapath register has a valid-driven enable and no reset; only control is reset (valid
and cipher bits, key sizes, round numbers, FIFO indices, pointers, the count, release flags).

* Stage 0: data and key window load only for an accepted cipher token.
* Round unit stage *s*: data registers (S-box stages and stage 4) load when the stage holds a
  valid cipher block; key registers (S-box stages of the key, Q, window) load only while the
  block still has rounds: stages 1..3 when round <= Nr, stage 4 when round < Nr. A block past
  its last round (unrolled units beyond Nr, iterative ``RND_DONE``) loads only data registers.
* Bypass tokens load no data or key register anywhere; ``comp_q`` loads for every token.

A zero-key flush token of the largest supported key size loads every key register (a shorter
key size leaves the key registers of units past its last round untouched); the unrolled
pipeline's unit-14 stage-4 key register is never loaded and is removed by synthesis.

Elaboration checks and assertions
---------------------------------

Elaboration (``JICE_STATIC_ASSERT``): ``KS_MASK`` non-zero; ``COMP_W`` at least 1;
``AES_UNROLLED_LAT`` = 1 + 14*4 and the companion FIFO deeper than the pipeline (unrolled);
``NBYTES`` at least 1 (S-box). The iterative architecture implements every key size, so any
non-zero ``KS_MASK`` is valid for both.

A cipher token with a key size that ``KS_MASK`` lacks (or the reserved code 3) is an error
flagged by an assertion (``in_ks_supported_a``); the hardware processes it as the largest
supported size and its output block is undefined; the token flow is not disturbed.

Concurrent assertions (compiled out with ``SYNTHESIS``):

* Interface: ``in_valid_i``, ``in_ready_o``, ``out_valid_o`` known; ``in_cipher_i`` known with
  ``in_valid_i``; key size known with a cipher token; valid/ready handshake (valid held and
  payload stable while not ready); key size supported; ``in_ready_o`` constant 1 (unrolled).
* Unrolled: companion FIFO occupancy equals the tokens in registers 0..54; cipher bits only
  with valid bits; control known.
* Iterative: count within 0..64 and pointer consistency; a leaving block has done its last
  round and carries the index released two cycles before (it is the oldest token); every
  leaving block is output; a block entering stage 1 has a round number; control known.
* Round unit, key expansion, S-box: enables known; key size and round known at an enabled
  stage.

Timing
------

Each stage is a few levels of two-input XOR and AND (target 2 ns at ASAP7's slow corner):

=======  ===========================================================================  ========
Stage    Path                                                                         XOR lvls
=======  ===========================================================================  ========
0        block ^ key (one XOR); window load multiplexer by key size                   1
1        isomorphic mapping (rows of up to 5 inputs: 3 levels), h*l (AND, 3 levels),  7
         XOR with the linear terms lambda*h^2 + l^2; pass multiplexer.
         Key: partner multiplexer, n1 for AES-192 (2 levels), RotWord multiplexer,    9
         then the S-box stage 1; Q0..Q3 (up to 4 levels) in parallel
2        GF(2^4) inversion: AND of up to three bits, XOR of up to 8 terms             3
3        two GF(2^4) products (AND, 3 levels), merged matrix (rows of up to 4: 2      5
         levels); pass multiplexer. Key: AND with the SubWord mask, XOR with Q        6
4        ShiftRows (wiring), MixColumns (xtime(a0^a1) ^ a1 ^ (a2^a3): 3 levels),      4
         final-round multiplexer, AddRoundKey (1 level), pass multiplexer; the
         round key selection (two multiplexer levels from a register) in parallel
=======  ===========================================================================  ========

Iterative additions: the stage-1 input multiplexer (stage 0 or the recirculated block), whose
select comes from registers; the release decision (six 6-bit index compares) feeds the FIFO
read, the count and the release flags. No adder is wider than 7 bits, and no adder is followed
by a compare in one cycle. The key size and round registers of a stage drive several hundred
multiplexer selects (partner, round key, S-box input, pass); synthesis buffers them, and they
can be duplicated per stage if the buffer tree limits timing.

Measured at zonal-gateway with ``make synth-unit UNIT=jice_aes CONFIG=zonal-gateway``
(synthesis and OpenSTA at the slow corner, no wires; :doc:`../synthesis`): 169,489 cells,
setup met with a worst slack of +1,031 ps (an input-port path into the stage-0 key window
enables) and +1,244 ps between registers (key expansion stage 1 of round unit 2, 15 cells).
