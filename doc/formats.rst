Memory and record formats
=========================

All memory records are little-endian: byte *k* of a record is at address ``base + k`` and in
bits ``[8k+7:8k]`` of the record as ``jice_pkg`` defines it. Multi-byte numeric fields are
little-endian. Byte strings (IV, AAD, payload, tag) are in memory in string order, byte 0 at
the lowest address. Inside the engine a 128-bit block holds byte 0 of its string in bits
``[127:120]``, the bit order of NIST SP 800-38D; the read DMA and write DMA convert.

Built in RTL, in both shipped configurations: the descriptor's algorithm field (ALG) with
the key import descriptor (ALG 3 and 4), the CMAC descriptor (ALG 1, with ``CMAC_EN``), the
data-unit size field ``DU_SIZE`` (checked to be zero), context usage (GCM, CMAC with
``CMAC_EN``, and KEK), the status ``UNWRAP_FAIL``, the error phase ``BLOB``, and the
key-load port's ``usage`` field and 3-bit response with ``BAD_USAGE``. Built in the
scheduler and the context store with their parameter ``XTS_EN`` (default 0): the XTS
descriptor checks, the usage XTS, the key-load port's ``key2`` field, the ``BAD_KEY2``
response and the refused import that the chain unit ends with ``KEY_REFUSED``. Not yet
built in RTL: the XTS jobs themselves (the formatter's XTS chains and tokens) and the
top-level ``XTS_EN``; ``jice_top`` gives ``XTS_EN`` = 0, so in both shipped configurations
ALG 2 ends with ``DESC_MALFORMED``, an INSTALL with usage XTS is answered ``BAD_USAGE``, an
import with it ends with ``DESC_MALFORMED``, ``key2`` is ignored and ``BAD_KEY2`` and
``KEY_REFUSED`` are never given. Everything else on this page describes the built
engine.

.. contents::
   :local:

Descriptor (64 bytes, ``desc_t``)
---------------------------------

Descriptors sit in a ring of ``2^DR_SIZE`` entries at ``DR_BASE`` (64-byte aligned).

============  ======  ==========================================================
Bytes         Field   Meaning
============  ======  ==========================================================
0..3          CTRL    control word, below
4..7          SGCNT   [9:0] AAD SG entries, [19:10] source SG entries, [29:20]
                      destination SG entries, [31:30] reserved
8..15         COOKIE  returned unchanged in the completion record
16..19        AADLEN  AAD length in bytes; bits [31:24] reserved
20..23        PLDLEN  payload length in bytes; bits [31:24] reserved
24..39        IV      IV_INLINE = 1: the IV, IV byte 0 at byte 24, IV_LEN <= 16,
                      bytes after the IV ignored; IV_INLINE = 0: bytes 24..31 the
                      IV pointer, bytes 32..39 reserved
40..47        AADPTR  AAD address, or address of the AAD SG list
48..55        SRCPTR  source address, or address of the source SG list
56..63        DSTPTR  destination address, or address of the destination SG list
============  ======  ==========================================================

CTRL (bytes 0..3):

=======  ==========  ===============================================================
Bits     Field       Meaning
=======  ==========  ===============================================================
0        DIR         0 encrypt (or GMAC generate), 1 decrypt (or GMAC verify)
1        IV_INLINE   IV in descriptor bytes 24..39
2        AAD_SG      AADPTR is an SG list of SGCNT[9:0] entries
3        SRC_SG      SRCPTR is an SG list of SGCNT[19:10] entries
4        DST_SG      DSTPTR is an SG list of SGCNT[29:20] entries
5        IRQ         the completion counts toward the queue's interrupt
7:6      DU_SIZE     XTS only (ALG 2), the data-unit size (``du_size_e``): 0 the whole
                     payload as one unit, 1 512 bytes, 2 4,096 bytes, 3 reserved; zero
                     for every other ALG (reserved there)
12:8     TAG_LEN     tag length in bytes: 4, 8, 12, 13, 14, 15 or 16 (CMAC: 4 .. 16;
                     XTS and import: 0)
15:13    ALG         algorithm (``alg_e``), below; 0 is GCM/GMAC, the value of these
                     bits in every descriptor written for the first release
22:16    IV_LEN      IV length in bytes, 1..64
23       reserved    zero
31:24    CTX         context index
=======  ==========  ===============================================================

GMAC is a job with ``PLDLEN = 0``; an empty job has ``AADLEN = PLDLEN = 0``.

Algorithm (``alg_e``, CTRL[15:13], 3 bits; ``desc_ctrl_t.alg``, ``job_t.alg``):

=====  ===================  ==========================================  ============  ========
Value  Name                 Job                                         Usage needed  Enable
=====  ===================  ==========================================  ============  ========
0      ``ALG_GCM``          GCM or GMAC, the fields above               GCM           always
1      ``ALG_CMAC``         AES-CMAC generate (DIR 0) or verify (DIR    CMAC          CMAC_EN
                            1), NIST SP 800-38B; "CMAC descriptor"
2      ``ALG_XTS``          AES-XTS encrypt or decrypt, IEEE Std        XTS           XTS_EN
                            1619-2018; "XTS descriptor"
3      ``ALG_KW_IMPORT``    key import, blob wrapped with KW (NIST SP   KEK           KWRAP_EN
                            800-38F, section 6.2)
4      ``ALG_KWP_IMPORT``   key import, blob wrapped with KWP (NIST SP  KEK           KWRAP_EN
                            800-38F, section 6.3)
5..7   reserved             the job ends with ``DESC_MALFORMED``        none          none
=====  ===================  ==========================================  ============  ========

A job whose ALG is reserved, or names an algorithm whose enable parameter is 0 in the
configuration (``CMAC_EN``, ``XTS_EN``, ``KWRAP_EN`` of ``jice_top``; zonal-gateway has all
three, body-controller CMAC and key import but no XTS; ``CFG2`` reads them back,
:doc:`registers`), ends with ``DESC_MALFORMED`` at dispatch. As built, ``jice_top`` has
``KWRAP_EN`` only (1 in both shipped configurations) and no CMAC or XTS: ALG 1 and 2 end
with ``DESC_MALFORMED`` in every configuration. A job whose algorithm needs
another usage than its context's ends with ``POLICY_DENIED`` (phase ``DISPATCH``, found by
the formatter after the context read): a KEK context serves key import only, and key import
takes only a KEK. The fields of a CMAC and an XTS descriptor are in "CMAC descriptor (ALG
1)" and "XTS descriptor (ALG 2)" below.

Field totals and SG lists:

* AAD: ``AADLEN`` bytes at AADPTR (or gathered from its SG list).
* Source: the payload, ``PLDLEN`` bytes; on decryption the expected tag follows it directly
  (``TAG_LEN`` more bytes), so the source total is ``PLDLEN`` plus ``TAG_LEN`` on decryption.
* Destination: the output payload, ``PLDLEN`` bytes; on encryption the tag follows it
  directly, so the destination total is ``PLDLEN`` plus ``TAG_LEN`` on encryption.
* An SG flag with a total of zero bytes reads no list. When a list's lengths do not add up
  to its field's total, the job ends with ``SG_MISMATCH`` (phase ``SG``).

Descriptor checks (the job ends with ``DESC_MALFORMED``, phase ``DISPATCH``, no data access):
a reserved bit set (CTRL, SGCNT, AADLEN, PLDLEN, IV bytes 32..39 when not inline); TAG_LEN not
allowed; IV_LEN 0 or above 64; IV_INLINE with IV_LEN above 16; CTX at or above the number of
contexts; an SG flag set with its count zero while the field's total is not zero; a pointer in
use (IV pointer when not inline, AADPTR when AADLEN > 0, SRCPTR and DSTPTR when their totals
are not zero) with bits set at or above ``AXI_ADDR_W``; ALG reserved or not enabled by the
configuration; DU_SIZE not zero with an ALG other than XTS; for an import, a CMAC or an
XTS job, the checks of "Key import descriptor", "CMAC descriptor" or "XTS descriptor".

Key import descriptor (ALG 3 and 4)
-----------------------------------

An import unwraps a key blob from memory under a KEK context and installs the key into a
target context through the key-load port's install sequence (:doc:`units/ctx`, "Key import
install"; the unwrap: :doc:`units/chain`). The key never leaves the engine: it goes from the
unwrap's registers into the install, never to memory, to a software-visible register or to
a bus. The same 64 bytes as a GCM descriptor, with these fields:

==========  ==========  ==========================================================
Bytes       Field       Meaning
==========  ==========  ==========================================================
0..3        CTRL        DIR = 1 (unwrap), IV_INLINE, AAD_SG, SRC_SG, DST_SG = 0,
                        IRQ as for every job, TAG_LEN = 0, IV_LEN = 0, ALG = 3
                        (KW) or 4 (KWP), CTX = the KEK context; reserved bits zero
4..7        SGCNT       zero
8..15       COOKIE      returned in the completion record
16..19      AADLEN      zero
20..23      BLOB_LEN    wrapped blob length in bytes (the PLDLEN field): one of the
                        lengths of the table below; bits [31:24] reserved
24..39      IMP_ATTR    target and install attributes (``imp_attr_t``), below
40..47      AADPTR      zero
48..55      BLOB_PTR    address of the wrapped blob (the SRCPTR field), any byte
                        alignment; the blob is one contiguous extent
56..63      DSTPTR      zero
==========  ==========  ==========================================================

IMP_ATTR (bytes 24..39, ``imp_attr_t``, 128 bits, byte 24 in bits [7:0]):

=========  ==========  ================================================================
Byte       Field       Meaning
=========  ==========  ================================================================
24         TGT_CTX     target context index; not the KEK (CTX) and below ``NUM_CTX``
25 [1:0]   KEY_SIZE    0 AES-128, 1 AES-192, 2 AES-256; a size of ``AES_KS_MASK``
25 [3:2]   USAGE       usage of the target (``usage_e``, "Context usage")
25 [4]     XPN         extended packet numbers (usage GCM only)
25 [7:5]   reserved    zero
26..27     POLICY      usage policy of the target (``policy_t``, little-endian)
28..31     SSCI        XPN: the SSCI as a byte string, byte 28 its first (most
                       significant) byte; zero when XPN is 0
32..39     reserved    zero
=========  ==========  ================================================================

Wrapped plaintext (the key data of SP 800-38F, which KW-AD and KWP-AD return): the secret
part of the install, in this order, with no other byte:

* the key, ``KEY_SIZE`` bytes (16, 24 or 32), key byte 0 first (it becomes bits [255:248]
  of the install's key, as on the key-load port);
* for XPN = 1: the salt, 12 bytes, its first byte first;
* for USAGE XTS: Key2, ``KEY_SIZE`` bytes (the key above is Key1);
* for KWP only: the zero pad of the standard up to a multiple of 8 bytes.

Blob lengths. The plaintext length *P* follows from the attributes; BLOB_LEN must be the
length below, else the job ends with ``DESC_MALFORMED``. KW needs *P* to be a multiple of 8
bytes, so an XPN key is imported with KWP only.

===============================  ==========  ======  ===========  ============
Attributes                       Key size    *P*     KW blob      KWP blob
===============================  ==========  ======  ===========  ============
GCM, CMAC or KEK, XPN 0          128         16      24           24
GCM, CMAC or KEK, XPN 0          192         24      32           32
GCM, CMAC or KEK, XPN 0          256         32      40           40
GCM, XPN 1                       128         28      not allowed  40
GCM, XPN 1                       192         36      not allowed  48
GCM, XPN 1                       256         44      not allowed  56
XTS                              128         32      40           40
XTS                              256         64      72           72
===============================  ==========  ======  ===========  ============

A blob of *m* bytes has *m*/8 semiblocks, of which *n* = *m*/8 - 1 are key data; the unwrap
takes 6*n* inverse-cipher steps (12 for a 24-byte blob, 24 for 40 bytes, 48 for 72 bytes).

Import checks at dispatch (``DESC_MALFORMED``, phase ``DISPATCH``, no data access), besides
the ALG checks above: DIR not 1; IV_INLINE, an SG flag, TAG_LEN, IV_LEN, SGCNT, AADLEN,
AADPTR or DSTPTR not zero; a reserved bit of IMP_ATTR or BLOB_LEN set; TGT_CTX equal to CTX
or at or above ``NUM_CTX``; KEY_SIZE not in ``AES_KS_MASK`` (or 3); USAGE XTS with key size
192, or a USAGE whose enable is 0 (CMAC_EN, XTS_EN; KEK needs KWRAP_EN, which the ALG check
already requires); XPN 1 with a USAGE other than GCM; SSCI not zero with XPN 0; BLOB_LEN not
the length of the table; BLOB_PTR with bits set at or above ``AXI_ADDR_W``. Then, as for
every job, ``CTX_INVALID`` when the KEK context is not valid.

After the context read (``POLICY_DENIED``, phase ``DISPATCH``): the KEK context's usage is
not KEK; its policy lacks ALLOW_LA, ALLOW_DEC or the queue's ALLOW_QUEUE bit; its key size
is not in ``AES_KS_MASK``.

During the job: a read error of the blob ends it with ``RD_SLVERR`` or ``RD_DECERR``, phase
``BLOB``; a flush of its queue with ``ABORTED`` until the unwrap has passed (the install then
completes); a failed integrity check (KW: the initial value; KWP: the initial value, the
length, the pad bytes) with ``UNWRAP_FAIL``, phase ``NONE``, the same for every check, so
the status is no oracle on which one failed. On any failure the target context is
untouched (no word written, its valid and hold flags unchanged) and every unwrapped bit is
cleared before the completion is written. On success the completion follows the end of the
install: the target is valid with the new key when software sees it.

The target's attributes are set by the import exactly as a key-load INSTALL sets them;
its SCI, PN and replay attributes are kept, as by an INSTALL. The attributes are not
protected by the wrap (KW and KWP authenticate the key bytes only): whoever may post to a
queue that the KEK's policy allows chooses the usage and policy of the unwrapped key. Use
one KEK per usage and policy where that matters.

CMAC descriptor (ALG 1)
-----------------------

An AES-CMAC job (NIST SP 800-38B) computes the MAC of the message under a CMAC context and
writes it (generate) or checks it against the expected MAC after the message (verify); the
unit: :doc:`units/cmac`. The same 64 bytes as a GCM descriptor, with these fields:

==========  ==========  ==========================================================
Bytes       Field       Meaning
==========  ==========  ==========================================================
0..3        CTRL        DIR 0 generate, 1 verify; IV_INLINE = 0, AAD_SG = 0, SRC_SG
                        as for GCM (the message and, on verify, the expected MAC
                        from the source SG list), DST_SG = 0; IRQ as for every job;
                        DU_SIZE = 0; TAG_LEN the MAC length, 4 .. 16 bytes;
                        IV_LEN = 0; ALG = 1; CTX a CMAC context
4..7        SGCNT       [19:10] source SG entries; [9:0] and [29:20] zero
8..15       COOKIE      returned in the completion record
16..19      AADLEN      zero
20..23      PLDLEN      message length in bytes, 0 .. 2^24 - 1 (0: the empty
                        message of SP 800-38B)
24..39      IV          zero (reserved)
40..47      AADPTR      zero
48..55      SRCPTR      the message (any byte alignment), or its SG list; on verify
                        the expected MAC follows the message directly (the source
                        total is PLDLEN + TAG_LEN)
56..63      DSTPTR      generate: the MAC destination, TAG_LEN bytes at any byte
                        alignment, one contiguous extent; verify: zero
==========  ==========  ==========================================================

MAC placement: generate writes MSB_Tlen(C_n), the first TAG_LEN bytes of the 16-byte CMAC
output, in string order (byte 0 at ``DSTPTR``), as GCM writes its tag; verify compares the
TAG_LEN bytes of the source after the message with it in constant time and writes nothing.
TAG_LEN may be any value from 4 to 16: SP 800-38B allows truncation (section 6.2 and its
appendix A on short MACs), and in-vehicle protocols such as AUTOSAR SecOC truncate to 4 or
more bytes; the choice and its forgery risk are the application's.

CMAC checks at dispatch (``DESC_MALFORMED``, phase ``DISPATCH``, no data access), besides the
ALG checks: IV_INLINE, AAD_SG or DST_SG set; IV_LEN, AADLEN, SGCNT[9:0] or SGCNT[29:20] not
zero; a byte of the IV field (24..39) or AADPTR not zero; DU_SIZE not zero; TAG_LEN outside
4 .. 16; DSTPTR not zero on verify; the GCM rules for SRC_SG with SGCNT[19:10] (count zero
with a non-zero source total), for SRCPTR (in use when the source total is not zero) and
DSTPTR (in use on generate) with bits at or above ``AXI_ADDR_W``. Then ``CTX_INVALID`` as for
every job. After the context read (``POLICY_DENIED``): the context's usage is not CMAC; its
policy lacks ALLOW_LA, the queue's ALLOW_QUEUE bit, or ALLOW_ENC (generate) or ALLOW_DEC
(verify); its key size is not in ``AES_KS_MASK``.

During the job: a read error of the message ends it with ``RD_SLVERR`` or ``RD_DECERR``,
phase ``PLD``; of the source SG list, phase ``SG``; of the expected MAC, phase ``ETAG``; a
source list whose lengths do not add up to PLDLEN (+ TAG_LEN on verify), ``SG_MISMATCH``,
phase ``SG``; a flush of its queue, ``ABORTED`` until its last step has been issued; a
zeroize of its context, ``CTX_INVALID``, phase ``NONE``, until then; a write error of the MAC,
``WR_SLVERR`` or ``WR_DECERR``, phase ``TAG_WR``; a verify mismatch, ``AUTH_FAIL``.

Completion of a CMAC job: COOKIE, STATUS (``OK``, ``AUTH_FAIL``, ``DESC_MALFORMED``,
``CTX_INVALID``, ``POLICY_DENIED``, ``RD_SLVERR``, ``RD_DECERR``, ``WR_SLVERR``,
``WR_DECERR``, ``SG_MISMATCH``, ``ABORTED``), ERR_PHASE (``NONE``, ``SG``, ``PLD``,
``ETAG``, ``TAG_WR``, ``DISPATCH``), QUEUE, CTX, PHASE as for every record, BYTES = the MAC
bytes written with an OKAY response (TAG_LEN on a generate that ends ``OK``, 0 on verify).
Completions are in ring order per queue; a CMAC job does not hold the completions of other
queues (:doc:`units/chain`, "Results of chain jobs").

XTS descriptor (ALG 2)
----------------------

An AES-XTS job (IEEE Std 1619-2018, XTS-AES-128 or XTS-AES-256) encrypts or decrypts a
payload of one or more data units under an XTS context; the unit: :doc:`units/xts`. Built
only with ``XTS_EN`` (zonal-gateway); without it the job ends with ``DESC_MALFORMED``. The
same 64 bytes as a GCM descriptor, with these fields:

==========  ==========  ==========================================================
Bytes       Field       Meaning
==========  ==========  ==========================================================
0..3        CTRL        DIR 0 encrypt, 1 decrypt; IV_INLINE = 1; AAD_SG = 0;
                        SRC_SG, DST_SG as for GCM; IRQ as for every job; DU_SIZE
                        (bits [7:6]) the data-unit size; TAG_LEN = 0; IV_LEN = 16;
                        ALG = 2; CTX an XTS context
4..7        SGCNT       [19:10] source and [29:20] destination SG entries; [9:0]
                        zero
8..15       COOKIE      returned in the completion record
16..19      AADLEN      zero
20..23      PLDLEN      payload length in bytes, at least 16 (rules below)
24..39      TWEAK       the 128-bit tweak value of the first data unit, as the
                        standard's little-endian byte array: byte 24 is its least
                        significant byte and the first byte of the AES input of
                        the tweak encryption
40..47      AADPTR      zero
48..55      SRCPTR      source payload, or its SG list
56..63      DSTPTR      destination payload, or its SG list
==========  ==========  ==========================================================

DU_SIZE (CTRL[7:6], ``du_size_e``): 0 ``DU_WHOLE`` (the payload is one data unit), 1
``DU_512`` (512-byte units), 2 ``DU_4K`` (4,096-byte units), 3 reserved. Data unit *u* (0,
1, ..) covers payload bytes *u* x U .. min((*u* + 1) x U, PLDLEN) - 1 and takes the tweak
value TWEAK + *u* modulo 2^128 (the increment of the little-endian value: a carry out of
byte 24 goes into byte 25, and so on up to byte 39). Every unit has at least 16 bytes; only
the last may be shorter than U or not a multiple of 16, and a last unit that is not a
multiple of 16 bytes uses the standard's ciphertext stealing. The output has the input's
length and goes to the destination in the same byte positions; the source total and the
destination total are both PLDLEN (no tag).

XTS checks at dispatch (``DESC_MALFORMED``, phase ``DISPATCH``), besides the ALG checks:
IV_INLINE clear; AAD_SG set; TAG_LEN, AADLEN, SGCNT[9:0] or AADPTR not zero; IV_LEN not 16;
DU_SIZE 3; PLDLEN below 16; with ``DU_512`` PLDLEN[8:0], with ``DU_4K`` PLDLEN[11:0], in 1 ..
15 (a last unit shorter than 16 bytes); the GCM rules for the SG flags and counts and for
SRCPTR and DSTPTR. Then ``CTX_INVALID``. After the context read (``POLICY_DENIED``): the
context's usage is not XTS; its policy lacks ALLOW_LA, the queue's ALLOW_QUEUE bit, or
ALLOW_ENC (encrypt) or ALLOW_DEC (decrypt); its key size is not in ``AES_KS_MASK``.

During the job: read errors of the source list (phase ``SG``) and the payload (``PLD``),
``SG_MISMATCH``, write errors of the destination (``DATA_WR``) and a flush (``ABORTED``,
until the payload's last item has been taken) as for a GCM job; output already written
stays (``BYTES`` counts it). An XTS job in flight when its context is zeroized runs to its
end with its key (the zeroize waits for it); a job dispatched after the zeroize ends with
``CTX_INVALID``.

Completion of an XTS job: as for a GCM job without a tag: STATUS (``OK`` or an error),
ERR_PHASE, BYTES = the output bytes written with an OKAY response (PLDLEN when ``OK``).

Scatter-gather entry (16 bytes, ``sg_t``)
-----------------------------------------

========  ======  =========================================
Bytes     Field   Meaning
========  ======  =========================================
0..7      ADDR    segment address, any byte alignment
8..11     LEN     segment length in bytes (0 allowed)
12..15    rsvd    zero
========  ======  =========================================

A list is ``n`` consecutive entries at its pointer (16-byte aligned). Segments are taken in
list order.

Completion record (16 bytes, ``cpl_t``)
---------------------------------------

Completions sit in a ring of ``2^CR_SIZE`` entries at ``CR_BASE`` (16-byte aligned).

=========  ============  ===============================================================
Bytes      Field         Meaning
=========  ============  ===============================================================
0..7       COOKIE        the descriptor's cookie
8          STATUS        status code, below
9 [3:0]    ERR_PHASE     phase of the first error, below
9 [7:4]    QUEUE         queue index
10         CTX           context index of the descriptor
11 [6:0]   reserved      zero
11 [7]     PHASE         1 on the first pass through the ring, flips on each wrap; 1 again
                         on the first pass after a write of the ring's base or size
12..15     BYTES         destination bytes written with an OKAY response (payload + tag)
=========  ============  ===============================================================

Software zeroes the ring, then polls the entry at its consumer index until PHASE equals the
expected value (1 on the first lap, 0 on the second, and so on).

Completion of a key import: COOKIE, STATUS (``OK``, ``UNWRAP_FAIL``, ``DESC_MALFORMED``,
``CTX_INVALID``, ``POLICY_DENIED``, ``RD_SLVERR``, ``RD_DECERR``, ``ABORTED``; with the
safety mechanisms, specified and not yet built in RTL, also ``ECC_ERR`` and
``CTX_FAULT``), ERR_PHASE (``NONE``, ``BLOB``, ``DISPATCH``; also ``CTX`` and ``BUF``),
QUEUE, CTX (the KEK context of the descriptor), PHASE as
for every record, BYTES zero (an import writes no destination byte). The target context is
the one of the descriptor; the cookie identifies the import to software.

Status codes (``status_e``)
---------------------------

====  ===============  ==============================================================
Code  Name             Meaning
====  ===============  ==============================================================
0     OK               done; encryption output and tag written, or decryption tag matched
1     AUTH_FAIL        decryption tag mismatch; the plaintext was written: do not use it.
                       CMAC verify: the MAC does not match (nothing written)
2     DESC_MALFORMED   descriptor check failed; nothing read or written
3     CTX_INVALID      context not valid (never installed, or zeroized)
4     POLICY_DENIED    the context's usage policy forbids the direction, path or queue, or
                       the configuration lacks the context's key size, or the job's
                       algorithm does not match the context's usage
5     RD_SLVERR        read SLVERR in ERR_PHASE
6     RD_DECERR        read DECERR in ERR_PHASE
7     WR_SLVERR        write SLVERR in ERR_PHASE (data or tag write)
8     WR_DECERR        write DECERR in ERR_PHASE
9     SG_MISMATCH      SG list lengths do not add up to the field total
10    ABORTED          the queue was flushed while the job was in flight
11    PN_INVALID       inline transmit: PN not above the context's last transmitted PN
12    REPLAY           inline receive: PN outside the replay window
13    UNWRAP_FAIL      key import: the unwrapped blob failed its integrity, length or
                       padding check; the target context is untouched
14    KEY_REFUSED      key import: the unwrap passed but the install refused the key
                       (an XTS key pair with Key1 equal to Key2, as the key-load port's
                       ``BAD_KEY2``); the target context is untouched
15    ECC_ERR          an uncorrectable ECC error in a word the job needed (specified;
                       not yet built in RTL): in a context word (ERR_PHASE ``CTX``)
                       nothing was written and the context is in FAULT; in a data buffer
                       (``BUF``, or the field's phase for the read reorder storage) the
                       bytes written before the error stay, no tag was written
16    CTX_FAULT        the context is in FAULT after an uncorrectable error in one of its
                       words, until its install or zeroize (specified; not yet built in
                       RTL); nothing read or written
====  ===============  ==============================================================

Codes 15 and 16 belong to the safety mechanisms (:doc:`units/safety`, "Error handling:
context words", "Error handling: data buffers", "FAULT state"). ``ECC_ERR`` and
``CTX_FAULT`` are also inline egress statuses and key import completion statuses.

Error phases (``phase_e``)
--------------------------

====  ==========  ================================================
Code  Name        Where
====  ==========  ================================================
0     NONE        no error
1     SG          reading an SG list
2     IV          reading the IV
3     AAD         reading the AAD
4     PLD         reading the payload
5     ETAG        reading the expected tag
6     DATA_WR     writing output data
7     TAG_WR      writing the tag
8     DESC        reading a descriptor (the queue halts; no completion)
9     CPL_WR      writing a completion (the queue halts)
10    DISPATCH    checks at dispatch: descriptor, context, policy
11    BLOB        reading the wrapped blob of a key import
12    CTX         the job's context words (status ``ECC_ERR``; specified; not yet
                  built in RTL)
13    BUF         an engine buffer after the read DMA: descriptor
                  prefetch, job record, AES companion FIFO, output
                  buffer, job-slot H powers, CMAC message buffer,
                  tag result (status ``ECC_ERR``; specified; not yet
                  built in RTL)
====  ==========  ================================================

An uncorrectable error in the read reorder storage is reported with the phase of the field
it was read for (``SG``, ``IV``, ``AAD``, ``PLD``, ``ETAG``, ``BLOB``), as a read error of
that beat would be; in a descriptor beat it halts the queue with halt phase ``DESC``.
``CTX_FAULT`` is found at dispatch (``DISPATCH``).

A job reports its first error. A read error ends the job at once (the formatter's NULL token);
data already written stays. A write error is recorded and the job runs to its end.

Usage policy (16 bits, ``policy_t``)
------------------------------------

Set only by a key install.

=======  ============  ===========================================
Bits     Field         Meaning
=======  ============  ===========================================
0        ALLOW_ENC     encryption jobs and transmit frames allowed
1        ALLOW_DEC     decryption jobs and receive frames allowed
2        ALLOW_LA      look-aside jobs allowed
3        ALLOW_IL      inline frames allowed
7:4      reserved      zero
15:8     ALLOW_QUEUE   bit 8+q: look-aside queue q allowed
=======  ============  ===========================================

Context usage (2 bits, ``usage_e``)
-----------------------------------

Set only by an install (key-load INSTALL or key import), stored in the state word bits
[311:310] (``ctx_state_t.usage``; the bits above RX_EXH at 309), read in CTX_STATUS[9:8]
(:doc:`registers`), zero after a zeroize.

=====  ============  ====================================================================
Code   Name          The context serves
=====  ============  ====================================================================
0      ``USE_GCM``   GCM and GMAC jobs (ALG 0) and inline MACsec frames; the only usage
                     with extended packet numbers; the usage of every first-release
                     install
1      ``USE_CMAC``  AES-CMAC jobs (ALG 1)
2      ``USE_XTS``   AES-XTS jobs (ALG 2); the install carries Key1 (key) and Key2
3      ``USE_KEK``   key import jobs (ALG 3, 4) as the key-encryption key
=====  ============  ====================================================================

An inline frame on a context whose usage is not GCM fails its policy check
(``POLICY_DENIED`` on the last egress beat, payload zeroed, like every check made before
encryption; :doc:`units/stream`, "Check stage and frame table"). CTX_STATUS[9:8] reads the
usage (:doc:`registers`).

Key-load port
-------------

A valid/ready request (``kreq_t``) and a valid/ready response (``krsp_t``); one response per
request, in order; ``kreq_ready_o`` is low while a command is in progress.

==============  =====================================================================
Request field   Meaning
==============  =====================================================================
cmd             0 INSTALL, 1 ZEROIZE (one context), 2 ZEROIZE_ALL, 3 reserved
ctx             context index (INSTALL, ZEROIZE)
key_size        0 AES-128, 1 AES-192, 2 AES-256
key             key bytes from bit 255 down: AES-128 in [255:128], AES-192 in [255:64],
                unused bits ignored
policy          usage policy (INSTALL)
usage           INSTALL: context usage (``usage_e``, 2 bits): 0 GCM, 1 CMAC, 2 XTS,
                3 KEK
key2            INSTALL with usage XTS: Key2, bytes from bit 255 down, the size of
                the key (Key1); ignored otherwise
xpn             INSTALL: 1 for a context with extended packet numbers (the GCM-AES-XPN
                cipher suites of IEEE Std 802.1AE-2018, clause 14), whose SSCI and salt
                come with the key; 0 for a context with 32-bit packet numbers
ssci            INSTALL with xpn: short secure channel identifier, 32 bits, its first
                (most significant) byte in [31:24]
salt            INSTALL with xpn: salt, 96 bits, bytes from bit 95 down (the salt's
                first byte in [95:88])
==============  =====================================================================

The HSM hands over the SAK, the salt and the SSCI together, so they travel in one INSTALL
request. An install with ``xpn`` = 0 stores SSCI and salt as zero, whatever the request
carries. SSCI and salt are key material: they are stored in the context salt array beside
the key, written only by an install and cleared by every zeroize, and no register read
returns them (the XPN flag itself is readable, CTX_STATUS in :doc:`registers`).

==============  =====================================================================
Response code   Meaning
==============  =====================================================================
0 DONE          command carried out: the context is valid with the new key (INSTALL),
                or zeroed and invalid (ZEROIZE, ZEROIZE_ALL)
1 BAD_INDEX     ctx at or above the number of contexts; nothing changed
2 BAD_KEY_SIZE  key size not supported by the configuration; nothing changed
3 BAD_CMD       reserved command; nothing changed
4 BAD_USAGE     INSTALL with a usage the configuration leaves out (CMAC without
                CMAC_EN, XTS without XTS_EN, KEK without KWRAP_EN), XTS with an AES-192
                key, or xpn with a usage other than GCM; nothing changed. Without
                XTS_EN (body-controller) every INSTALL with usage XTS is refused with BAD_USAGE
5 BAD_KEY2      INSTALL with usage XTS whose Key2 equals its key (Key1), compared over
                the key size: IEEE Std 1619-2018 requires the two XTS keys to differ;
                nothing changed (checked after ``BAD_USAGE``); given only with
                ``XTS_EN``
==============  =====================================================================

The response code (``krsp_e``) is 3 bits wide with ``BAD_USAGE`` and ``BAD_KEY2``. The
safety mechanisms (:doc:`units/safety`; specified; not yet built in RTL) take the two
remaining codes:

==============  =====================================================================
Response code   Meaning
==============  =====================================================================
6 BAD_PARITY    INSTALL with a key-load port parity error (``KEY_PARITY`` = 1): a
                byte the command stores (key, Key2, SSCI or salt) with even parity
                and its parity bit; nothing changed (checked after ``BAD_USAGE``,
                before ``BAD_KEY2``)
7 ECC_ERR       INSTALL ended by an uncorrectable ECC error: in the context's state
                word read for the merge (nothing written), or in the companion word
                of its HKEY token (key, state and salt written, H powers not; the
                context is in FAULT until an install or zeroize of it succeeds)
==============  =====================================================================

Parity (with ``KEY_PARITY`` = 1, both shipped configurations): one odd-parity bit per byte
of each key word, ``key_par`` (32 bits, bit *i* for key bits ``[8i+7:8i]``), ``key2_par``
(32), ``ssci_par`` (4) and ``salt_par`` (12), on the pins of :doc:`interfaces`, "Next
release: safety mechanisms"; a byte with its parity bit has an odd number of ones. Only
the bytes the command stores are checked.

Install of context *c*: new jobs of *c* are held from acceptance; jobs of *c* already
dispatched finish with the old key; then the key, size, policy, XPN flag, SSCI and salt are
written, H =
E(K, 0^128) is computed by an HKEY token through the AES and H^2..H^q by the GHASH multiplier
side port and written; then *c* is valid and held jobs proceed. Zeroize of *c* marks it invalid
at once (new jobs end with CTX_INVALID), waits for its in-flight jobs, then writes zeros over
key, H powers and state. Zeroize-all does every context, then pushes zero-key flush tokens
through the AES so that no key bit stays in a pipeline register.

Inline stream sideband (``il_sideband_t``, ingress tuser of the first beat)
---------------------------------------------------------------------------

``tuser`` is 96 bits wide (``TUSER_W``) on the ingress and the egress.

=========  ==========  ====================================================================
Bits       Field       Meaning
=========  ==========  ====================================================================
7:0        CTX         context index
71:8       PN          packet number of the frame, 64 bits. Transmit: the frame's PN (32-bit
                       context: bits [71:40] zero; XPN context: the full 64-bit PN, of which
                       the SecTAG carries [39:8]). Receive: the SecTAG's 32-bit PN in
                       [39:8], bits [71:40] zero (an XPN context recovers PN[63:32] itself)
79:72      AAD_LEN     header bytes protected as AAD: DA, SA and SecTAG (and SCI if present)
87:80      CONF_OFS    confidentiality offset in bytes (mode 3)
89:88      MODE        0 bypass, 1 integrity only, 2 confidentiality, 3 confidentiality with
                       offset
90         DIR         0 transmit (encrypt, append ICV), 1 receive (decrypt, strip and check
                       the ICV)
95:91      reserved    zero (ignored)
=========  ==========  ====================================================================

IV of a 32-bit PN context = SCI (64 bits, from the context) || PN (its low 32 bits). IV of an
XPN context = (SSCI || PN[63:0]) XOR salt, 96 bits, SSCI in the IV's first four bytes and the
salt's first byte XORed into the IV's first byte (IEEE Std 802.1AE-2018, clause 14, the
GCM-AES-XPN cipher suites); the SCI is not part of it. J0 = IV || 0^31 || 1 in both cases
(NIST SP 800-38D, 96-bit IV). Integrity only: A = the whole frame
(transmit) or the whole frame less the ICV (receive), no encryption. Confidentiality: A = the
AAD_LEN header bytes; with offset, A also covers the CONF_OFS bytes after the header; P = the
rest. Transmit appends the 16-byte ICV; receive strips the last 16 bytes as the ICV.

Egress status (``il_egress_t``, egress tuser of the last beat): [7:0] status code (OK,
AUTH_FAIL, CTX_INVALID, POLICY_DENIED, PN_INVALID, REPLAY; with the safety mechanisms,
specified and not yet built in RTL, also ECC_ERR and CTX_FAULT), [15:8] context index, [95:16]
zero; ``tuser`` is zero on every other beat. A frame that fails a check made before
encryption leaves with every byte after the AAD_LEN header zeroed and, on transmit, a zero
ICV.

Packet-number rules (IEEE Std 802.1AE-2018, clauses 10.5 and 10.6). A context with 32-bit
packet numbers (``xpn`` clear):

* A frame that is not bypassed and whose PN is 0 or above 2^32-1 fails the check made before
  the crypto with PN_INVALID (after CTX_INVALID and POLICY_DENIED in the check order): header
  kept, rest zeroed, zero ICV on transmit, IL_DROP counted, no state change.
* Transmit: the PN must be above the context's last transmitted PN (a 64-bit compare), else
  PN_INVALID. A frame that passes stores its PN as the last transmitted PN. A PN at or above
  the threshold counts in IL_PN_EXHAUST; when the last transmitted PN before it was below
  the threshold, the frame also pushes the context index into the PN event FIFO (PN_EVT,
  interrupt cause IRQ_STATUS[16]).
* Receive, replay protection on: the frame fails with REPLAY when PN + window < next PN
  (a 65-bit sum, no subtraction); REPLAY ranks above AUTH_FAIL. A frame with a good ICV and
  PN >= next PN sets next PN = PN + 1 on 64 bits, without a modulo: after PN 2^32-1 the next
  PN is 2^32, so the SA is exhausted and every later 32-bit PN is a replay while replay
  protection is on (RX_EXH, below, is never set on such a context).

A context with extended packet numbers (``xpn`` set; the same checks in the same order, with
these differences):

* Transmit: any PN from 1 to 2^64-1 is valid; PN 0 fails with PN_INVALID, as does a PN not
  above the last transmitted PN (64-bit compare). After PN 2^64-1 the SA is exhausted: no
  later PN is above it, so every later frame fails with PN_INVALID. The threshold count and
  the PN event are as above, on 64 bits.
* Receive: bits [63:32] of the sideband PN must be zero (else PN_INVALID before the crypto);
  the SecTAG PN is *x* = PN[31:0]. The engine recovers PN[63:32] from the lowest acceptable
  PN, *LPN* = next PN - window, or 0 when the window is at or above next PN (IEEE Std
  802.1AE-2018, clause 10.6.2, "XPN recovery"): PN[63:32] = *LPN*[63:32] + 1 when *LPN*
  bit 31 is set and *x* bit 31 is clear, else *LPN*[63:32], modulo 2^32 (with *LPN*[63:32]
  = 2^32-1 the sum wraps to 0: the recovered PN is then below *LPN*, a replay while replay
  protection is on); PN[31:0] = *x*. The IV is built
  from the recovered 64-bit PN. The *LPN* used is that of the context when the frame is
  checked in frame order: with the next-PN updates of every earlier frame of the context
  applied, also of the earlier frames still in flight when the frame's context is read.
  The engine recovers PN[63:32] from the next PN it has at the frame's check; when an
  earlier frame of the context still waiting for its verdict could, by passing, move *LPN*
  far enough to change the recovered PN, the frame waits for those verdicts and recovers
  again (:doc:`units/stream`, "Check stage and frame table"). The result is the same as if
  the frames were processed one at a time. A recovered PN of 0 is not rejected by itself:
  the ICV decides (no transmitter of this engine uses PN 0).
* Receive verdict, in frame order: the replay check (replay protection on) compares the
  recovered PN with the next PN and window at the verdict, as above, on 64 bits.
* A good frame with PN >= next PN sets next PN = PN + 1 on 64 bits. A good frame with PN
  2^64-1 exhausts the receive PN space: next PN stays 2^64-1 and the context's RX_EXH bit
  (state word bit 309, CTX_STATUS[7] in :doc:`registers`) is set. With RX_EXH set and
  replay protection on, every later receive frame of the context fails with REPLAY
  (counted in IL_REPLAY), whatever its PN and window; with replay protection off the replay
  check is not applied, as for a 32-bit PN context past 2^32-1: frames are verified by
  their ICV and next PN no longer changes. RX_EXH is set only by the inline unit's RX PN
  update of such a frame, cleared by every install and by zeroize, and not writable over
  APB: an attribute write of RX_PN changes next PN and leaves RX_EXH as it is. The SA must
  be replaced (a new install) before further frames can pass the replay check.

Context state word (``ctx_state_t``)
------------------------------------

The non-key state of a context, 320 bits, read with the key and H powers by every context
read and changed by install, zeroize, the attribute window (:doc:`registers`) and the inline
unit's PN updates. The reserved bits are not stored (the state array is 312 bits wide) and
read as zero.

Context salt word (``ctx_salt_t``): [95:0] salt, [127:96] SSCI, one 128-bit word per context
in its own array (the context salt array) beside the key, read with the other four words by
every context read and written only by install (zero for a 32-bit PN context) and zeroize.

===========  ============  ==================================================================
Bits         Field         Meaning
===========  ============  ==================================================================
63:0         SCI           secure channel identifier; IV bits [95:32] of inline frames
127:64       TX_PN         last transmitted PN (64 bits; a 32-bit PN context uses [95:64])
191:128      PN_THRESH     PN threshold of the exhaustion event
255:192      RX_NEXT_PN    receive next PN: one above the highest PN received good
287:256      REPLAY_WIN    replay window
303:288      POLICY        usage policy (``policy_t``), set by install
305:304      KEY_SIZE      key size, set by install
306          HAS_KEY       a key has been installed since the last zeroize
307          REPLAY_EN     replay check enable
308          XPN           extended packet numbers, set by install
309          RX_EXH        receive PN exhausted: set by the inline unit's RX PN update of a
                           good frame with PN 2^64-1 on an XPN context; cleared by install
                           and zeroize; not writable over APB
311:310      USAGE         context usage (``usage_e``, "Context usage"), set by install,
                           zero after a zeroize; not writable over APB
319:312      reserved      zero, not stored
===========  ============  ==================================================================
