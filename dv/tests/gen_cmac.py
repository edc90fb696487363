#!/usr/bin/env python3
"""Generates dv/tests/cases/cmac_vectors.txt, the independent AES-CMAC vectors.

The MACs are those of NIST SP 800-38B, "Recommendation for Block Cipher Modes of Operation:
The CMAC Mode for Authentication" (section 6.2), computed by the Python cryptography
package's cmac.CMAC with algorithms.AES, each checked again by CMAC.verify on the full
16-byte MAC. A line's MAC is the first TAG_LEN bytes of the 16-byte MAC (the truncation
MSB_Tlen of section 6.2), TAG_LEN from 4 to 16, every value in turn. The cases:

* every residue of the message length modulo 16 under every key size (AES-128, -192,
  -256), with zero to four whole blocks before the last one, so the last block is complete
  (K1) or partial (K2) on every key size;
* the empty message under every key size and several MAC lengths;
* random lengths of 1 to 600 bytes under random key sizes;
* long messages up to 9 KiB (9,216 bytes): 1,023, 2,049, 4,095, 4,096, 4,097, 8,191, 9,215
  and 9,216 bytes;
* verify fail cases: a pass case's MAC with one bit flipped (the generator checks that the
  flipped MAC differs from the true one), and a pass case's MAC under a message with one
  bit flipped (checked against the package's MAC of that message).

Fixed by a seed, so a rerun writes the same file.

Rerun from the repository root:
    python3 -m venv build/venv
    build/venv/bin/pip install cryptography
    build/venv/bin/python dv/tests/gen_cmac.py            # writes the file
    build/venv/bin/python dv/tests/gen_cmac.py --check    # compares with the file
"""

import random
import sys

import gen_common
from gen_common import hexs

from cryptography.hazmat.primitives import cmac
from cryptography.hazmat.primitives.ciphers import algorithms

SEED = 0x434D4143  # "CMAC"
KEY_BITS = (128, 192, 256)
LONG_LENS = (1023, 2049, 4095, 4096, 4097, 8191, 9215, 9216)
RANDOM_CASES = 48
FAIL_EVERY = 3  # one verify fail case (of each kind) per this many pass cases

HEADER = """\
# Independent AES-CMAC vectors of Jerez-ICE. Generated file: do not edit.
# Generator: dv/tests/gen_cmac.py (seed 0x{seed:08x}); rerun from the repository root:
#   python3 -m venv build/venv && build/venv/bin/pip install cryptography
#   build/venv/bin/python dv/tests/gen_cmac.py [--check]
# NIST SP 800-38B, MAC generation (section 6.2) and verification (section 6.3): every pass
# line's MAC is the first TAG_LEN bytes of the 16-byte MAC that the Python cryptography
# package's cmac.CMAC (algorithms.AES) computes for the key and the message, checked by
# CMAC.verify; every fail line is a MAC that verification of that message must refuse (a
# pass line's MAC with one bit flipped, or a pass line's MAC with one bit of its message
# flipped). One case a line, fields separated by one blank:
#   name key_bits key msg mac result
# key_bits: 128, 192 or 256; key, msg, mac: hexadecimal byte strings, byte 0 first, two
# lower-case digits a byte, "-" for the empty string; mac: 4 to 16 bytes (TAG_LEN); result:
# pass or fail. name says what the case is.
# Cases: {count}
"""


def full_mac(key, msg):
    """The 16-byte CMAC of msg under key, checked by the package's verify."""
    c = cmac.CMAC(algorithms.AES(key))
    c.update(msg)
    t = c.finalize()
    v = cmac.CMAC(algorithms.AES(key))
    v.update(msg)
    v.verify(t)
    if len(t) != 16:
        raise RuntimeError("CMAC output is not 16 bytes")
    return t


def flip(b, rng):
    """b with one random bit flipped."""
    b = bytearray(b)
    k = rng.randrange(len(b))
    b[k] ^= 1 << rng.randrange(8)
    return bytes(b)


class Cases:
    """The lines of the file, with the TAG_LEN cycle and the fail cases."""

    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.tag_len = 4
        self.n_pass = 0

    def next_tag_len(self):
        t = self.tag_len
        self.tag_len = 4 if t == 16 else t + 1
        return t

    def add(self, name, key, msg, tag_len=None):
        if tag_len is None:
            tag_len = self.next_tag_len()
        mac = full_mac(key, msg)[:tag_len]
        bits = 8 * len(key)
        self.lines.append(f"{name} {bits} {hexs(key)} {hexs(msg)} {hexs(mac)} pass")
        self.n_pass += 1
        if self.n_pass % FAIL_EVERY == 0:
            bad = flip(mac, self.rng)
            if bad == mac:
                raise RuntimeError("flipped MAC equals the MAC")
            self.lines.append(f"{name}-macbit {bits} {hexs(key)} {hexs(msg)} {hexs(bad)} fail")
        if self.n_pass % FAIL_EVERY == 1 and msg:
            bad_msg = flip(msg, self.rng)
            if full_mac(key, bad_msg)[:tag_len] == mac:
                raise RuntimeError("a flipped message bit leaves the truncated MAC")
            self.lines.append(
                f"{name}-msgbit {bits} {hexs(key)} {hexs(bad_msg)} {hexs(mac)} fail")


def render():
    rng = random.Random(SEED)
    cases = Cases(rng)
    # Every residue modulo 16 under every key size; 0 to 4 whole blocks before the last.
    for bits in KEY_BITS:
        for r in range(16):
            n = 16 * rng.randrange(5) + r
            if n == 0:
                n = 16 * (1 + rng.randrange(4))
            cases.add(f"res{r:02d}-k{bits}-n{n}", rng.randbytes(bits // 8), rng.randbytes(n))
    # The empty message under every key size, several MAC lengths.
    for bits in KEY_BITS:
        for tl in (4, 8, 16):
            cases.add(f"empty-k{bits}-t{tl}", rng.randbytes(bits // 8), b"", tl)
    # Random lengths.
    for k in range(RANDOM_CASES):
        bits = rng.choice(KEY_BITS)
        n = rng.randrange(1, 601)
        cases.add(f"rand{k:02d}-k{bits}-n{n}", rng.randbytes(bits // 8), rng.randbytes(n))
    # Long messages.
    for k, n in enumerate(LONG_LENS):
        bits = KEY_BITS[k % len(KEY_BITS)]
        cases.add(f"long-k{bits}-n{n}", rng.randbytes(bits // 8), rng.randbytes(n))
    return HEADER.format(seed=SEED, count=len(cases.lines)) + "\n".join(cases.lines) + "\n"


def main():
    return gen_common.main("gen_cmac", __doc__, "cmac_vectors.txt", "cases", HEADER, render)


if __name__ == "__main__":
    sys.exit(main())
