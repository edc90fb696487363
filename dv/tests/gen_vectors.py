#!/usr/bin/env python3
"""Generates dv/tests/cases/gcm_vectors.txt, the independent AES-GCM vectors of Jerez-ICE.

Each vector is computed by an implementation other than the project's: the Python
cryptography package's AESGCM for IVs of 8 bytes or more, and OpenSSL's libcrypto through
ctypes (EVP_aes_*_gcm with EVP_CTRL_GCM_SET_IVLEN) for IVs under 8 bytes, which AESGCM
refuses. Where both accept the IV, both compute the vector and must agree; every vector is
also decrypted by OpenSSL with its tag. The job set is fixed by a seed, so a rerun writes the
same file.

Rerun from the repository root:
    python3 -m venv build/venv
    build/venv/bin/pip install cryptography
    build/venv/bin/python dv/tests/gen_vectors.py            # writes the file
    build/venv/bin/python dv/tests/gen_vectors.py --check    # compares with the file
"""

import ctypes
import ctypes.util
import random
import sys

import gen_common
from gen_common import hexs

from cryptography.hazmat.primitives.ciphers.aead import AESGCM

SEED = 0x4A494345  # "JICE"
TAG_LENS = (4, 8, 12, 13, 14, 15, 16)  # NIST SP 800-38D, section 5.2.1.2, in bytes
KEY_BITS = (128, 192, 256)
MAX_IV = 64
SMALL_MAX = 600
LARGE_MAX = 9 * 1024

EVP_CTRL_GCM_SET_IVLEN = 0x9
EVP_CTRL_GCM_GET_TAG = 0x10
EVP_CTRL_GCM_SET_TAG = 0x11

HEADER = """\
# Independent AES-GCM vectors of Jerez-ICE. Generated file: do not edit.
# Generator: dv/tests/gen_vectors.py (seed 0x{seed:08x}); rerun from the repository root:
#   python3 -m venv build/venv && build/venv/bin/pip install cryptography
#   build/venv/bin/python dv/tests/gen_vectors.py [--check]
# Computed with the Python cryptography package's AESGCM (IVs of 8 bytes or more, checked
# against OpenSSL libcrypto) and OpenSSL libcrypto EVP_aes_*_gcm with
# EVP_CTRL_GCM_SET_IVLEN (IVs under 8 bytes). Every vector is decrypted by OpenSSL.
# One vector a line, fields separated by one blank:
#   key_size key iv aad pt ct tag
# key_size: 128, 192 or 256 (key bits); key, iv, aad, pt, ct, tag: hexadecimal byte strings,
# byte 0 first, two lower-case digits a byte; "-" is the empty string. The tag is the first
# tag-length bytes of the 16-byte GCM tag (NIST SP 800-38D, section 7.1, step 6); its
# length, 4, 8 or 12..16 bytes, is the tag length of the job.
# Vectors: {count}
"""


class OpenSslGcm:
    """AES-GCM through OpenSSL's libcrypto EVP interface."""

    def __init__(self):
        name = ctypes.util.find_library("crypto")
        if name is None:
            raise RuntimeError("OpenSSL libcrypto not found")
        lib = ctypes.CDLL(name)
        vp = ctypes.c_void_p
        ip = ctypes.POINTER(ctypes.c_int)
        cp = ctypes.c_char_p
        lib.EVP_CIPHER_CTX_new.restype = vp
        lib.EVP_CIPHER_CTX_free.argtypes = [vp]
        for bits in KEY_BITS:
            getattr(lib, f"EVP_aes_{bits}_gcm").restype = vp
        lib.EVP_EncryptInit_ex.argtypes = [vp, vp, vp, cp, cp]
        lib.EVP_DecryptInit_ex.argtypes = [vp, vp, vp, cp, cp]
        # Output buffers are passed as addresses (c_void_p), inputs as bytes.
        lib.EVP_EncryptUpdate.argtypes = [vp, vp, ip, cp, ctypes.c_int]
        lib.EVP_DecryptUpdate.argtypes = [vp, vp, ip, cp, ctypes.c_int]
        lib.EVP_EncryptFinal_ex.argtypes = [vp, vp, ip]
        lib.EVP_DecryptFinal_ex.argtypes = [vp, vp, ip]
        lib.EVP_CIPHER_CTX_ctrl.argtypes = [vp, ctypes.c_int, ctypes.c_int, vp]
        self.lib = lib

    def _ctx(self, key, iv, enc):
        lib = self.lib
        ctx = lib.EVP_CIPHER_CTX_new()
        if not ctx:
            raise RuntimeError("EVP_CIPHER_CTX_new failed")
        cipher = getattr(lib, f"EVP_aes_{len(key) * 8}_gcm")()
        init = lib.EVP_EncryptInit_ex if enc else lib.EVP_DecryptInit_ex
        ok = init(ctx, cipher, None, None, None) == 1
        ok = ok and lib.EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, len(iv), None) == 1
        ok = ok and init(ctx, None, None, key, iv) == 1
        if not ok:
            lib.EVP_CIPHER_CTX_free(ctx)
            raise RuntimeError(f"EVP init failed (IV length {len(iv)})")
        return ctx

    def _update(self, fn, ctx, data, out):
        outl = ctypes.c_int(0)
        addr = None if out is None else ctypes.addressof(out)
        if data and fn(ctx, addr, ctypes.byref(outl), data, len(data)) != 1:
            raise RuntimeError("EVP update failed")
        return outl.value

    def encrypt(self, key, iv, aad, pt):
        """Returns ciphertext and the 16-byte tag."""
        lib = self.lib
        ctx = self._ctx(key, iv, True)
        try:
            self._update(lib.EVP_EncryptUpdate, ctx, aad, None)
            out = ctypes.create_string_buffer(len(pt) + 16)
            n = self._update(lib.EVP_EncryptUpdate, ctx, pt, out)
            fin = ctypes.c_int(0)
            if lib.EVP_EncryptFinal_ex(ctx, ctypes.addressof(out) + n, ctypes.byref(fin)) != 1:
                raise RuntimeError("EVP_EncryptFinal_ex failed")
            tag = ctypes.create_string_buffer(16)
            if lib.EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_GET_TAG, 16, tag) != 1:
                raise RuntimeError("EVP_CTRL_GCM_GET_TAG failed")
            return out.raw[: n + fin.value], tag.raw
        finally:
            lib.EVP_CIPHER_CTX_free(ctx)

    def decrypt(self, key, iv, aad, ct, tag):
        """Returns the plaintext, or None when the (possibly truncated) tag fails."""
        lib = self.lib
        ctx = self._ctx(key, iv, False)
        try:
            self._update(lib.EVP_DecryptUpdate, ctx, aad, None)
            out = ctypes.create_string_buffer(len(ct) + 16)
            n = self._update(lib.EVP_DecryptUpdate, ctx, ct, out)
            tbuf = ctypes.create_string_buffer(tag, len(tag))
            if lib.EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_TAG, len(tag), tbuf) != 1:
                raise RuntimeError("EVP_CTRL_GCM_SET_TAG failed")
            fin = ctypes.c_int(0)
            if lib.EVP_DecryptFinal_ex(ctx, ctypes.addressof(out) + n, ctypes.byref(fin)) != 1:
                return None
            return out.raw[: n + fin.value]
        finally:
            lib.EVP_CIPHER_CTX_free(ctx)


def job_set(rng):
    """The fixed job list: (key_bits, iv_len, aad_len, pt_len, tag_len)."""
    jobs = []
    # Empty jobs and GMAC-only jobs, every key size, 96-bit and other IVs.
    for i, bits in enumerate(KEY_BITS):
        jobs.append((bits, 12, 0, 0, 16))
        jobs.append((bits, 1 + i, 0, 0, TAG_LENS[i]))
        jobs.append((bits, 12, 20 + i, 0, 16))
        jobs.append((bits, 64, 600, 0, 12))
        jobs.append((bits, 12, 0, 16, 16))
    # Block boundaries of AAD and payload: lengths around 16, 32, 48, 64 bytes, covering every
    # residue of the block count modulo 2 and 4 with both fields ending in partial blocks.
    edge = (1, 15, 16, 17, 31, 32, 33, 47, 48, 49, 63, 64, 65, 79, 80)
    for i, n in enumerate(edge):
        bits = KEY_BITS[i % 3]
        jobs.append((bits, 12, n, edge[(i + 5) % len(edge)], TAG_LENS[i % len(TAG_LENS)]))
    # Every IV length 1..64 with every key size in turn.
    for iv_len in range(1, MAX_IV + 1):
        bits = KEY_BITS[iv_len % 3]
        jobs.append((bits, iv_len, rng.randint(0, SMALL_MAX), rng.randint(0, SMALL_MAX),
                     TAG_LENS[iv_len % len(TAG_LENS)]))
    # Every tag length with every key size.
    for bits in KEY_BITS:
        for tl in TAG_LENS:
            jobs.append((bits, 12, rng.randint(0, 64), rng.randint(1, 200), tl))
    # Long jobs up to 9 KiB.
    large = ((0, LARGE_MAX), (LARGE_MAX, 0), (32, 4096), (LARGE_MAX - 1, LARGE_MAX - 3),
             (600, 8191), (17, 5000), (4097, 4095), (1, LARGE_MAX), (LARGE_MAX, 1))
    for i, (a, p) in enumerate(large):
        jobs.append((KEY_BITS[i % 3], (12, 1, 64, 7, 16, 12, 60, 8, 13)[i], a, p,
                     TAG_LENS[(i + 2) % len(TAG_LENS)]))
    # Random jobs up to about 200 in all.
    while len(jobs) < 200:
        iv_len = 12 if rng.random() < 0.4 else rng.randint(1, MAX_IV)
        jobs.append((rng.choice(KEY_BITS), iv_len, rng.randint(0, SMALL_MAX),
                     rng.randint(0, SMALL_MAX), rng.choice(TAG_LENS)))
    return jobs


def compute(ossl, rng, job):
    bits, iv_len, aad_len, pt_len, tag_len = job
    key = rng.randbytes(bits // 8)
    iv = rng.randbytes(iv_len)
    aad = rng.randbytes(aad_len)
    pt = rng.randbytes(pt_len)
    ct_o, tag_o = ossl.encrypt(key, iv, aad, pt)
    if iv_len >= 8:
        out = AESGCM(key).encrypt(iv, pt, aad)
        ct, tag = out[:-16], out[-16:]
        if (ct, tag) != (ct_o, tag_o):
            raise RuntimeError(f"AESGCM and OpenSSL disagree on job {job}")
    else:
        ct, tag = ct_o, tag_o
    tag = tag[:tag_len]
    if ossl.decrypt(key, iv, aad, ct, tag) != pt:
        raise RuntimeError(f"OpenSSL decryption fails on job {job}")
    return bits, key, iv, aad, pt, ct, tag



def render():
    rng = random.Random(SEED)
    ossl = OpenSslGcm()
    lines = []
    for job in job_set(rng):
        bits, key, iv, aad, pt, ct, tag = compute(ossl, rng, job)
        lines.append(" ".join([str(bits), hexs(key), hexs(iv), hexs(aad), hexs(pt), hexs(ct),
                               hexs(tag)]))
    return HEADER.format(seed=SEED, count=len(lines)) + "\n".join(lines) + "\n"


def main():
    return gen_common.main("gen_vectors", __doc__, "gcm_vectors.txt", "vectors", HEADER, render)


if __name__ == "__main__":
    sys.exit(main())
