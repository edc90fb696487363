Route stage and output sequencer: ``jice_route``, ``jice_outseq``
=================================================================

The route stage sits after the AES unit and sends each token's result to its consumers; the
output sequencer of each channel buffers the output-buffer entries and emits a job's data
blocks, then its end record with the tag unit's result. Ports: :doc:`../interfaces`,
sections "Route stage" and "Output sequencer".

Of the section "Next release: return path", the route stage's return path, chain-end
marker, inverse-cipher key register, CMAC MAC output and XTS rows (the TEXT output XOR
T_j, the stealing return, the tail and the XTS end marker) are built in RTL, as is the
output sequencer's part (detached and self-result markers). The key import tests exercise
the return path and the marker, the top-level CMAC tests the MAC token, the top-level XTS
tests (zonal-gateway) the XTS rows. The other sections describe the built stage.

.. contents::
   :local:

Route stage (``jice_route``)
----------------------------

One registered stage; no backpressure in or out (the AES and the route stage never stall:
the formatter's credits guarantee the output buffers' room, GHASH and the tag unit take every
beat). Per token (``aes_valid_i``, ``aes_block_i``, ``aes_comp_i``):

=========  ==================================================================================
Kind       Outputs (next cycle)
=========  ==================================================================================
TEXT       out = (``data`` XOR keystream) with bytes at and beyond ``nbytes`` zero. GHASH:
           ``GH_TEXT`` with the ciphertext: out on encryption, ``data`` masked on decryption.
           Output buffer of the channel: out, ``nbytes``.
AAD        GHASH: ``GH_AAD`` with ``data`` masked. Inline channel only: also an output-buffer
           entry with the masked block (the inline egress re-packs the header).
LEN        GHASH: ``GH_LEN`` with ``data``.
NULL       GHASH: ``GH_NULL`` with ``data`` (status [7:0], phase [11:8]).
J0         tag unit: ``tag_ekj0_t`` {chan, slot, dir, tag length = ``nbytes``, E(K,J0) =
           ``aes_block_i``}.
TAG        tag unit: ``tag_exp_t`` {chan, slot, tag = ``data`` masked to ``nbytes``}.
HKEY       H-power unit: ``h_valid_o``, ``h_o`` = ``aes_block_i``, ``h_ikey_o`` =
           ``aes_ikey_i``; a flush token (``data[0]`` set) gives no ``h_valid_o`` and loads
           ``h_ikey_o`` only (with the zero key's inverse-cipher key).
FILL       nothing, unless it is a chain-end marker, an XTS tail or an XTS end marker ("Next
           release: return path").
=========  ==================================================================================

``gh_o.first`` is the token's ``first``. A token with ``last`` (LEN, TAG or NULL) also writes
a job-end marker (``job_end`` set, slot) into its channel's output buffer. A token writes at
most one output-buffer entry, since TEXT and AAD are never last: ``obuf_we_o`` is one-hot or
zero and ``obuf_o`` is shared by the two channels.

Byte mask: byte *i* of a block (bits [127-8i:120-8i]) is kept when *i* < ``nbytes``. Pad
bytes are zero on the way to GHASH and never reach an output buffer.

Registers: the valid flags (``gh_valid_o``, ``ekj0_valid_o``, ``exp_valid_o``,
``h_valid_o``, ``obuf_we_o``) are reset; the data registers load only with a token that uses
them: the GHASH data register (AAD, TEXT, LEN, NULL), and one side register shared by the
output-buffer data, E(K,J0), the expected tag and H, since a token has only one of these
results. The companion fields (channel, slot, direction, ``nbytes``, ``first``, ``last``,
GHASH kind) share one register loaded with every token. Timing: the AES output register,
XOR, AND with the mask, a 2:1 multiplexer, the output register.

Assertions: the companion kind is known with ``aes_valid_i``; TEXT and AAD never carry
``last``; at most one output-buffer write per cycle; the output valid flags are known.

Output sequencer (``jice_outseq``)
----------------------------------

.. code-block:: text

   wr_i --> jice_fifo (RAM = 1: DEPTH x obuf_t in jice_ram_1r1w, two-entry output buffer)
                 |                                                   credit_o = head taken
                 +--> head --> output register --> out_o
                                 ^
                         res_i --+ (at a job-end marker)

* Write side: every ``wr_valid_i`` pushes the entry; there is no backpressure. The
  formatter holds a credit for every entry in the buffer or on its way to it, so the buffer
  never overflows (asserted).
* The buffer is a ``jice_fifo`` with its storage in a ``jice_ram_1r1w``: reads are issued
  ahead into its two-entry output buffer, and an entry written while the buffer is empty
  bypasses the RAM, so the head is valid in the cycle after the write.
* Output register (``out_valid_o``, ``out_o`` from flops, valid/ready): it loads when empty
  or taken. A data entry at the head becomes a data item {``job_end`` clear, slot,
  ``nbytes``, data, ``ST_OK``, ``PH_NONE``}. A job-end marker at the head waits for the tag
  unit's result (``res_valid_i``); when both are there the end record {``job_end`` set, slot,
  ``nbytes`` = tag length, ``data`` = tag, status, phase} is loaded and ``res_ready_o`` is
  set in the same cycle; the result's slot must equal the marker's (asserted).
* ``credit_o``: one pulse per entry taken from the buffer (the output register's load).
* Latency: an entry written in cycle *t* into an empty buffer is on ``out_o`` from cycle
  *t* + 2. Throughput: one item per cycle while ``out_ready_i`` is high and entries are
  there; a job's data items follow one another without a gap, the end record comes as soon
  as the result is there, and the next job's entries follow without a gap.
* Credit round trip at zonal-gateway: formatter decision, output register 1, AES 57, route 1,
  buffer write, head 1, credit counter 1: a credit is usable again about 61 cycles after it
  was spent. With ``DEPTH`` = 64 the look-aside stream keeps one token per cycle while the
  sequencer drains at full rate; each cycle the sequencer waits (for a tag result, or for
  ``out_ready_i``) beyond the three spare credits delays the formatter's next TEXT or last
  token by one cycle.

Assertions: ``out_o`` and ``res_i`` handshakes; no write when the buffer is full (and the
FIFO's own count, overflow and underflow checks); the result's slot matches the marker's.

Next release: return path
-------------------------

The route stage gains the return path of the chain unit (:doc:`chain`), the chain-end
marker, the inverse-cipher key of an install, the CMAC MAC output (:doc:`cmac`) and the XTS
output XOR with T_j from the companion word (:doc:`xts`). Built in ``jice_route``: the
``ret`` row (``ret_valid_o``, ``ret_o``), the chain-end marker row (``obuf.det``), the
HKEY row (``h_ikey_o``, with ``aes_ikey_i`` from the AES unit's ``out_ikey_o``) and the
``mac`` row with the CMAC MAC port (``cmac_mac_valid_o``, ``cmac_mac_o``, to the tag unit
at ``jice_top``), the ``xts`` rows and the ``sres`` row (``obuf.sres``), with the added
assertions below. At ``jice_top`` ``ret_valid`` and ``ret`` go to the formatter's chain
unit, ``h_ikey`` to the context store.

Companion fields added to ``comp_t`` (``jice_pkg``; ``COMP_W`` grows from 145 to 154 bits,
so the AES companion FIFO is 64 x 154, still three ``fakeregfile_64x64`` columns):

===========  =====  ======================================================================
Field        Bits   Meaning
===========  =====  ======================================================================
``ret``      1      return token: the AES output goes to the chain unit, nowhere else
``chain``    4      ``CHAIN_W``: the chain of a return token or of a chain-end marker
``cend``     1      chain-end marker: on a ``TOK_FILL`` with ``last``, the job is detached
                    (its result comes later to the write DMA)
``mac``      1      CMAC MAC token: the AES output goes to the tag unit's CMAC input
``xts``      1      XTS token: TEXT output = AES output XOR ``data``, or (FILL) the
                    stealing tail; never GHASH-bound
``sres``     1      self-result marker: on a ``TOK_FILL`` with ``last``, the end record is
                    the marker's own status and phase (XTS)
===========  =====  ======================================================================

``obuf_t`` gains ``det`` (1) and ``sres`` (1) (141 bits: three ``fakeregfile_64x64``
columns at zonal-gateway, flops at body-controller); ``out_item_t`` gains ``det`` (1).

Rows added to the table of "Route stage (``jice_route``)"; ``ret`` is decided first:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Token
     - Outputs (next cycle)
   * - ``ret`` = 1 (kind TEXT)
     - chain unit: ``ret_valid_o``, ``ret_o`` = {``comp.chain``, ``aes_block_i`` XOR
       ``data``} (no mask; ``data`` is zero on the chain unit's tokens and the tweak on an
       XTS stealing return token). No GHASH input, no output-buffer entry, no tag unit
       input.
   * - ``mac`` = 1 (kind TEXT; the MAC token of a CMAC job)
     - tag unit: ``cmac_mac_valid_o``, ``cmac_mac_o`` = {``comp.slot``, ``aes_block_i``}.
       Nothing else.
   * - ``xts`` = 1, kind TEXT, ``ret`` = 0
     - look-aside output buffer: out = ``aes_block_i`` XOR ``data`` (``data`` = T_j; the
       same XOR as a GCM TEXT token's), ``nbytes`` 16. No GHASH input.
   * - ``xts`` = 1, kind FILL, ``last`` = 0 (XTS stealing tail)
     - look-aside output buffer: ``data`` masked to ``nbytes`` (1 .. 15). No GHASH input.
   * - FILL with ``cend`` = 1 and ``last`` = 1 (chain-end marker)
     - look-aside output buffer: a job-end marker with ``obuf.det`` = 1. Nothing to GHASH.
   * - FILL with ``sres`` = 1 and ``last`` = 1 (XTS end marker)
     - look-aside output buffer: a job-end marker with ``obuf.sres`` = 1 and the status and
       phase (``data[11:0]``) in its ``data``, bits [127:12] zero (the only bits kept).
       Nothing to GHASH. The marker may carry ``xts`` or not: ``sres`` decides.
   * - HKEY (a flush token included)
     - also ``h_ikey_o`` = the AES unit's ``out_ikey_o`` (256 bits, the key's
       inverse-cipher key), registered with ``h_o`` (a flush token gives no ``h_valid_o``)

Registers: ``ret_o.block`` comes from the shared side register (a return token has no other
result), so a flush token also reloads it (with E(0, 0^128)); ``ret_valid_o`` is reset;
``ret_o.chain`` is in the companion register. ``h_ikey_o`` is a 256-bit register loaded only
by an HKEY token, a flush token included (which loads the zero key's inverse-cipher key, not
a context's), so the zeroize flush clears it of every installed key. The added timing is a
2:1 multiplexer in front of the side register. The XTS output and the return block use
the TEXT path's XOR of ``aes_block_i`` with ``data``; the XTS tail uses the AAD path's mask
of ``data``; the CMAC MAC output is the side register (a MAC token has no other result):
no new logic follows the AES output register beyond a select. The XTS decisions (``xts``
and ``sres`` with the kind and ``last``) come from the companion word, not from the AES
output, and only change the mask, the select and the write and valid flags.

Output sequencer, look-aside instance: a job-end marker with ``det`` set is emitted at
once as the end record {``job_end``, ``det`` = 1, slot, ``nbytes`` 0, ``data`` 0,
``ST_OK``, ``PH_NONE``}: the job is detached and its result goes to the write DMA later
(:doc:`chain`, "Results of chain jobs"). A marker with ``sres`` set is emitted at once as
{``job_end``, slot, ``nbytes`` 0, ``data`` 0, status and phase from the marker}. Neither
waits for or pops the tag unit's result FIFO. The inline instance has no such marker
(asserted). So a chain job's marker never holds the look-aside output.

Added assertions: a ``ret`` or ``mac`` token is a cipher token of the look-aside channel
and never has ``last``; ``cend`` and ``sres`` only on a FILL with ``last``, never both; an
``xts`` token never GHASH-bound; at most one of ``ret_valid_o``,
``gh_valid_o``, ``obuf_we_o`` and the tag outputs per token; ``h_ikey_o`` loaded only with
``h_valid_o`` or a flush token. Built: a ``ret`` token is a TEXT token of the look-aside channel
without ``last``; a ``mac`` token is a TEXT token of the look-aside channel without ``last`` and
without ``ret``; ``cend`` only on a look-aside FILL with ``last``; ``sres`` only on a look-aside
FILL with ``last`` and without ``cend`` (``sres_kind_a``); ``last`` on a FILL only with ``cend`` or
``sres``; an ``xts`` token is a look-aside TEXT or FILL (``xts_kind_a``), never a MAC token, a
chain-end marker or a ``first`` token (``xts_flags_a``), and never GHASH-bound (``xts_no_gh_a``); an
XTS TEXT token (not a return) has ``nbytes`` 16 and the XTS tail 1 .. 15 (``xts_text_bytes_a``,
``xts_tail_bytes_a``); ``ret_valid_o`` and ``cmac_mac_valid_o`` one-hot with ``gh_valid_o``, the tag
outputs and ``h_valid_o``, and never with an output-buffer write; ``cmac_mac_o`` known while valid;
no ``det`` or ``sres`` marker in the inline buffer; ``h_ikey_o`` changes only with ``h_valid_o`` or
after a flush token, and is known with ``h_valid_o``. Cover points: a return output, a MAC output
(``mac_c``), a chain-end marker written (``cend_c``); XTS: a TEXT token's output (``xts_text_c``),
the stealing return with T1 (``xts_ret_c``), the tail (``xts_tail_c``), an XTS end marker written
(``sres_c``); in the output sequencer, an XTS end record emitted (``sres_out_c``). The XTS cover
points are not in the coverage plan (``dv/coverage/cover_points.txt``).
