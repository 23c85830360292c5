"""Configuration constants, status codes and the digest reference of the inline-unit bench."""

import hashlib
import os

CFG = os.environ.get("HCE_CONFIG", "dc")
# Configurations of the bench (the Makefile passes the same parameters to the design).
BB, BUF_BYTES, PKTS, NUM_STREAMS = {
    "dc": (16, 32768, 16, 8),
    "small": (16, 4096, 4, 2),
    "w64": (8, 4096, 8, 2),
}[CFG]
DEPTH = BUF_BYTES // BB
PW = PKTS.bit_length() - 1
PROF_W = 75

ST_OK = 0x00
ST_DATA_ECC = 0x05
ST_ABORTED = 0x0F
ST_PACKET_TOO_LONG = 0x13
ST_STREAM_TID = 0x14

APPEND = 0
RECORD = 1

# alg code: (hashlib name, default digest bytes, block bytes, xof)
ALGS = {
    0: ("sha224", 28, 64, False),
    1: ("sha256", 32, 64, False),
    2: ("sha384", 48, 128, False),
    3: ("sha512", 64, 128, False),
    4: ("sha512_224", 28, 128, False),
    5: ("sha512_256", 32, 128, False),
    8: ("sha3_224", 28, 144, False),
    9: ("sha3_256", 32, 136, False),
    10: ("sha3_384", 48, 104, False),
    11: ("sha3_512", 64, 72, False),
    12: ("shake_128", 32, 168, True),
    13: ("shake_256", 64, 136, True),
}


def digest(alg, out_len, msg):
    name, _, _, xof = ALGS[alg]
    h = hashlib.new(name, msg)
    return h.digest(out_len) if xof else h.digest()[:out_len]
