Route stage and output sequencer: ``jice_route``, ``jice_outseq``
=================================================================

The route stage sits after the AES unit and sends each token's result to its consumers; the
output sequencer of each channel buffers the output-buffer entries and emits a job's data
blocks, then its end record with the tag unit's result. Ports: :doc:`../interfaces`,
sections "Route stage" and "Output sequencer".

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
HKEY       H-power unit: ``h_valid_o``, ``h_o`` = ``aes_block_i``; a flush token
           (``data[0]`` set) gives nothing.
FILL       nothing.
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
