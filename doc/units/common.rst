Common cells: ``rtl/common``
============================

The common cells are the only place where the design meets a clock or reset crossing, a
clock gate or a memory macro, and the shared building blocks for flow control: FIFOs, a
skid buffer, arbiters and a credit counter, and the SECDED code cells of the RAM wrappers'
ECC option. Every unit uses them through the ports below; none of them is copied or
re-implemented in a unit. Every cell includes ``jice_assert.svh``
and carries concurrent assertions (compiled out when ``SYNTHESIS`` is defined), checks its
parameters at elaboration with ``JICE_STATIC_ASSERT``, and resets its control state with
the active-low asynchronous ``rst_ni``; data registers have enables and no reset.

.. contents::
   :local:

Files
-----

=============================  ==============================================================
File                           Content
=============================  ==============================================================
``jice_assert.svh``            assertion macros (``JICE_ASSERT``, ``JICE_ASSERT_KNOWN``,
                               ``JICE_ASSERT_ONEHOT0``, ``JICE_ASSERT_HS``, ``JICE_COVER``,
                               ``JICE_ASSERT_COMB``, ``JICE_STATIC_ASSERT``)
``jice_sync.sv``               multi-flop synchronizer
``jice_rst_sync.sv``           reset synchronizer
``jice_hs_cdc.sv``             four-phase request/acknowledge CDC of a request and a response
``jice_clk_gate.sv``           integrated clock gate wrapper
``jice_ram_1p.sv``             single-port RAM wrapper
``jice_ram_1r1w.sv``           one-read one-write RAM wrapper
``jice_ram_ecc.sv``            the wrappers' code and output stage: encoder, decoder, the
                               pass-through without ECC, ``OUT_REG`` register
``jice_ram_macro_pkg.sv``      ASAP7 macro table and the macro choice (constant functions)
``jice_secded_pkg.sv``         SECDED code: word split, widths, parity check matrix
                               (constant functions)
``jice_secded_enc.sv``         SECDED encoder (combinational)
``jice_secded_dec.sv``         SECDED decoder and corrector (combinational)
``jice_ram_1p_macro.sv``       one fakeram7 macro by index (``JICE_ASAP7`` only)
``jice_ram_1r1w_macro.sv``     one fakeregfile macro by index (``JICE_ASAP7`` only)
``jice_fifo.sv``               first-word fall-through FIFO, flop or RAM storage
``jice_skid.sv``               skid buffer
``jice_rr_arb.sv``             round-robin arbiter, registered grant
``jice_wrr_arb.sv``            weighted round-robin arbiter, registered grant
``jice_credit.sv``             credit counter
``common.f``                   file list (read by ``rtl/jice.f``)
``asap7/``                     simulation models, never read by synthesis: one generic
                               model per macro family (``jice_asap7_sp_model``,
                               ``jice_asap7_rf_model``) and the clock gate cell
                               (``asap7/asap7.f``); models named after the macros of the
                               body-controller netlist (``fakeregfile_64x64``,
                               ``fakeregfile_32x46``, ``fakeram7_64x21``), for netlist
                               simulation only
=============================  ==============================================================

Synchronizers and CDC
---------------------

``jice_sync #(WIDTH=1, STAGES=2)`` (``clk_i``, ``rst_ni``, ``d_i``, ``q_o``)
  ``STAGES`` flops in series, reset to 0. Latency ``STAGES`` destination cycles (plus up to
  one for the sampling phase). Each bit is synchronized on its own: ``WIDTH`` above 1 only
  for independent or quasi-static bits. The source must hold a level for more than one
  destination period. Assertion: ``q_o`` known out of reset.

``jice_rst_sync #(RST_STAGES=2)`` (``clk_i``, ``rst_ni``, ``test_en_i``, ``rst_no``)
  Asynchronous assertion, synchronous release: ``rst_no`` falls with ``rst_ni`` without a
  clock and rises on the second ``clk_i`` edge after ``rst_ni`` rises. ``test_en_i`` high
  (scan) passes ``rst_ni`` straight to ``rst_no``. Assertions: ``rst_no`` low on every edge
  where ``rst_ni`` is low (armed after the first clock edge, since a simulation may start
  with the reset already low and no falling edge); ``test_en_i`` known.

``jice_hs_cdc #(REQ_W, RSP_W, SYNC_STAGES=2)``
  The design's one clock-domain crossing of data (the APB access between ``pclk_i`` and
  ``clk_i``).

  * Source side (``src_clk_i``, ``src_rst_ni``): a request is accepted on an edge with
    ``src_req_i`` high and ``src_busy_o`` low (a valid/ready pair: hold ``src_req_i`` and
    ``src_req_data_i`` until accepted). The word is captured into a source register that does
    not change while the request level is high; ``src_busy_o`` stays high until the
    four-phase handshake has completed. ``src_done_o`` pulses once per request with
    ``src_rsp_data_o``, which then holds until the next ``src_done_o``.
  * Destination side (``dst_clk_i``, ``dst_rst_ni``): ``dst_req_o`` pulses once per request
    with ``dst_req_data_o`` valid in the same cycle and held until the next request.
    ``dst_ack_i`` pulses once per ``dst_req_o``, in that cycle or later, with
    ``dst_rsp_data_i`` valid in the same cycle; the response is captured into a destination
    register on ``dst_ack_i``.
  * What crosses: only the request level (source to destination) and the acknowledge level
    (destination to source), each through a ``jice_sync``. The two held buses (request word,
    response word) are sampled by the other side only after its synchronized control level
    has risen, and they do not change until that level has fallen again: the only CDC path.
    Constrain the buses with a maximum delay of one destination clock period that ignores
    clock latency, not a false path, and without clock groups that would take precedence
    over it (:doc:`../synthesis`, "Constraints").
  * Latency: request to ``dst_req_o`` about ``SYNC_STAGES + 2`` destination cycles;
    ``dst_ack_i`` to ``src_done_o`` about ``SYNC_STAGES + 2`` source cycles; ``src_busy_o``
    falls about ``SYNC_STAGES + 1`` cycles of each clock after ``src_done_o``.
  * Phase: the source toggles a phase bit with every accepted request; it crosses with the
    request word, the destination returns it with the response word, and the source takes
    an acknowledge as the answer only when the phase matches its current request.
  * Reset: either side may be reset alone, at any time.

    - Source reset: the request in flight is abandoned. The destination, serving it, sees
      the request level fall before ``dst_ack_i`` and drops the response: its acknowledge
      level does not rise (the served access itself has taken effect). After the reset the
      source stays busy for ``SYNC_STAGES`` cycles, until its acknowledge synchronizer holds
      a real sample, and then until an acknowledge level left from before the reset has
      fallen. With the rule below, the first request after the reset is never answered by
      an earlier one.
    - Source reset rule (for the integrator; asserted in simulation as ``src_low_time_a``):
      the source clock must not be faster than the destination clock. The destination sees
      the fall of the request level only after its synchronizer (``SYNC_STAGES`` edges); in
      that time it may still raise the acknowledge of the abandoned request, and it lowers
      it one edge later. A new request that rises before that can take the late
      acknowledge: with equal phases (the phase restarts at reset) it gets the abandoned
      request's response, with different phases it waits forever. The request level must
      therefore stay low for ``SYNC_STAGES + 1`` destination edges after a source reset;
      its shortest low time, through ``jice_rst_sync`` and the ``SYNC_STAGES`` cycles of
      ``src_up``, is ``SYNC_STAGES + 1`` source periods. Normal operation keeps the rule by
      itself (a new request waits for the acknowledge to fall). The assertion counts, in
      the destination domain, the consecutive edges with the level low and checks the count
      at every new request, found from a count of accepted requests that the source keeps
      without reset. In ``jice_regs`` the source is ``pclk_i`` (100 MHz against 500 MHz):
      ``pclk_i`` must not be faster than ``clk_i``.
    - Destination reset: the request in flight is served again once the destination leaves
      reset (its level is still high), so it is never lost; its effect may be applied twice,
      the second time on the destination's reset state. If the first service's acknowledge
      was already on its way, the source may sample the response bus while the second
      service rewrites it: a read answered across a destination reset returns the first
      response, the second, or a mix of the two (the phase is the request's, so the answer
      is still taken as this request's). An acknowledge of the first service
      that the source saw is answered by the source dropping its level; an acknowledge of a
      second service that reaches the source after it has accepted its next request carries
      the old phase and is ignored. A request in flight during the destination reset, or
      accepted during it, is answered only after the destination leaves reset: in
      ``jice_regs`` the APB access waits with ``PREADY`` low until the core leaves reset.
  * Assertions: the source request handshake (``JICE_ASSERT_HS``), ``src_req_i`` and
    ``dst_ack_i`` known, the held request bus (and phase) stable while the request level is
    high, the held response bus (and phase) stable while the acknowledge level is high, no
    ``dst_ack_i`` without a request being served, ``dst_req_o`` only at the start of a
    service, no new request before the acknowledge level is seen low; a cover point for a
    response dropped after a source reset.

Clock gate
----------

``jice_clk_gate`` (``clk_i``, ``en_i``, ``test_en_i``, ``clk_o``)
  ``clk_o = clk_i AND latch(en_i OR test_en_i)``, the latch transparent while ``clk_i`` is
  low, so an enable change during the high phase never cuts or stretches a pulse. With
  ``JICE_ASAP7`` defined the cell ``ICGx1_ASAP7_75t_R`` is instantiated (pins ``CLK``,
  ``ENA``, ``SE``, ``GCLK``, from the platform's Liberty and Verilog views; the cell is
  ``latch_posedge_precontrol``); otherwise a behavioral latch and AND. This latch is the only
  one in the design and the elaboration check waives it by its source file. ``en_i`` comes
  from a flop of the ``clk_i`` domain. Assertion: ``test_en_i`` known.

  No module of the design instantiates ``jice_clk_gate``: no clock is gated in the RTL. The
  datapath registers have valid-driven enables, which an integrator's flow can turn into
  clock gates (clock-gating insertion from register enables); the wrapper is the one place
  for an integrated clock gate cell that is placed in the RTL, so that a unit never
  instantiates a technology cell itself. The cell and its behavioral model are linted and
  tested on their own (``lint-common``, suite test ``common_misc``).

SECDED code cells
-----------------

``jice_secded_enc`` and ``jice_secded_dec`` protect a stored word by a single-error
correcting, double-error detecting (SECDED) code of the odd-weight-column kind (Hsiao, "A
Class of Optimal Minimum Odd-weight-column SEC-DED Codes", IBM Journal of Research and
Development, 1970). They are the code of the RAM wrappers' ECC option (below), which the
specification's safety mechanisms (architecture, "Safety mechanisms") put behind every
array. Both cells are purely combinational: no clock, no reset, no state. The code is fixed
by this section alone, bit for bit, so that an independent model computes the same code
words; ``jice_secded_pkg`` holds the rule as constant functions.

Code word of k data bits
~~~~~~~~~~~~~~~~~~~~~~~~

A code word carries ``k`` data bits (1 to 64) and ``r`` check bits, ``r`` the smallest
integer of at least 3 with ``2^(r-1) - r >= k`` (the number of odd-weight ``r``-bit vectors
of weight 3 or more):

=============  ====  =================
k              r     code word bits
=============  ====  =================
1              3     4
2 .. 4         4     6 .. 8
5 .. 11        5     10 .. 16
12 .. 26       6     18 .. 32
27 .. 57       7     34 .. 64
58 .. 64       8     66 .. 72
=============  ====  =================

The parity check matrix ``H`` has ``r`` rows and ``k + r`` columns. Column ``j`` (``0 <= j
< k``) belongs to data bit ``d[j]`` and is an ``r``-bit vector ``c[j]``; row ``i`` is bit
``i`` of the vector (hexadecimal values below: bit 0 is the least significant). Column
``k + i`` belongs to check bit ``p[i]`` and is the unit vector ``e[i]`` (only bit ``i``
set). The data columns are distinct odd-weight vectors of weight 3 or more, chosen one
after another for ``j = 0, 1, ..., k-1`` by this rule:

1. Weight: the smallest odd weight ``w >= 3`` of which an ``r``-bit vector is still unused
   (so every weight-3 vector is used before any weight-5 vector, and so on).
2. Row balance: let ``n[i]`` be the number of data columns chosen so far (``c[0]`` ..
   ``c[j-1]``) that have bit ``i`` set. Among the unused vectors of weight ``w``, take the
   one with the least sum of ``n[i]`` over its set bits ``i``.
3. Ties: the least numeric value.

Reason for the choice: rule 1 gives the least number of ones in ``H`` (Hsiao's first
condition: the fewest XOR inputs in total), rule 2 spreads them evenly over the rows
(Hsiao's second condition: every check bit's XOR tree equally deep, so the deepest tree is
as shallow as the code allows), and rule 3 makes the choice unique. For ``k = 64`` every
row gets 26 data columns (56 weight-3 and 8 weight-5 columns; ascending numeric order within
each weight would give rows of 21 to 28). The columns ``c[0]`` .. ``c[63]`` for ``k = 64``
(``r = 8``), as the rule gives them::

   07 38 c1 0e 70 83 1c e0 0b 34 c2 0d b0 43 2c d0
   13 4c a1 16 68 85 1a 61 86 58 a2 15 a8 45 2a 51
   8a 54 a4 19 62 89 26 52 8c 31 c4 23 98 46 29 91
   4a 64 92 25 c8 32 49 94 1f e3 7c 8f f1 3e c7 f8

and for ``k = 8`` (``r = 5``): ``07 19 0e 13 1c 0b 15 16``. The rule depends on ``k``
only through ``r`` and the number of columns taken: the columns of a ``k`` are the first
``k`` columns that the rule gives for any larger ``k`` with the same ``r``.

Encoding: ``p[i]`` is the XOR of the data bits ``d[j]`` whose column has bit ``i`` set, so
every code word ``x`` satisfies ``H x = 0``. The all-zero data word encodes to the all-zero
code word (no inverted check bits): a zeroize that writes zeros to a protected array writes
valid code words.

Syndrome and decoding: from a stored code word (data ``d'``, check bits ``p'``), the
syndrome ``s`` is the ``r``-bit vector with ``s[i] = p'[i]`` XOR the check bit ``i``
computed from ``d'``. Then:

* ``s = 0``: no error; the data is ``d'``.
* ``s = c[j]`` for some data column: data bit ``j`` is in error and is inverted in the
  output; correctable.
* ``s = e[i]``: check bit ``i`` is in error; the data is ``d'``; correctable.
* otherwise (``s`` not zero and no column of ``H``): uncorrectable; the data output is
  ``d'`` unchanged, and no bit is inverted.

Every single-bit error of a code word is corrected and flagged correctable; every double-bit
error gives a non-zero syndrome of even weight, which is no column, and is flagged
uncorrectable. Three or more errors in one code word are beyond the code: they can be
flagged uncorrectable, be miscorrected (a syndrome equal to a column: flagged correctable
with wrong data) or pass unseen (zero syndrome). Correctable means exactly that the
syndrome equals one column of ``H``, so an odd-weight syndrome that is no column (possible
from three errors) is flagged uncorrectable, not correctable.

Word split and stored layout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A word of ``DATA_W`` bits (``DATA_W >= 1``) is split into ``WORDS = ceil(DATA_W / 64)`` code
words. Code word ``w`` carries the data bits ``[64w +: k_w]``, with ``k_w = 64`` for every
code word but the last and ``k_w = DATA_W - 64 (WORDS - 1)`` (1 to 64) for the last; so
``DATA_W <= 64`` is one code word of ``DATA_W`` data bits. ``r_w`` is the ``r`` of
``k_w``. ``CHECK_W`` is the sum of the ``r_w``, ``CODE_W = DATA_W + CHECK_W``.

Stored layout: the code words side by side, code word 0 in the least significant bits, each
with its data bits first and its check bits above them. Every code word before the last is
72 bits, so code word ``w`` occupies stored bits ``[72w +: k_w + r_w]``: stored bit
``72w + j`` is data bit ``64w + j`` (``j < k_w``), stored bit ``72w + k_w + i`` is check
bit ``p[i]`` of code word ``w``. The syndrome vector of a word has one byte per code word
(``SYN_W = 8 WORDS`` bits): bits ``[8w +: r_w]`` are code word ``w``'s ``s``, the bits above
them in its byte are 0.

=========  ===================  =========  ========
DATA_W     code words (k_w)     CHECK_W    CODE_W
=========  ===================  =========  ========
8          8                    5          13
32         32                   7          39
64         64                   8          72
72         64, 8                13         85
128        64, 64               16         144
130        64, 64, 2            20         150
256        4 x 64               32         288
512        8 x 64               64         576
=========  ===================  =========  ========

Cells and ports
~~~~~~~~~~~~~~~

``jice_secded_pkg`` (constant functions of the rule above, used by the cells, the RAM
wrappers and any user that sizes a port): ``words(data_w)``, ``word_k(data_w, w)``,
``check_bits(k)`` (``r`` of ``k``), ``word_r(data_w, w)``, ``check_w(data_w)``,
``code_w(data_w)``, ``code_off(w)`` (72w), ``syn_off(w)`` (8w), ``syn_w(data_w)``
(``8 WORDS``), ``columns(k)`` (the data columns ``c[0..k-1]``, ``MAX_K`` x ``MAX_R`` bits,
``MAX_K = 64``, ``MAX_R = 8``, the unused entries 0), ``rows(k)`` and ``rows_of(cols)``
(the same matrix by rows: bit ``j`` of row ``i`` is bit ``i`` of ``c[j]``).

``jice_secded_enc #(DATA_W)``
  ``data_i [DATA_W]`` in, ``code_o [CODE_W]`` out: the stored layout above.

``jice_secded_dec #(DATA_W)``
  ``code_i [CODE_W]`` in (the stored layout); out:

  * ``data_o [DATA_W]``: the corrected data (the data bits of ``code_i`` where nothing is
    corrected, also for an uncorrectable code word);
  * ``syndrome_o [SYN_W]``: the syndromes, one byte per code word (above);
  * ``word_ce_o [WORDS]``, ``word_ue_o [WORDS]``: correctable and uncorrectable, per code
    word (never both);
  * ``ce_o``: some code word correctable and none uncorrectable (the whole word is then
    corrected); ``ue_o``: some code word uncorrectable. Never both: a read counts once, as
    uncorrectable if any of its code words is.

  The check bits are not corrected: a user needs the data only (a corrected word written
  back is encoded again).

Parameters are checked at elaboration (``DATA_W >= 1``). Assertions (``JICE_ASSERT_COMB``,
checked on settled values, as the cells have no clock): encoder, the code word known when
the data is known; decoder, every output known when ``code_i`` is known, ``{ce_o, ue_o}``
and each ``{word_ce_o[w], word_ue_o[w]}`` one-hot0.

Logic depth and registers
~~~~~~~~~~~~~~~~~~~~~~~~~

The cells have no registers; the caller places them (in the RAM wrappers: the encoder before
the array's write port, the decoder after the read data, with an optional register after
it). Depth by construction, in two-input gate levels, for a 64-bit code word (rows of 26
data bits): the encoder is one XOR tree of 26 inputs per check bit, 5 levels. The decoder's
syndrome is an XOR tree of 27 inputs, 5 levels; each column compare is an AND of 8 literals,
3 levels; the correction one XOR: 9 levels to ``data_o``. The flags OR the 72 compares
(7 levels) after the compares: about 16 levels to ``word_ce_o`` and ``word_ue_o``, and
``ceil(log2 WORDS)`` more to ``ce_o`` and ``ue_o``. A mapping to a cell library adds about
a level for inversions; no make target synthesizes the cells alone. The data path does not
grow with ``DATA_W`` (the code words are decoded side by side). At 500 MHz on ASAP7 (architecture,
"Timing rules for 500 MHz on ASAP7") the decoder fits in a cycle after a register; after a
macro's output the wrapper offers the extra register stage (``OUT_REG``).

Limits of the code, as built
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The all-zero word is a code word (the zeroize rule above): an array read that returns all
  zeros (a macro or row fault that drives zeros) is not detected.
* The address is not part of the code: a read of the wrong row returns a valid code word.
* Errors in several code words of one word are seen per code word: two single-bit errors in
  two code words are two corrections, not an uncorrectable word.

RAM wrappers
------------

``jice_ram_1p #(DEPTH, WIDTH, ECC=0, OUT_REG=0)``
  Ports: ``clk_i``, ``req_i``, ``we_i``, ``addr_i``, ``wdata_i``, ``rdata_o``,
  ``ecc_ce_o``, ``ecc_ue_o``, ``ecc_syndrome_o`` (the last three: "ECC option", below).

  One read or one write per cycle. Read data the cycle after a read request, held until the
  next request. After a write request ``rdata_o`` is undefined (X in simulation) until the
  next read: no user may rely on it.

``jice_ram_1r1w #(DEPTH, WIDTH, ECC=0, OUT_REG=0)``
  Ports: ``clk_i``, ``we_i``, ``waddr_i``, ``wdata_i``, ``re_i``, ``raddr_i``, ``rdata_o``,
  ``ecc_ce_o``, ``ecc_ue_o``, ``ecc_syndrome_o``.

  One write and one read per cycle. Read data the cycle after ``re_i``, held until the next
  read. A read and a write of the same address in one cycle return the old word; a write is
  visible to reads from the next cycle.

Neither wrapper has a reset; the contents after reset are unknown. Assertions: controls
known, addresses below ``DEPTH``, from the first clock edge on (a simulation from random
initial state can hold the users' reset flops at random values until that edge, when the
synchronized reset starts low and so has no falling edge). With ``OUT_REG = 0`` the read
data is the macro output (or the row multiplexer after it, below, and with ``ECC = 1`` the
decoder after that): users register it before other logic. The timing above is that of
``OUT_REG = 0``; ``OUT_REG = 1`` adds one cycle ("ECC option").

ASAP7 mapping
~~~~~~~~~~~~~

Without ``JICE_ASAP7`` the storage is a behavioral array (simulation, and the
technology-independent elaboration check). With ``JICE_ASAP7`` (synthesis on ASAP7, and the
``common_ram`` testbench) an array of more than 4,096 bits (the flow's
``SYNTH_MEMORY_MAX_BITS``) is tiled from one macro type; smaller arrays stay behavioral and
become flops.

* Macros: single port ``fakeram7_256x256``, ``_64x256``, ``_256x32``, ``_256x34``,
  ``_128x64``, ``_2048x39``, ``_64x21``, ``_64x25``, ``_64x28`` (pins ``clk``, ``ce_in``,
  ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``; no write mask); one read and one write port
  ``fakeregfile_128x64``, ``_64x64``, ``_32x46`` (pins ``wclk``, ``wen_in``, ``waddr_in``,
  ``wdata_in``, ``wmask_in``, ``rclk``, ``ren_in``, ``raddr_in``, ``rdata_out``; the write
  mask is tied to all ones, both clocks to ``clk_i``). Pin names are those of the platform's
  LEF and Liberty views (the platform's own Verilog model of the fakeregfile macros has
  single-port pin names and is not used).
* Choice (``jice_ram_macro_pkg::pick_macro``, at elaboration): the macro whose tiling has
  the least total area (LEF size times the number of tiles); on equal area the fewer tiles.
* Tiling: ``ceil(WIDTH / MW)`` columns side by side, data zero-padded; ``ceil(DEPTH / MD)``
  rows selected by the upper address bits (per port for the register files). With more than
  one row, a register of the last read's row (loaded only on a read) drives a row
  multiplexer after the macro outputs, so the output holds like the macros'.
* Read-during-write on the register files: the wrapper's contract (old word) is that of the
  macro model; the platform's Liberty view does not state the collision behavior.
* Simulation and synthesis: ``jice_ram_1p_macro`` and ``jice_ram_1r1w_macro`` instantiate
  the platform macro by name only when ``SYNTHESIS`` is defined (the netlist needs the
  names; the macros are black boxes from LEF and Liberty). Without ``SYNTHESIS`` they
  instantiate the generic model of the family, ``jice_asap7_sp_model`` or
  ``jice_asap7_rf_model``, at the chosen macro's depth and width. Simulation and lint check
  the tiling and the choice; synthesis checks the named connections against the platform
  views. Models named after a macro exist only for the simulation of a netlist that
  instantiates it: ``fakeregfile_64x64``, ``fakeregfile_32x46`` and ``fakeram7_64x21``
  (the body-controller netlist, whose context state array of 312 bits is over the flop
  limit); a netlist with another macro needs its model added.

Mapping of the arrays of the specification's memory table, as printed by the
``common_ram_asap7`` test (widths as the owning units define them; the bench sizes the
context state array at the full 320 bits of ``jice_pkg::ctx_state_t``, of which the
context store keeps 312, which need the same tiles):

.. list-table::
   :header-rows: 1

   * - Array
     - Kind
     - zonal-gateway
     - body-controller
   * - context key
     - 1-port
     - 256 x 256: 1 ``fakeram7_256x256``
     - 16 x 256: flops
   * - context inverse-cipher key
     - 1-port
     - 256 x 256: 1 ``fakeram7_256x256`` (the size of the context key array, whose mapping
       the test prints; this row is not printed separately)
     - 16 x 256: flops
   * - context H powers
     - 1-port
     - 256 x 512: 1 x 2 ``fakeram7_256x256``
     - 16 x 256: flops
   * - context state
     - 1-port
     - 256 x 320: 1 x 10 ``fakeram7_256x32``
     - 16 x 320: 1 x 16 ``fakeram7_64x21`` (312 bits stored: 1 x 15)
   * - context salt
     - 1-port
     - 256 x 128: 1 x 4 ``fakeram7_256x32``
     - 16 x 128: flops
   * - read reorder buffer, field ring
     - 1r1w
     - 256 x 130: 2 x 3 ``fakeregfile_128x64``
     - 64 x 66: 2 x 2 ``fakeregfile_32x46``
   * - read reorder buffer, descriptor, list and chain rings
     - 1r1w
     - 128 x 130: 1 x 3 ``fakeregfile_128x64``
     - 96 x 66: 1 x 2 ``fakeregfile_128x64``
   * - descriptor prefetch buffer
     - 1r1w
     - 32 x 512: 1 x 12 ``fakeregfile_32x46``
     - 8 x 512: flops
   * - AES companion FIFO
     - 1r1w
     - 64 x 154: 1 x 3 ``fakeregfile_64x64``
     - 64 x 154: 1 x 3 ``fakeregfile_64x64``
   * - output buffer (per channel)
     - 1r1w
     - 64 x 141: 1 x 3 ``fakeregfile_64x64``
     - 16 x 141: flops
   * - job-slot H powers
     - 1r1w
     - 32 x 512: 1 x 12 ``fakeregfile_32x46``
     - 8 x 256: flops

Tiles are given as rows x columns. The entries in parentheses are the mapping if the state
word is 256 bits, as the memory table states. The companion FIFO and output buffer widths
are ``jice_pkg::COMP_W`` and ``$bits(obuf_t)``; the reorder buffer is taken as the data width
plus two flag bits.

ECC option
~~~~~~~~~~

Both wrappers take two more parameters, of type ``bit``:

``ECC`` (default 0)
  1: the stored word is the SECDED code word of ``wdata_i`` (section "SECDED code cells"),
  ``CODE_W = jice_secded_pkg::code_w(WIDTH)`` bits: ``jice_secded_enc`` before the array's
  write data, ``jice_secded_dec`` after the read data (the macro output or the row
  multiplexer, or the behavioral array's read register). ``rdata_o`` is the corrected data.
  The array is ``DEPTH x CODE_W``: the choice between flops and macros and the macro tiling
  ("ASAP7 mapping") take the widened word, so the macro choice may change (a 256 x 256
  array widens to 256 x 288, for which the choice rule gives 1 x 9 ``fakeram7_256x32`` in
  place of one ``fakeram7_256x256``). The
  simulation models are unchanged. The stored width is
  ``jice_ram_macro_pkg::ecc_code_w(WIDTH)``, which restates ``jice_secded_pkg::code_w`` and
  is checked against it at elaboration with ``ECC = 1``: with ``ECC = 0`` the wrapper uses
  neither the code cells nor ``jice_secded_pkg``, so a file list that reads the wrapper
  without them (the FIFO's proof) still elaborates. The storage keeps its instance names
  (``g_flop.mem_q`` holds the code words with ``ECC = 1``).

``OUT_REG`` (default 0)
  1: one register stage after the read data (after the decoder with ``ECC = 1``), loaded
  one cycle after each read (``re_i``, or ``req_i && !we_i``), so that the decoder and the
  macro access share no cycle with the user's logic. Read data and flags arrive two cycles
  after the read and hold until the next read's data arrives (for ``jice_ram_1p`` a write
  no longer makes them undefined). The enable register has no reset: it only decides when
  an output register without reset is loaded, and the output is undefined until the first
  read's data anyway.

=========  =========  ==================================  ====================
``ECC``    OUT_REG    ``rdata_o`` and flags               stored bits per word
=========  =========  ==================================  ====================
0          0          1 cycle after the read (as before)  ``WIDTH``
1          0          1 cycle, through the decoder        ``CODE_W``
0 or 1     1          2 cycles, from a register           as above
=========  =========  ==================================  ====================

Shared stage ``jice_ram_ecc #(WIDTH, ECC, OUT_REG)``. Both wrappers instantiate it as
``u_ecc`` between their ports and their storage, so the code option and the output stage
exist once:

* write side: ``wdata_i`` in, ``st_wdata_o`` out, the stored word (``jice_secded_enc`` with
  ``ECC = 1``, else ``wdata_i``), ``SW`` bits (``ecc_code_w(WIDTH)`` or ``WIDTH``, a local
  parameter computed as in the wrappers);
* read side: ``rd_i`` (a read request to the storage in this cycle: ``req_i && !we_i`` of
  ``jice_ram_1p``, ``re_i`` of ``jice_ram_1r1w``), ``st_rdata_i`` (the storage's read word,
  the cycle after the request) in; ``rdata_o``, ``ecc_ce_o``, ``ecc_ue_o``,
  ``ecc_syndrome_o`` out, through ``jice_secded_dec`` with ``ECC = 1`` (else the word as
  stored and zero flags), with ``OUT_REG = 1`` from the registers loaded in the cycle after
  ``rd_i``;
* no reset (as the wrappers); the assertion that ``rd_i`` is known from the first clock
  edge on; ``clk_i`` and ``rd_i`` are used only with ``OUT_REG = 1``.

The wrappers keep their ports, parameters, latencies and storage instance names; their
behavior is that of the two copies the stage replaces. With ``ECC = 0`` the stage
instantiates neither code cell, so a file list that reads a wrapper without the code cells
(the FIFO proof, the M08 mutant proof) needs ``jice_ram_ecc.sv`` and
``jice_ram_macro_pkg.sv`` only. ``make lint`` (``lint-common``) elaborates the stage alone
with and without ``ECC`` and ``OUT_REG``.

Outputs, in the cycles ``rdata_o`` holds a read's data, decoded from that read:

* ``ecc_ce_o``: a correctable error was corrected (``ce_o`` of the decoder);
* ``ecc_ue_o``: uncorrectable; ``rdata_o`` is not to be used (``ue_o``);
* ``ecc_syndrome_o [SYN_W]``: the syndromes (the decoder's ``syndrome_o``, one byte per code
  word), for the diagnostics registers. ``SYN_W = 8 ceil(WIDTH / 64)``
  (``jice_ram_macro_pkg::ecc_syn_w``) is a local parameter of the wrappers' parameter list,
  checked against ``jice_secded_pkg::syn_w`` at elaboration with ``ECC = 1``.

In other cycles (after a ``jice_ram_1p`` write with ``OUT_REG = 0``, before the first read)
they are undefined like ``rdata_o``: a user takes them only with the read data, from its own
record of the reads it issued. With ``ECC = 0`` the three outputs are 0.

Every user instantiates the wrappers with ``ECC = 0`` and ``OUT_REG = 0`` and leaves the
three outputs open; the lint waivers of the open outputs name these ports only (Verilator
``PINMISSING`` matched by port name; slang's unconnected-output check, which has no match by
name, is off, the Verilator rule keeping every other port checked). Every user is switched
to ``ECC = 1`` by the integration of the safety mechanisms, which also sets each array's
``OUT_REG`` with the read latency the unit is built for, and adds the error handling per
array class, the counters, registers and alarm pins, the write-back and scrubbing of the
context arrays, and the error injection (an XOR mask on the code word at the write, which
needs a new input of the wrappers). None of that is built; it is specified in
:doc:`safety`.

FIFO and skid buffer
--------------------

``jice_fifo #(WIDTH, DEPTH, RAM=0, CLEAR_ON_POP=0)``
  Ports: ``clk_i``, ``rst_ni``, ``flush_i``, ``in_valid_i``, ``in_ready_o``, ``in_data_i``,
  ``out_valid_o``, ``out_ready_i``, ``out_data_o``, ``count_o``.

  First-word fall-through, full throughput (one push and one pop per cycle), ``count_o``
  words held.

  * ``in_ready_o`` is high while fewer than ``DEPTH`` words are held (from the count
    register; it does not depend on ``out_ready_i``, so a full FIFO takes no word in the
    cycle it is popped). ``out_valid_o`` comes from registers.
  * Latency: a word pushed into an empty FIFO is at the output in the next cycle.
  * ``RAM=0``: flop array, head word through a multiplexer of ``DEPTH`` entries.
  * ``RAM=1``: a ``jice_ram_1r1w`` of ``DEPTH`` words and a two-entry output buffer (head
    and skid registers; ``out_data_o`` is the head register). Reads are issued ahead
    whenever the buffer, counting the read in flight, has room, which keeps one pop per
    cycle; a word pushed while neither the RAM nor a read in flight holds data goes straight
    to the buffer (no RAM latency). Needs ``DEPTH >= 2``.
  * ``flush_i`` empties the FIFO at the end of its cycle: a word pushed in that cycle is
    dropped, a word popped in that cycle is a normal transfer.
  * ``CLEAR_ON_POP=1`` (flop storage only, checked at elaboration): a popped word is written
    with zeros in its pop cycle (a push into the same word wins), so no popped word stays
    in the storage; used where the words hold key material (context answers of the
    formatter, tag results, the GHASH side port). Asserted: a popped word reads zero in
    the next cycle unless pushed again.
  * Assertions: no overflow (count at most ``DEPTH``, no push when full), no underflow (no
    pop when empty, ``out_valid_o`` only with words held), the count follows the transfers,
    valid/ready rules on both sides (valid held and data stable until taken, except across a
    flush), controls known, ``in_ready_o`` exactly while not full, ``out_valid_o`` exactly
    while not empty (flop storage), and order: every popped word is the oldest word held
    (a shadow queue, simulation only, the run-time form of the proof's tracked word);
    ``RAM=1``: every word in exactly one place (RAM, in flight, buffer), no read of an empty
    RAM, no arrival at a full buffer.

``jice_skid #(WIDTH)``
  Ports: ``clk_i``, ``rst_ni``, ``in_valid_i``, ``in_ready_o``, ``in_data_i``,
  ``out_valid_o``, ``out_ready_i``, ``out_data_o``.

  Two registers (output and skid); ``in_ready_o`` is the registered "skid empty",
  ``out_valid_o`` and ``out_data_o`` are registers: no combinational path through the cell.
  Latency one cycle; full throughput. Assertions: ``JICE_ASSERT_HS`` on both sides, controls
  known, skid used only while the output is stalled.

Arbiters
--------

``jice_rr_arb #(N)``
  Ports: ``clk_i``, ``rst_ni``, ``req_i[N]``, ``take_i``, ``gnt_o[N]``, ``gnt_idx_o``,
  ``gnt_valid_o``.

  ``jice_wrr_arb`` with a one-bit weight of 1 for every requester: every take ends its run,
  so the pointer always moves past the grant; the run counter and pointer holder of the
  weighted arbiter are constant zero and vanish in synthesis. Its assertions are those of
  ``jice_wrr_arb``.

  ``gnt_o`` (one-hot), ``gnt_idx_o`` and ``gnt_valid_o`` are registers loaded every cycle
  with the first requester at or after the priority pointer, from that cycle's ``req_i``.
  ``take_i`` consumes the current grant and moves the pointer past ``gnt_idx_o``; the grant
  loaded in the same cycle already uses the moved pointer, so one requester that keeps
  requesting alone is granted every cycle, and several share the cycles in turn. Without a
  take the pointer stays, and the grant may change to another requester.

  **When take_i may be asserted**: only in a cycle where ``gnt_valid_o`` is high and the
  granted requester still requests (``req_i[gnt_idx_o]``), since the grant was computed from
  the previous cycle's requests. A request may fall at any time, whether it was granted or
  not (the read DMA's eligibility does); a grant to a request that has fallen is not taken,
  and the grant is computed again from the current requests. The usual consumer logic is
  ``take = gnt_valid_o && req_i[gnt_idx_o] && ready``.

  Fairness: a requester whose request stays high sees at most ``N-1`` takes of others before
  its own, whatever the other requests do (each take moves the pointer towards it). A
  requester that lowers its request before it is taken has no bound: its count starts again
  when it asks again. Assertions: one-hot grant, ``gnt_valid_o`` and ``gnt_idx_o`` consistent
  with ``gnt_o``, grant only to a requester of the previous cycle, some grant after any
  request, the take rule above, and (simulation only) the fairness bound per requester; a
  cover point for a grant whose request has fallen.

``jice_wrr_arb #(N, WEIGHT_W)``
  Ports: as ``jice_rr_arb``, plus ``weight_i``: ``logic [N-1:0][WEIGHT_W-1:0]``,
  ``weight_i[i]`` the weight of requester i.

  The pointer holder keeps the highest priority for up to its weight of consecutive takes
  (0 taken as 1); the take that reaches the weight moves the pointer past it; a take of any
  other requester starts a new run for that requester. ``weight_i`` is quasi-static. Same
  take rule as ``jice_rr_arb``; requests may fall at any time. Fairness, for a requester whose
  request stays high: at most the sum of the other requesters' weights (0 counted as 1), at
  most ``(N-1) * (2^WEIGHT_W - 1)``, takes of others. The simulation assertion ``fair_a``
  checks that sum per requester, each weight at its largest since the wait began (weights
  are register settings and may change); with constant weights it is the bound that
  ``dv/formal`` proves. Additional assertion: the run counter is non-zero exactly while
  there is a pointer holder.

Credit counter
--------------

``jice_credit #(MAX)``
  Ports: ``clk_i``, ``rst_ni``, ``take_i``, ``give_i``, ``avail_o``, ``count_o``.

  Starts at ``MAX``. ``take_i`` spends a credit, ``give_i`` returns one, both together leave
  the count unchanged. ``avail_o = count_o != 0``, from the register: a returned credit can
  be spent from the next cycle. Rules: ``take_i`` only while ``avail_o``; ``give_i`` never
  above ``MAX``. Assertions: no underflow, no overflow, count at most ``MAX``, the count
  follows takes and returns, ``avail_o`` exactly while the count is not zero, the count
  ``MAX`` in the first cycle out of reset, controls known.

Verification
------------

* ``dv/unit/common`` (bench ``common``, top ``tb_common``): random traffic against
  independent models, selected by ``+test``: ``fifo`` (flop FIFOs of depth 5 and 1, a RAM
  FIFO of depth 8 and a skid buffer of ``AXI_DATA_W`` bits against SystemVerilog queues:
  order, count, capacity, fall-through latency, one transfer per cycle at full rate,
  flushes), ``arb`` (``jice_rr_arb`` with ``NUM_QUEUES`` and ``jice_wrr_arb`` with
  ``NUM_QUEUES + 1`` requesters and random weights, every grant predicted by a behavioral
  model of the rule above, fairness bound), ``credit``, ``cdc`` (both directions between
  500 MHz and 100 MHz clocks, response noise outside ``dst_ack_i``), ``misc``
  (``jice_sync``, ``jice_rst_sync`` with random reset pulses and scan bypass,
  ``jice_clk_gate`` with enable changes in both clock phases).
* Bench ``common_ram`` (top ``tb_common_ram``, built with ``JICE_ASAP7`` and the macro
  models): every array of the memory table at the configuration's size, two odd-depth
  arrays tiled in depth, and a RAM FIFO on register-file macros, each against its own model.
* ``dv/formal`` (``make formal``): SymbiYosys proofs (engine ``abc pdr``, unbounded) of
  ``jice_fifo`` with flop storage (depth 4 and 3), ``jice_rr_arb`` (4 and 3 requesters),
  ``jice_wrr_arb`` (3 requesters, 2-bit weights, weights free but constant) and
  ``jice_credit`` (MAX 5 and 1). Each property is written once as an immediate assertion in
  the wrapper and once as the corresponding concurrent assertion in the cell (run in
  Verilator by the tests above); the FIFO order property (one word, chosen by the solver,
  tracked from push to pop) corresponds to the testbench's queue model. The proofs were
  checked to fail on planted faults in each cell.
* The SECDED code cells: bench ``secded`` (top ``tb_secded``, suite tests
  ``secded_encode``, ``secded_single``, ``secded_double``) against the bench's own model of
  the code and the code words of ``dv/tests/gen_secded.py``, at every width of this
  section's tables and the configuration's array widths; the wrappers' ``ECC`` and
  ``OUT_REG`` options (behavioral storage, both wrappers, 64 and 130 bits) by
  ``secded_ram``, with flips injected into the stored words; SymbiYosys proofs of the code's
  properties at 8, 64, 72 and 130 bits (``dv/formal/secded.sby``). :doc:`../verification`,
  "SECDED code cells bench". ``make lint`` (``lint-common``) elaborates the cells at 8, 32,
  64, 72, 128, 130, 256 and 512 bits and the wrappers with both options, also tiled from the
  ASAP7 macro models; the tiled wrappers with ``ECC = 1`` are not simulated. Every user
  keeps ``ECC = 0`` and ``OUT_REG = 0``, where the wrappers' benches above apply
  unchanged.
* ``jice_hs_cdc`` is checked by simulation only: metastability and the timing of the held
  buses are matters of the flow's constraints, not of RTL simulation. The ``cdc`` test of
  the suite resets neither side; the reset behavior above has no test in the suite (the
  source reset rule is covered by its assertion only).

