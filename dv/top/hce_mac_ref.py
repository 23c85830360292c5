"""Independent references of the keyed MACs for the Abacus-HCE top-level scoreboard: HMAC from
cryptography, KMAC128/256 from pycryptodome (its KMAC_Hash class where new() refuses a key
shorter than the security strength or a tag below 8 bytes), KMACXOF from pycryptodome's cSHAKE
with its own SP 800-185 encoders, and a sample of each checked with the OpenSSL command line
(`openssl mac`, HMAC and KMAC; OpenSSL's KMAC takes keys of 4 bytes or more)."""

from __future__ import annotations

import shutil
import subprocess
from typing import List, Optional

from Crypto.Hash import KMAC128, KMAC256, cSHAKE128, cSHAKE256
from Crypto.Hash.cSHAKE128 import _bytepad, _encode_str, _right_encode
from cryptography.hazmat.primitives import hashes
from cryptography.hazmat.primitives import hmac as crypto_hmac

import hce_tlm as tlm

CRYPTO_HASH = {"sha224": hashes.SHA224, "sha256": hashes.SHA256, "sha384": hashes.SHA384,
               "sha512": hashes.SHA512, "sha512_224": hashes.SHA512_224,
               "sha512_256": hashes.SHA512_256}
OPENSSL_DIGEST = {"sha224": "SHA224", "sha256": "SHA256", "sha384": "SHA384",
                  "sha512": "SHA512", "sha512_224": "SHA512-224", "sha512_256": "SHA512-256"}
OPENSSL_KMAC_MIN_KEY = 4


def ref_hmac(alg: str, key: bytes, msg: bytes, out_len: int) -> bytes:
    h = crypto_hmac.HMAC(key, CRYPTO_HASH[alg]())
    h.update(msg)
    return h.finalize()[:out_len]


def ref_kmac(alg: str, key: bytes, msg: bytes, s: bytes, length: int, xof: bool) -> bytes:
    """length bytes of KMAC (L = 8 length) or of the KMACXOF stream (L = 0)."""
    bits = 128 if alg == "cshake128" else 256
    rate = tlm.BLOCK_BYTES[alg]
    cmod = cSHAKE128 if bits == 128 else cSHAKE256
    if xof:
        new_x = _bytepad(_encode_str(key), rate) + msg + _right_encode(0)
        return cmod._new(new_x, s, b"KMAC").read(length)
    mod = KMAC128 if bits == 128 else KMAC256
    if len(key) >= bits // 8 and length >= 8:
        return mod.new(key=key, data=msg, mac_len=length, custom=s).digest()
    return mod.KMAC_Hash(msg, key, length, s, "19" if bits == 128 else "20", cmod,
                         rate).digest()


def reference_mac(exp, length: int) -> bytes:
    """The first length bytes of the job's output stream (a KMACXOF squeeze part: bytes
    xof_skip .. xof_skip + length of the stream)."""
    if exp.op == tlm.OP_HMAC:
        return ref_hmac(exp.alg, exp.mac_key, exp.msg, length)
    skip = exp.xof_skip
    return ref_kmac(exp.alg, exp.mac_key, exp.msg, exp.s, skip + length, exp.xof)[skip:]


def openssl_mac_cmd(exe: str, exp, length: int) -> Optional[List[str]]:
    """`openssl mac` command of the job's MAC, None where OpenSSL cannot compute it."""
    key = exp.mac_key.hex()
    if exp.op == tlm.OP_HMAC:
        return [exe, "mac", "-digest", OPENSSL_DIGEST[exp.alg], "-macopt", f"hexkey:{key}",
                "-binary", "HMAC"]
    if len(exp.mac_key) < OPENSSL_KMAC_MIN_KEY or exp.xof_skip or length < 1:
        return None
    cmd = [exe, "mac", "-macopt", f"hexkey:{key}", "-macopt", f"size:{length}", "-binary"]
    if exp.s:
        cmd += ["-macopt", f"hexcustom:{exp.s.hex()}"]
    if exp.xof:
        cmd += ["-macopt", "xof:1"]
    return cmd + ["KMAC128" if exp.alg == "cshake128" else "KMAC256"]


def openssl_check_macs(samples, error) -> int:
    """Recompute sampled MACs [(expectation, output)] with `openssl mac`; error(msg) reports a
    difference or a failing command. Returns the number checked; a missing openssl is an
    error."""
    exe = shutil.which("openssl")
    if exe is None:
        if samples:
            error("openssl command line not found: the OpenSSL MAC check cannot run")
        return 0
    done = 0
    for exp, got in samples:
        cmd = openssl_mac_cmd(exe, exp, len(got))
        if cmd is None:
            continue
        res = subprocess.run(cmd, input=exp.msg, capture_output=True, check=False)
        if res.returncode != 0:
            error(f"openssl {' '.join(cmd[1:])} failed: {res.stderr.decode()[:200]}")
            continue
        # HMAC: OpenSSL gives the whole tag, the job a truncation of it
        if res.stdout[:len(got)] != got:
            error(f"{exp.describe()}: MAC differs from openssl mac")
        done += 1
    return done
