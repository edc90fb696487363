#!/usr/bin/env python3
"""Generates dv/tests/cases/macsec_vectors.txt, the independent MACsec vectors of Jerez-ICE.

Every protected frame is built and protected by scapy's MACsec layer (scapy.contrib.macsec,
MACsecSA.encap and MACsecSA.encrypt, which use the Python cryptography package's AES-GCM),
and every genuine frame is verified and decrypted back by MACsecSA.decrypt, which must give
the unprotected frame again. The frame set is fixed by a seed, so a rerun writes the same
file. Frames cover integrity only, confidentiality with offsets 0, 30 and 50, transmit and
receive, AES-128, AES-192 and AES-256 keys, SecTAGs with and without an SCI, and secure data
from 2 bytes (the EtherType alone) to 1502 bytes (EtherType and a 1500-byte payload). IEEE
Std 802.1AE defines GCM-AES-128 and GCM-AES-256 only; the AES-192 frames use the same
framing (scapy and cryptography accept a 24-byte key) and check the engine's third key size.
Secure data shorter than the confidentiality offset is protected as integrity only (scapy's
encrypt and the specification agree); scapy's decrypt cannot take such a frame (it splits
the ICV into the AAD), so those frames are verified with cryptography's GCM directly.

Forged frames (one byte flipped in the header, the secure data or the ICV) must fail the
ICV check: scapy's decrypt raises InvalidTag on them. Their expected egress is the header
and the unauthenticated decryption of the secure data (the engine's egress before it knows
the verdict), taken from cryptography's GCM decryptor before its tag check. Replay verdicts
and the receive next PN follow the replay rule of IEEE Std 802.1AE (clause 10.6, secure frame
verification: a PN below next PN minus the replay window fails when replay protection is on;
a valid frame with a PN at or above next PN sets next PN to PN + 1), which scapy does not
implement; the PN_INVALID, PN threshold and zeroed-egress lines follow the engine's
specification (inline stream sideband, inline MACsec): a 32-bit PN is 1 .. 2^32 - 1, the
receive next PN becomes PN + 1 without modulo (no receive frame here has PN 2^32 - 1, so every
next PN fits the 8-digit column), and a transmit PN must be above the last transmitted PN.

Rerun from the repository root:
    python3 -m venv build/venv
    build/venv/bin/pip install scapy cryptography
    build/venv/bin/python dv/tests/gen_macsec.py            # writes the file
    build/venv/bin/python dv/tests/gen_macsec.py --check    # compares with the file
"""

import logging
import random
import sys

import gen_common
from gen_common import hexs

logging.getLogger("scapy").setLevel(logging.ERROR)

# pylint: disable=wrong-import-position
from cryptography.exceptions import InvalidTag
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from scapy.compat import raw
from scapy.contrib.macsec import MACsecSA
from scapy.layers.l2 import Ether
from scapy.packet import Raw

SEED = 0x4D414353  # "MACS"
ICV_BYTES = 16
KEY_BITS = (128, 192, 256)
# Mode name, sideband MODE code, confidentiality offset (bytes of the secure data in clear).
MODES = (
    ("integrity", 1, 0),
    ("conf", 2, 0),
    ("conf_ofs", 3, 0),
    ("conf_ofs", 3, 30),
    ("conf_ofs", 3, 50),
)
# Payload lengths after the inner EtherType: 0 (minimum), 46 (the Ethernet minimum frame of
# 60 bytes without FCS), block and offset boundaries, up to 1500 (Ethernet maximum).
FIXED_LENS = (0, 46, 1500)
EDGE_LENS = (1, 13, 14, 15, 16, 17, 27, 28, 29, 31, 32, 33, 47, 48, 49, 63, 64, 65, 255, 256)
INNER_TYPES = (0x0800, 0x86DD, 0x0806, 0x88B5)
MASK32 = 0xFFFFFFFF

HEADER = """\
# Independent MACsec vectors of Jerez-ICE. Generated file: do not edit.
# Generator: dv/tests/gen_macsec.py (seed 0x{seed:08x}); rerun from the repository root:
#   python3 -m venv build/venv && build/venv/bin/pip install scapy cryptography
#   build/venv/bin/python dv/tests/gen_macsec.py [--check]
# Frames built and protected by scapy's MACsec layer (scapy.contrib.macsec, MACsecSA, over
# the cryptography package); every genuine frame is decrypted back by MACsecSA.decrypt,
# except frames whose secure data is shorter than the offset, which scapy's decrypt cannot
# take: those are checked with cryptography's GCM directly.
# Forged frames fail scapy's ICV check; replay verdicts and next PN follow IEEE Std 802.1AE,
# clause 10.6; PN_INVALID lines and the PN threshold follow the engine's specification.
# One frame a line, fields separated by one blank:
#   name dir mode conf_ofs key_size key sci pn aad_len tx_pn pn_thr rx_next_pn window
#   replay_en ingress egress icv status state_pn pn_event
# dir: tx (transmit: encrypt, append the ICV) or rx (receive: check and strip the ICV).
# mode: integrity (sideband MODE 1), conf (2) or conf_ofs (3, offset conf_ofs bytes).
# key_size: 128, 192 or 256. key, ingress, egress, icv: hexadecimal byte strings, byte 0
# first, two lower-case digits a byte. sci (16 digits), pn, tx_pn, pn_thr, rx_next_pn,
# window, state_pn (8 digits): hexadecimal numbers. conf_ofs, aad_len: decimal bytes.
# aad_len is the sideband AAD_LEN: DA, SA and SecTAG (20 bytes, or 28 with the SCI).
# Context before the frame: tx_pn (last transmitted PN), pn_thr (PN threshold), rx_next_pn,
# window and replay_en (receive replay state). ingress: the frame the MAC streams in (tx:
# the unprotected frame with its SecTAG; rx: the protected frame with its ICV, possibly
# forged or replayed); egress: the expected egress frame (tx: protected, ICV appended; rx:
# the frame less its ICV, secure data decrypted). icv: the ICV (tx: the one appended; rx:
# the one received). status: OK, AUTH_FAIL, REPLAY or PN_INVALID. state_pn: tx_pn (tx) or
# rx_next_pn (rx) after the frame. pn_event: 1 when a transmitted PN is at or above pn_thr.
# Frames: {count}
"""



class Frame:
    """One line of the vector file."""

    def __init__(self, name, direction, mode, key, sci, pn, send_sci):
        self.name = name
        self.dir = direction
        self.mode = mode  # (name, code, offset)
        self.key = key
        self.sci = sci
        self.pn = pn
        self.send_sci = send_sci
        self.aad_len = 28 if send_sci else 20
        self.tx_pn = 0
        self.pn_thr = MASK32
        self.rx_next_pn = 1
        self.window = 0
        self.replay_en = 0
        self.ingress = b""
        self.egress = b""
        self.icv = b""
        self.status = "OK"
        self.state_pn = 0
        self.pn_event = 0

    def line(self):
        name, _, ofs = self.mode
        return " ".join([
            self.name, self.dir, name, str(ofs), str(8 * len(self.key)), hexs(self.key),
            f"{self.sci:016x}", f"{self.pn:08x}", str(self.aad_len), f"{self.tx_pn:08x}",
            f"{self.pn_thr:08x}", f"{self.rx_next_pn:08x}", f"{self.window:08x}",
            str(self.replay_en), hexs(self.ingress), hexs(self.egress), hexs(self.icv),
            self.status, f"{self.state_pn:08x}", str(self.pn_event)
        ])


def make_sa(fr):
    """The scapy Secure Association of a frame."""
    encrypt = fr.mode[0] != "integrity"
    return MACsecSA(sci=fr.sci, an=fr.pn & 3, pn=fr.pn, key=fr.key, icvlen=ICV_BYTES,
                    encrypt=encrypt, send_sci=fr.send_sci)


def assoclen(fr):
    """scapy's assoclen: header plus the confidentiality offset (None: scapy's default)."""
    if fr.mode[0] == "integrity":
        return None
    return fr.aad_len + fr.mode[2]


def protect(rng, fr, plen):
    """Builds the unprotected frame and protects it with scapy; returns both byte strings."""
    inner = (Ether(dst=bytes(rng.getrandbits(8) for _ in range(6)),
                   src=bytes(rng.getrandbits(8) for _ in range(6)),
                   type=rng.choice(INNER_TYPES)) /
             Raw(bytes(rng.getrandbits(8) for _ in range(plen))))
    sa = make_sa(fr)
    tagged = sa.encap(inner)
    clear = raw(tagged)
    prot = raw(sa.encrypt(tagged, assoclen=assoclen(fr)))
    # Round trip through scapy's own receive path (or the cryptography path for secure data
    # shorter than the offset, which scapy's decrypt cannot take: see short_of_offset).
    if short_of_offset(fr, len(prot)):
        back = unauth_decrypt(fr, prot)
        if not gcm_verifies(fr, prot):
            raise RuntimeError(f"{fr.name}: short frame fails the GCM check")
    else:
        back = raw(sa.decrypt(Ether(prot), assoclen=assoclen(fr)))
    if back != clear:
        raise RuntimeError(f"{fr.name}: decrypt does not give the frame back")
    if len(prot) != len(clear) + ICV_BYTES:
        raise RuntimeError(f"{fr.name}: protected frame length")
    if fr.mode[0] == "integrity" and prot[:len(clear)] != clear:
        raise RuntimeError(f"{fr.name}: integrity-only frame changed")
    return clear, prot


def unauth_decrypt(fr, frame):
    """Header and unauthenticated decryption of a received frame (cryptography GCM, tag not
    checked): what the engine sends before the verdict on the last beat."""
    body = frame[:-ICV_BYTES]
    if fr.mode[0] == "integrity":
        return body
    alen = min(fr.aad_len + fr.mode[2], len(body))
    iv = fr.sci.to_bytes(8, "big") + fr.pn.to_bytes(4, "big")
    dec = Cipher(algorithms.AES(fr.key), modes.GCM(iv, frame[-ICV_BYTES:])).decryptor()
    dec.authenticate_additional_data(body[:alen])
    pt = dec.update(body[alen:])
    try:
        dec.finalize()
    except InvalidTag:
        pass
    return body[:alen] + pt


def short_of_offset(fr, frame_len):
    """A received frame whose secure data is shorter than the confidentiality offset: scapy's
    encrypt protects it as integrity only (A = the whole frame, as the specification does),
    but scapy's decrypt then splits A past the frame body into the ICV and rejects it."""
    return fr.mode[0] != "integrity" and fr.aad_len + fr.mode[2] > frame_len - ICV_BYTES


def gcm_verifies(fr, frame):
    """GCM check of a received frame with cryptography directly (A, C split as the
    specification splits them)."""
    body = frame[:-ICV_BYTES]
    alen = len(body) if fr.mode[0] == "integrity" else min(fr.aad_len + fr.mode[2], len(body))
    iv = fr.sci.to_bytes(8, "big") + fr.pn.to_bytes(4, "big")
    dec = Cipher(algorithms.AES(fr.key), modes.GCM(iv, frame[-ICV_BYTES:])).decryptor()
    dec.authenticate_additional_data(body[:alen])
    dec.update(body[alen:])
    try:
        dec.finalize()
    except InvalidTag:
        return False
    return True


def scapy_verifies(fr, frame):
    """scapy's verdict on a received frame: True when its ICV checks (cryptography's for a
    frame short of the offset)."""
    if short_of_offset(fr, len(frame)):
        return gcm_verifies(fr, frame)
    try:
        make_sa(fr).decrypt(Ether(frame), assoclen=assoclen(fr))
    except InvalidTag:
        return False
    return True


def replay_ok(pn, next_pn, window, enabled):
    """IEEE Std 802.1AE, clause 10.6: lowest acceptable PN = next PN - window, floored at 0."""
    if not enabled:
        return True
    return pn >= max(next_pn - window, 0)


def new_frame(rng, name, direction, mode, bits, pn=None):
    key = bytes(rng.getrandbits(8) for _ in range(bits // 8))
    sci = rng.getrandbits(64)
    if pn is None:
        pn = rng.randrange(1, MASK32)  # PN 0 is never used; 2^32 - 1 kept for directed lines
    return Frame(name, direction, mode, key, sci, pn, send_sci=rng.random() < 0.75)


def fill_tx(rng, fr, plen):
    clear, prot = protect(rng, fr, plen)
    fr.tx_pn = rng.randrange(0, fr.pn)
    fr.pn_thr = rng.choice((MASK32, fr.pn, fr.pn + 1 if fr.pn < MASK32 else MASK32,
                            rng.randrange(1, MASK32)))
    fr.ingress = clear
    fr.egress = prot
    fr.icv = prot[-ICV_BYTES:]
    fr.state_pn = fr.pn
    fr.pn_event = int(fr.pn >= fr.pn_thr)


def fill_rx(rng, fr, plen):
    clear, prot = protect(rng, fr, plen)
    if not scapy_verifies(fr, prot):
        raise RuntimeError(f"{fr.name}: genuine frame fails scapy's check")
    fr.replay_en = int(rng.random() < 0.7)
    fr.window = rng.choice((0, 1, 32, rng.randrange(0, 1 << 16)))
    fr.rx_next_pn = rng.randrange(1, fr.pn + 1)  # at or below the PN: next PN moves
    fr.ingress = prot
    fr.egress = clear
    fr.icv = prot[-ICV_BYTES:]
    fr.state_pn = fr.pn + 1  # 64-bit next PN, no modulo (PN below 2^32 - 1 here)
    return clear, prot


def length_set(rng):
    lens = list(FIXED_LENS) + rng.sample(EDGE_LENS, 3) + [rng.randrange(66, 1500)]
    return lens


def normal_frames(rng):
    frames = []
    for mname, code, ofs in MODES:
        for bits in KEY_BITS:
            for direction in ("tx", "rx"):
                lens = length_set(rng)
                if (mname, ofs) == ("conf_ofs", 0):
                    lens = [0, rng.choice(EDGE_LENS), rng.randrange(66, 1500)]
                for plen in lens:
                    tag = f"{direction}-{mname}{ofs if code == 3 else ''}-{bits}-{plen}"
                    fr = new_frame(rng, tag, direction, (mname, code, ofs), bits)
                    if direction == "tx":
                        fill_tx(rng, fr, plen)
                    else:
                        fill_rx(rng, fr, plen)
                    frames.append(fr)
    return frames


def forged_frames(rng):
    frames = []
    wheres = ("icv", "data", "hdr")
    k = 0
    for mname, code, ofs in MODES:
        if (mname, ofs) == ("conf_ofs", 0):
            continue
        for bits in KEY_BITS:
            for where in wheres:
                plen = rng.choice((0, 46, rng.randrange(1, 600)))
                if where == "data" and plen == 0:
                    plen = 1
                tag = f"rx-forged-{where}-{mname}{ofs if code == 3 else ''}-{bits}-{k}"
                k += 1
                fr = new_frame(rng, tag, "rx", (mname, code, ofs), bits)
                _, prot = fill_rx(rng, fr, plen)
                forged = bytearray(prot)
                if where == "icv":
                    pos = len(prot) - 1 - rng.randrange(ICV_BYTES)
                elif where == "data":
                    pos = rng.randrange(fr.aad_len, len(prot) - ICV_BYTES)
                else:  # DA or SA: header bytes the MAC does not interpret for the sideband
                    pos = rng.randrange(0, 12)
                forged[pos] ^= 1 << rng.randrange(8)
                forged = bytes(forged)
                if scapy_verifies(fr, forged):
                    raise RuntimeError(f"{tag}: forged frame passes scapy's check")
                fr.ingress = forged
                fr.egress = unauth_decrypt(fr, forged)
                fr.icv = forged[-ICV_BYTES:]
                fr.status = "AUTH_FAIL"
                fr.state_pn = fr.rx_next_pn
                frames.append(fr)
    return frames


def replay_frames(rng):
    """Received genuine frames against replay state: replayed (REPLAY), late inside the
    window (OK, next PN kept), replay protection off (OK), and a forged frame that is also a
    replay (REPLAY ranks above the ICV check)."""
    frames = []
    cases = ("replay", "replay", "replay", "window-edge", "late", "off", "replay-forged")
    k = 0
    for case in cases:
        for bits in (128, 256):
            mode = rng.choice([m for m in MODES if m[0] != "conf_ofs" or m[2] != 0])
            pn = rng.randrange(1 << 20, 1 << 31)
            fr = new_frame(rng, f"rx-{case}-{bits}-{k}", "rx", mode, bits, pn=pn)
            k += 1
            fill_rx(rng, fr, rng.choice((0, 46, rng.randrange(1, 1500))))
            fr.replay_en = 1
            fr.window = rng.choice((0, 16, 1000))
            if case in ("replay", "replay-forged"):
                fr.rx_next_pn = pn + fr.window + 1 + rng.randrange(1000)
            elif case == "window-edge":
                fr.rx_next_pn = pn + fr.window  # PN equals the lowest acceptable PN
            elif case == "late":
                fr.window = 1000
                fr.rx_next_pn = pn + 1 + rng.randrange(999)
            else:
                fr.replay_en = 0
                fr.rx_next_pn = pn + 5 + rng.randrange(1000)
            if case == "replay-forged":
                forged = bytearray(fr.ingress)
                forged[-1] ^= 0x01
                fr.ingress = bytes(forged)
                fr.icv = fr.ingress[-ICV_BYTES:]
                fr.egress = unauth_decrypt(fr, fr.ingress)
            good = scapy_verifies(fr, fr.ingress)
            if not replay_ok(pn, fr.rx_next_pn, fr.window, fr.replay_en):
                fr.status = "REPLAY"
            elif not good:
                fr.status = "AUTH_FAIL"
            else:
                fr.status = "OK"
            moved = fr.status == "OK" and pn >= fr.rx_next_pn
            fr.state_pn = pn + 1 if moved else fr.rx_next_pn
            frames.append(fr)
    return frames


def pn_frames(rng):
    """Transmit PN rule of the specification: a PN not above the last transmitted PN leaves
    zeroed (header kept, zero ICV) with PN_INVALID; the threshold event; the largest PN."""
    frames = []
    for k, case in enumerate(("equal", "below", "thr-equal", "max")):
        mode = MODES[k % 3]
        bits = (128, 256)[k % 2]
        pn = MASK32 if case == "max" else rng.randrange(1 << 20, 1 << 31)
        fr = new_frame(rng, f"tx-pn-{case}-{bits}", "tx", mode, bits, pn=pn)
        fill_tx(rng, fr, rng.choice((0, 46, rng.randrange(1, 300))))
        if case in ("equal", "below"):
            fr.tx_pn = pn if case == "equal" else pn + 1 + rng.randrange(1000)
            fr.pn_thr = MASK32
            hdr = fr.ingress[:fr.aad_len]
            fr.egress = hdr + bytes(len(fr.ingress) - fr.aad_len + ICV_BYTES)
            fr.icv = bytes(ICV_BYTES)
            fr.status = "PN_INVALID"
            fr.state_pn = fr.tx_pn
            fr.pn_event = 0
        elif case == "thr-equal":
            fr.tx_pn = pn - 1
            fr.pn_thr = pn
            fr.pn_event = 1
        else:
            fr.tx_pn = pn - 1
            fr.pn_thr = MASK32
            fr.pn_event = 1
        frames.append(fr)
    return frames


def render():
    import cryptography  # pylint: disable=import-outside-toplevel
    import scapy  # pylint: disable=import-outside-toplevel
    rng = random.Random(SEED)
    frames = normal_frames(rng) + forged_frames(rng) + replay_frames(rng) + pn_frames(rng)
    lines = [fr.line() for fr in frames]
    print(f"gen_macsec: scapy {scapy.VERSION}, cryptography {cryptography.__version__}")
    return HEADER.format(seed=SEED, count=len(lines)) + "\n".join(lines) + "\n"


def main():
    return gen_common.main("gen_macsec", __doc__, "macsec_vectors.txt", "frames", HEADER, render)


if __name__ == "__main__":
    sys.exit(main())
