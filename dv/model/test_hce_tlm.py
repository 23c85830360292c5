"""Unit tests of the transaction-level model hce_tlm (layouts, validation, predictions, rings).

Expected values are typed from the specification (byte offsets of the descriptor and the
completion record) or come from hashlib / pycryptodome. Run:
python3 -m pytest dv/model -q
"""

import hashlib
import random
import struct

import pytest
from Crypto.Hash import cSHAKE128, cSHAKE256

import hce_tlm as t

CFG = t.CONFIGS["datacenter_rot"]


def make_mem(size=1 << 16, seed=1):
    rng = random.Random(seed)
    mem = bytearray(rng.randbytes(size))
    return mem, (lambda a, n: mem[a:a + n])


def test_descriptor_byte_layout():
    d = t.HceDescriptor(op=t.OP_HASH, alg=t.ALG_CODE["sha3_256"],
                        flags=t.FLAG_FIRST | t.FLAG_LAST | t.FLAG_IRQ, ctx_slot=0x12,
                        key_slot=0x34, tag=0xA1B2C3D4, out_len=0x11223344,
                        src_addr=0x0000_1234_5678_9ABC, dst_addr=0x0102_0304_0506,
                        aux_addr=0xAABB_CCDD, src_len=0x0F0E0D0C, aux_len0=0x1234,
                        aux_len1=0x5678, params=bytes(range(16)))
    b = d.pack()
    assert len(b) == 64
    assert b[0] == 0 and b[1] == 9 and b[2] == 0x13 and b[3] == 0
    assert b[4] == 0x12 and b[5] == 0x34 and b[6:8] == b"\0\0"
    assert b[8:12] == bytes([0xD4, 0xC3, 0xB2, 0xA1])
    assert struct.unpack_from("<I", b, 12)[0] == 0x11223344
    assert struct.unpack_from("<Q", b, 16)[0] == 0x123456789ABC
    assert struct.unpack_from("<Q", b, 24)[0] == 0x010203040506
    assert struct.unpack_from("<Q", b, 32)[0] == 0xAABBCCDD
    assert struct.unpack_from("<I", b, 40)[0] == 0x0F0E0D0C
    assert b[44:46] == bytes([0x34, 0x12]) and b[46:48] == bytes([0x78, 0x56])
    assert b[48:64] == bytes(range(16))
    assert t.HceDescriptor.unpack(b) == d


def test_descriptor_reserved_bits_packed():
    d = t.HceDescriptor(alg_rsvd=0x5, flags_rsvd=0x2, rsvd0=0x7, rsvd1=0xBEEF)
    b = d.pack()
    assert b[1] >> 4 == 0x5 and b[2] >> 6 == 0x2 and b[3] == 7
    assert struct.unpack_from("<H", b, 6)[0] == 0xBEEF
    assert t.HceDescriptor.unpack(b) == d


def test_completion_byte_layout():
    c = t.HceCompletion(tag=0x01020304, sq_idx=0x0A0B, status=t.ST_WRITE_BUS, phase=1,
                        out_bytes=0x11223344, detail=0x5566)
    b = c.pack()
    assert b == bytes([4, 3, 2, 1, 0x0B, 0x0A, 0x06, 0x01, 0x44, 0x33, 0x22, 0x11,
                       0x66, 0x55, 0, 0])
    assert t.HceCompletion.unpack(b) == c
    c2 = t.HceCompletion.unpack(bytes(7) + b"\x03" + bytes(6) + b"\x01\x00")
    assert c2.phase == 1 and c2.rsvd_b7 == 1 and c2.rsvd == 1


@pytest.mark.parametrize("field,value", [
    ("op", 5), ("op", 0xFF), ("alg", 6), ("alg", 7), ("alg_rsvd", 1), ("flags_rsvd", 1),
    ("flags_rsvd", 2), ("rsvd0", 1), ("rsvd1", 0x8000), ("src_addr", 1 << 48),
    ("dst_addr", 1 << 63), ("aux_addr", 1 << 50), ("params", b"\x01" + bytes(15)),
    ("flags", t.FLAG_FIRST | t.FLAG_LAST | t.FLAG_XOF), ("out_len", 33),
])
def test_validation_rejects(field, value):
    d = t.HceDescriptor(alg=t.ALG_CODE["sha256"])
    setattr(d, field, value)
    model = t.HceTlm(CFG)
    assert model.validate(d) is not None


def test_validation_accepts_good_descriptors():
    model = t.HceTlm(CFG)
    for alg in t.ALG_CODE:
        for out_len in (0, 1, t.DIGEST_BYTES[alg]):
            d = t.HceDescriptor(alg=t.ALG_CODE[alg], out_len=out_len,
                                src_addr=(1 << 48) - 64, dst_addr=0x1000)
            assert model.validate(d) is None, alg
        if alg in t.XOF_ALGS:
            d = t.HceDescriptor(alg=t.ALG_CODE[alg], out_len=5000)
            assert model.validate(d) is None
    d = t.HceDescriptor(op=t.OP_HMAC, alg=t.ALG_CODE["sha3_256"])
    assert model.validate(d) is not None
    d = t.HceDescriptor(op=t.OP_KMAC, alg=t.ALG_CODE["sha256"])
    assert model.validate(d) is not None


def _setup(halt=False):
    model = t.HceTlm(CFG)
    model.queues[0].configure(0x8000, 0x9000, 4, 3, halt_policy=halt, weight=1)
    return model


def test_predict_ok_digests_against_hashlib():
    mem, rd = make_mem()
    model = _setup()
    rng = random.Random(5)
    for alg in t.ALG_CODE:
        for length in (0, 1, 55, 56, 64, 135, 136, 137, 168, 300):
            out_len = 0
            if alg in t.XOF_ALGS:
                out_len = rng.choice([0, 1, 17, 200, 400])
            d = t.HceDescriptor(alg=t.ALG_CODE[alg], src_addr=0x100, src_len=length,
                                dst_addr=0x4000, out_len=out_len, tag=7)
            exp = model.predict(0, 3, d, rd)
            assert exp.status == t.ST_OK
            msg = bytes(mem[0x100:0x100 + length])
            olen = out_len or t.DIGEST_BYTES[alg]
            if alg.startswith("shake") or alg.startswith("cshake"):
                ref = hashlib.new("shake_" + alg[-3:], msg).digest(olen)
            else:
                ref = hashlib.new(alg, msg).digest()
            assert exp.out_data == ref, (alg, length)
            assert exp.out_bytes == olen


def test_predict_truncated_and_cshake():
    mem, rd = make_mem()
    model = _setup()
    mem[0x200:0x205] = b"Email"
    mem[0x205:0x20A] = b"hello"
    d = t.HceDescriptor(alg=t.ALG_CODE["cshake256"], src_addr=0x300, src_len=200,
                        dst_addr=0x4000, out_len=77, aux_addr=0x200, aux_len0=5, aux_len1=5)
    exp = model.predict(0, 0, d, rd)
    ref = cSHAKE256._new(bytes(mem[0x300:0x300 + 200]), b"hello", b"Email").read(77)
    assert exp.status == t.ST_OK and exp.out_data == ref
    assert exp.n == b"Email" and exp.s == b"hello"
    d = t.HceDescriptor(alg=t.ALG_CODE["cshake128"], src_addr=0x300, src_len=10,
                        dst_addr=0x4000, out_len=0, aux_addr=0x200, aux_len0=0, aux_len1=3)
    exp = model.predict(0, 0, d, rd)
    ref = cSHAKE128.new(bytes(mem[0x300:0x30A]), custom=b"Ema").read(32)
    assert exp.out_data == ref
    d = t.HceDescriptor(alg=t.ALG_CODE["sha512"], src_addr=0x300, src_len=10, out_len=20)
    exp = model.predict(0, 0, d, rd)
    assert exp.out_data == hashlib.sha512(bytes(mem[0x300:0x30A])).digest()[:20]


def test_predict_bus_errors_and_priority():
    _, rd = make_mem()
    model = _setup()
    # descriptor slot 2 of queue 0 (0x8080..0x80C0) errors
    model.add_err_range(t.HceErrRange(0x8080, 0x80C0, 2))
    d = t.HceDescriptor(alg=t.ALG_CODE["sha256"], src_addr=0x100, src_len=64, dst_addr=0x4000)
    assert model.predict(0, 2, d, rd).status == t.ST_DESC_BUS
    exp = model.predict(0, 2, d, rd)
    assert exp.desc_untrusted and exp.record_tag == 0
    assert model.predict(0, 1, d, rd).status == t.ST_OK
    assert model.predict(0, 3, d, rd).status == t.ST_OK
    model.clear_err_ranges()
    # source read error only on reads, an error at beat granularity
    model.add_err_range(t.HceErrRange(0x1000, 0x1010, 3, on_write=False))
    d = t.HceDescriptor(alg=t.ALG_CODE["sha256"], src_addr=0x0FF0, src_len=1, dst_addr=0x1000)
    assert model.predict(0, 0, d, rd).status == t.ST_OK
    d.src_len = 17
    assert model.predict(0, 0, d, rd).status == t.ST_DATA_BUS
    d = t.HceDescriptor(alg=t.ALG_CODE["sha256"], src_addr=0x100F, src_len=0, dst_addr=0x100)
    assert model.predict(0, 0, d, rd).status == t.ST_OK  # empty message reads nothing
    model.clear_err_ranges()
    model.add_err_range(t.HceErrRange(0x4010, 0x4020, 2, on_read=False))
    d = t.HceDescriptor(alg=t.ALG_CODE["sha256"], src_addr=0x4010, src_len=32, dst_addr=0x4000)
    exp = model.predict(0, 0, d, rd)
    assert exp.status == t.ST_WRITE_BUS and exp.out_bytes is None
    d.dst_addr = 0x3FE0  # ends at 0x4000: untouched
    assert model.predict(0, 0, d, rd).status == t.ST_OK
    # invalid beats bus error? no: the descriptor read error wins over its content
    model.add_err_range(t.HceErrRange(0x8000, 0x8040, 2))
    d = t.HceDescriptor(alg=6)
    assert model.predict(0, 0, d, rd).status == t.ST_DESC_BUS
    assert model.predict(0, 1, d, rd).status == t.ST_DESC_INVALID


def test_unsupported_in_this_build():
    _, rd = make_mem()
    model = _setup()
    d = t.HceDescriptor(op=t.OP_HMAC, alg=t.ALG_CODE["sha256"], src_len=4)
    assert model.predict(0, 0, d, rd).status == t.ST_UNSUPPORTED
    d = t.HceDescriptor(alg=t.ALG_CODE["sha256"], flags=t.FLAG_FIRST)
    assert model.predict(0, 0, d, rd).status == t.ST_UNSUPPORTED


def test_complete_matching_and_halt():
    _, rd = make_mem()
    model = _setup(halt=True)
    d = t.HceDescriptor(alg=t.ALG_CODE["sha256"], src_addr=0x100, src_len=3, dst_addr=0x4000,
                        tag=0x55, flags=t.FLAG_FIRST | t.FLAG_LAST | t.FLAG_IRQ)
    exp = model.predict(0, 0, d, rd)
    model.submit(0, exp)
    assert model.queues[0].sq_free() == 14
    good = t.HceCompletion(tag=0x55, sq_idx=0, status=0, phase=1, out_bytes=32)
    e, errs = model.complete(0, good)
    assert e is exp and errs == [] and model.queues[0].irq_jobs_done == 1
    e, errs = model.complete(0, good)
    assert e is None and errs
    model.submit(0, model.predict(0, 1, d, rd))
    bad = t.HceCompletion(tag=0x56, sq_idx=1, status=t.ST_DATA_BUS, phase=1, out_bytes=0)
    _, errs = model.complete(0, bad)
    assert len(errs) == 3 and model.queues[0].halted
    model.restart(0)
    assert not model.queues[0].halted


def test_ras_injection_words_and_parity_detail():
    assert t.inject_word(t.RAM_STATE_BANK, dbl=True, core=2) == 0x5 | 0x10 | 0x20 | 0x200
    assert t.inject_word(t.RAM_RD_BUF) == 0x20
    assert t.inject_bits_word(17, 40) == 17 | (40 << 8)
    # single flip in the upper half: one group, job lane 1 in the SHA-224/256 mode
    assert t.state_bank_groups(40, False) == 0b10
    assert t.state_bank_job_lanes(40, False, paired_mode=True) == {1: 1}
    assert t.state_bank_job_lanes(40, False, paired_mode=False) == {0: 1}
    # double flip: bit b and bit b ^ 32, both halves of one bank lane
    assert t.state_bank_groups(3, True) == 0b11
    assert t.state_bank_job_lanes(3, True, paired_mode=False) == {0: 2}
    assert t.state_bank_job_lanes(3, True, paired_mode=True) == {0: 1, 1: 1}
    assert t.state_parity_detail(0b11, 7, False) == 0x0703
    assert t.state_parity_detail(0b01, 20, True) == 0x8000 | (20 << 8) | 1


def test_alt_status_accepts_an_unknown_victim():
    _, rd = make_mem()
    model = _setup(halt=False)
    d = t.HceDescriptor(alg=t.ALG_CODE["sha256"], src_addr=0x100, src_len=300, dst_addr=0x4000,
                        tag=0x77)
    exp = model.predict(0, 0, d, rd)
    t.allow_status(exp, t.ST_DATA_ECC)
    model.submit(0, exp)
    bad = t.HceCompletion(tag=0x77, sq_idx=0, status=t.ST_DATA_ECC, phase=1, out_bytes=0,
                          detail=5)
    e, errs = model.complete(0, bad)
    assert e is exp and errs == [] and exp.out_data is None
    # not in the accepted set: a mismatch
    exp2 = model.predict(0, 1, d, rd)
    t.allow_status(exp2, t.ST_DATA_ECC)
    model.submit(0, exp2)
    _, errs = model.complete(0, t.HceCompletion(tag=0x77, sq_idx=1, status=t.ST_DATA_BUS,
                                                phase=1))
    assert errs


def test_ras_model_counters_log_and_overflow():
    ras = t.HceRasModel()
    ras.count(t.RAM_STATE_BANK, corr=1)
    ras.count(t.RAM_RD_BUF, uncorr=2)
    assert ras.counter_word(t.RAM_STATE_BANK) == 1
    assert ras.counter_word(t.RAM_RD_BUF) == 2 << 16
    ras.count(t.RAM_DESC_BUF, corr=0x1_0005)
    assert ras.counter_fields(ras.counter_word(t.RAM_DESC_BUF)) == (0xFFFF, 0)
    ras.clear_counter(t.RAM_DESC_BUF)
    assert ras.counter_word(t.RAM_DESC_BUF) == 0
    for k in range(t.ERRLOG_DEPTH):
        ras.record(k, None)
    assert ras.status_word() == 16 and not ras.overflow
    ras.record(99, None)
    assert ras.status_word() == 16 | 0x100 and ras.err_raw
    assert ras.pop(clear_overflow=True)[0] == 0
    assert ras.status_word() == 15


def test_cq_ring_invariants():
    model = _setup()
    qm = model.queues[0]  # CQ of 8 entries
    assert [qm.phase_of(i, 8) for i in (0, 7, 8, 15, 16)] == [1, 1, 0, 0, 1]
    for i in range(7):
        idx, errs = qm.record_written(i)
        assert idx == i and not errs
    idx, errs = qm.record_written(7)
    assert idx == 7 and errs       # 8th unconsumed record in an 8-entry CQ: overflow
    idx, errs = qm.record_written(0)
    assert idx == 8 and errs       # software head still 0
    qm.cq_head_abs = 5
    idx, errs = qm.record_written(2)  # written out of order inside the window
    assert idx == 10 and not errs
    idx, errs = qm.record_written(1)
    assert idx == 9 and not errs
    assert qm.cq_written_abs == 11


def test_reset_drops_outstanding():
    _, rd = make_mem()
    model = _setup()
    d = t.HceDescriptor(alg=t.ALG_CODE["sha256"], src_addr=0x100, src_len=3)
    model.submit(0, model.predict(0, 0, d, rd))
    assert model.outstanding_count() == 1
    model.reset()
    assert model.outstanding_count() == 0 and not model.queues[0].enabled


CHAIN_OK = bytes([5, 0, 0xFF, 4, 8, 32, 0, 0]) + bytes(8)
TREE_OK = bytes([8, 0, 0, 0, 64, 65, 32, 0]) + (0x1000).to_bytes(8, "little")
# Lengths that make CHAIN_OK and TREE_OK valid: a 40-byte template (counter at 0, feedback at
# 8..39); eight 32-byte leaves and a 69-byte template (children 0..63, height 64, index 65..68).
CHAIN_LEN = {"aux_len0": 40}
TREE_LEN = {"aux_len0": 69, "src_len": 256}


@pytest.mark.parametrize("fields,code", [
    ({"rsvd0": 1}, 1), ({"rsvd1": 1}, 2), ({"flags_rsvd": 2}, 3), ({"alg_rsvd": 1}, 4),
    ({"op": 7}, 5), ({"alg": 6}, 6),
    ({"op": t.OP_HMAC, "alg": t.ALG_CODE["sha3_256"]}, 7),
    ({"op": t.OP_KMAC, "alg": t.ALG_CODE["shake256"]}, 7),
    ({"op": t.OP_TREE, "alg": t.ALG_CODE["cshake256"], "params": TREE_OK, **TREE_LEN}, 7),
    ({"flags": t.FLAG_FIRST | t.FLAG_LAST | t.FLAG_XOF}, 8),
    ({"alg": t.ALG_CODE["shake256"], "flags": t.FLAG_FIRST | t.FLAG_SQUEEZE}, 8),
    ({"alg": t.ALG_CODE["sha3_256"], "flags": t.FLAG_SQUEEZE}, 8),
    ({"op": t.OP_CHAIN, "flags": t.FLAG_LAST, "params": CHAIN_OK, **CHAIN_LEN}, 8),
    ({"flags": t.FLAG_LAST, "ctx_slot": 64}, 9),
    ({"op": t.OP_TREE, "ctx_slot": 200, "params": TREE_OK, **TREE_LEN}, 9),
    ({"op": t.OP_KMAC, "alg": t.ALG_CODE["cshake128"], "key_slot": 16}, 10),
    ({"out_len": 33}, 11), ({"op": t.OP_HMAC, "out_len": 33}, 11),
    ({"src_addr": 1 << 48}, 12), ({"aux_addr": 1 << 63}, 12),
    ({"params": bytes(15) + b"\x01"}, 13),
    ({"op": t.OP_KMAC, "alg": t.ALG_CODE["cshake256"], "params": b"\x01" + bytes(15)}, 13),
    ({"op": t.OP_CHAIN, "params": bytes(16)}, 14),
    ({"op": t.OP_CHAIN, "params": CHAIN_OK[:3] + b"\x05" + CHAIN_OK[4:]}, 14),
    ({"op": t.OP_CHAIN, "params": CHAIN_OK[:6] + b"\x01" + CHAIN_OK[7:]}, 14),
    ({"op": t.OP_TREE, "params": bytes(2) + TREE_OK[2:]}, 14),
    ({"op": t.OP_TREE, "params": (4097).to_bytes(2, "little") + TREE_OK[2:]}, 14),
    ({"op": t.OP_TREE, "params": TREE_OK[:2] + b"\x01" + TREE_OK[3:]}, 14),
    ({"op": t.OP_TREE, "params": TREE_OK[:8] + (1 << 48).to_bytes(8, "little")}, 14),
    # CHAIN and TREE rules of the descriptor rules, each broken alone
    ({"op": t.OP_CHAIN, "params": CHAIN_OK}, 14),                        # no template
    ({"op": t.OP_CHAIN, "params": CHAIN_OK, "aux_len0": 39}, 14),       # feedback outside
    ({"op": t.OP_CHAIN, "params": CHAIN_OK, "aux_len0": 56}, 14),       # 56 > 64 - 9
    ({"op": t.OP_CHAIN, "params": CHAIN_OK, "aux_len0": 40, "src_len": 1}, 14),
    ({"op": t.OP_CHAIN, "params": CHAIN_OK[:12] + b"\x01" + CHAIN_OK[13:], **CHAIN_LEN}, 14),
    ({"op": t.OP_CHAIN, "params": CHAIN_OK[:5] + b"\x21" + CHAIN_OK[6:], "aux_len0": 48}, 14),
    ({"op": t.OP_TREE, "params": TREE_OK, "aux_len0": 69, "src_len": 255}, 14),
    ({"op": t.OP_TREE, "params": TREE_OK, "aux_len0": 68, "src_len": 256}, 14),  # index
    ({"op": t.OP_TREE, "params": TREE_OK, "out_len": 16, **TREE_LEN}, 14),
    ({"op": t.OP_TREE, "params": TREE_OK[:8] + (0x1010).to_bytes(8, "little"), **TREE_LEN}, 14),
    ({"op": t.OP_KMAC, "alg": t.ALG_CODE["cshake128"], "aux_len0": 4}, 15),
])
def test_validation_detail_codes(fields, code):
    """One failing check per descriptor: its detail code (the queue manager's table)."""
    model = t.HceTlm(CFG)
    d = t.HceDescriptor(alg=t.ALG_CODE["sha256"])
    for k, v in fields.items():
        setattr(d, k, v)
    assert [c for c, _ in model.invalid_checks(d)] == [code]
    assert model.invalid_detail(d) == code


def test_validation_first_failing_check_reported():
    model = t.HceTlm(CFG)
    d = t.HceDescriptor(alg=6, rsvd1=3, src_addr=1 << 50)
    assert [c for c, _ in model.invalid_checks(d)] == [2, 6, 12]
    assert model.invalid_detail(d) == 2


def test_validation_accepts_other_operations():
    model = t.HceTlm(CFG)
    good = [
        t.HceDescriptor(op=t.OP_HMAC, alg=t.ALG_CODE["sha512_224"], key_slot=15, out_len=28),
        t.HceDescriptor(op=t.OP_KMAC, alg=t.ALG_CODE["cshake256"], key_slot=0, out_len=1000,
                        flags=t.FLAG_FIRST | t.FLAG_LAST | t.FLAG_XOF),
        t.HceDescriptor(op=t.OP_CHAIN, alg=t.ALG_CODE["shake256"], ctx_slot=63,
                        params=CHAIN_OK, **CHAIN_LEN),
        t.HceDescriptor(op=t.OP_CHAIN, alg=t.ALG_CODE["sha256"], params=CHAIN_OK,
                        aux_len0=55),
        t.HceDescriptor(op=t.OP_TREE, alg=t.ALG_CODE["sha512"], params=TREE_OK, **TREE_LEN),
        t.HceDescriptor(op=t.OP_TREE, alg=t.ALG_CODE["sha256"], params=TREE_OK, out_len=32,
                        aux_len0=119, src_len=256),
        t.HceDescriptor(op=t.OP_KMAC, alg=t.ALG_CODE["cshake128"], key_slot=0, aux_len1=9),
        t.HceDescriptor(alg=t.ALG_CODE["shake128"], flags=t.FLAG_SQUEEZE, ctx_slot=63),
        t.HceDescriptor(alg=t.ALG_CODE["sha384"], flags=0, ctx_slot=63),
    ]
    for d in good:
        assert model.invalid_checks(d) == [], d
    small = t.HceTlm(t.CONFIGS["secure_boot"])
    assert small.invalid_detail(t.HceDescriptor(flags=t.FLAG_FIRST, ctx_slot=4)) == 9
    assert small.invalid_detail(t.HceDescriptor(op=t.OP_HMAC, key_slot=2)) == 10
    assert small.invalid_checks(t.HceDescriptor(op=t.OP_HMAC, key_slot=1)) == []


def test_direct_completions_raise_the_interrupt_and_carry_detail():
    _, rd = make_mem()
    model = _setup()
    model.add_err_range(t.HceErrRange(0x8040, 0x8080, 3))  # SQ slot 1, DECERR
    d = t.HceDescriptor(alg=t.ALG_CODE["sha256"], src_addr=0x100, src_len=8, flags=3)
    exp = model.predict(0, 1, d, rd)
    assert exp.status == t.ST_DESC_BUS and exp.irq and exp.direct and exp.detail == 3
    d = t.HceDescriptor(alg=t.ALG_CODE["sha256"], rsvd0=1, flags=3)
    exp = model.predict(0, 0, d, rd)
    assert exp.status == t.ST_DESC_INVALID and exp.irq and exp.direct and exp.detail == 1
    d = t.HceDescriptor(alg=t.ALG_CODE["sha256"], src_addr=0x100, src_len=8, flags=3)
    exp = model.predict(0, 0, d, rd)
    assert exp.status == t.ST_OK and not exp.irq and not exp.direct
    model.submit(0, exp)
    bad = t.HceCompletion(tag=0, sq_idx=0, status=t.ST_OK, phase=1, out_bytes=32, detail=1)
    _, errs = model.complete(0, bad)
    assert errs == ["detail 0x0001 on an OK completion"]
    d = t.HceDescriptor(alg=t.ALG_CODE["sha256"], rsvd1=1, flags=3, tag=9)
    exp = model.predict(0, 2, d, rd)
    model.submit(0, exp)
    wrong = t.HceCompletion(tag=9, sq_idx=2, status=t.ST_DESC_INVALID, phase=1, detail=1)
    _, errs = model.complete(0, wrong)
    assert errs == ["detail 0x0001 != 0x0002"]


def test_errlog_fields_and_match():
    model = _setup()
    rec = t.HceTlm.errlog_fields(0x0000_5F04, 0xCAFE0001, 0x0007_0003)
    assert rec == {"status": 4, "ram": t.RAM_NONE, "queue": 5, "no_job": 0, "tag": 0xCAFE0001,
                   "sq_idx": 3, "addr": 7}
    assert t.HceTlm.errlog_fields(0x0000_8105, 0, 0x0010_FFFF)["no_job"] == 1
    exp = t.HceExpect(queue=5, sq_idx=3, tag=0xCAFE0001, status=t.ST_DATA_BUS, out_bytes=0,
                      dst_addr=0, dst_len=0, out_data=None)
    cpl = t.HceCompletion(tag=0xCAFE0001, sq_idx=3, status=t.ST_DATA_BUS, detail=7)
    assert model.errlog_mismatch(exp, cpl, rec) == []
    cpl_ecc = t.HceCompletion(tag=0xCAFE0001, sq_idx=3, status=t.ST_DATA_ECC, detail=7)
    rec_ecc = dict(rec, status=t.ST_DATA_ECC)
    assert model.errlog_mismatch(exp, cpl_ecc, rec_ecc) == ["RAM id 0xf != 0x0"]
    assert model.errlog_mismatch(exp, cpl_ecc, dict(rec_ecc, ram=t.RAM_RD_BUF)) == []
    # an error that is not a RAM error names RAM_NONE
    assert model.errlog_mismatch(exp, cpl, dict(rec, ram=t.RAM_RD_BUF)) == ["RAM id 0x0 != 0xf"]
    assert model.errlog_mismatch(exp, cpl, dict(rec, no_job=1))
    assert model.errlog_mismatch(exp, cpl, dict(rec, addr=8))
    # STATE_PARITY logs the bank lane of detail[12:8]
    cpl_par = t.HceCompletion(tag=0xCAFE0001, sq_idx=3, status=t.ST_STATE_PARITY, detail=0x1403)
    rec_par = dict(rec, status=t.ST_STATE_PARITY, ram=t.RAM_STATE_BANK, addr=0x14)
    assert model.errlog_mismatch(exp, cpl_par, rec_par) == []
    assert model.errlog_mismatch(exp, cpl_par, dict(rec_par, addr=0x1403))


def test_config_words_and_reset_values():
    # CFG0..CFG2 as the register map prints them for the two builds
    assert t.CONFIGS["datacenter_rot"].cfg_words() == (0x10400804, 0x04081010, 0x10401000)
    assert t.CONFIGS["secure_boot"].cfg_words() == (0x02040201, 0x04020208, 0x04400200)
    regs = {name: (off, mask, val) for name, off, mask, val in CFG.reset_values()}
    assert regs["ID"] == (0x000, 0xFFFFFFFF, 0x48434531)
    assert regs["CFG3"][2] == 0x3006 and regs["SCRUB_CTRL"] == (0x468, 0xFFFFFFFF, 0x01000000)
    assert regs["Q7.SIZE"] == (0x100 + 7 * 0x40 + 0x10, 0xFFFFFFFF, 0x202)
    assert regs["Q0.CTRL"][2] == 0x100 and regs["Q3.STATUS"][2] == 0x2
    assert regs["KEY_DATA[15]"][0] == 0x53C and regs["CORR_CNT[5]"][0] == 0x434
    assert len([n for n in regs if n.startswith("Q")]) == 8 * 15
    assert regs["ERR_CAUSE_EN"] == (0x050, 0xFFFFFFFF, 0xFF) and regs["FEATURE"][1:] == (7, 7)
    assert regs["Q7.ERR_CNT"] == (0x100 + 7 * 0x40 + 0x38, 0xFFFFFFFF, 0)
    small = {n for n, *_ in t.CONFIGS["secure_boot"].reset_values()}
    assert "Q1.CTRL" in small and "Q2.CTRL" not in small


def test_desc_bus_record_and_log_carry_tag_0():
    """DESC_BUS: the record and its error-log record carry tag 0 with the exact SQ index,
    whatever the descriptor's tag; the descriptor's own tag in the record is an error."""
    _, rd = make_mem()
    model = _setup()
    model.add_err_range(t.HceErrRange(0x80C0, 0x8100, 2))  # SQ slot 3
    d = t.HceDescriptor(alg=t.ALG_CODE["sha256"], src_addr=0x100, src_len=8, flags=3,
                        tag=0xDEADBEEF)
    exp = model.predict(0, 3, d, rd)
    assert exp.status == t.ST_DESC_BUS and exp.record_tag == 0 and exp.tag == 0xDEADBEEF
    model.submit(0, exp)
    good = t.HceCompletion(tag=0, sq_idx=3, status=t.ST_DESC_BUS, phase=1, detail=2)
    e, errs = model.complete(0, good)
    assert e is exp and errs == []
    rec = {"status": t.ST_DESC_BUS, "ram": t.RAM_NONE, "queue": 0, "no_job": 0, "tag": 0,
           "sq_idx": 3, "addr": 2}
    assert model.errlog_mismatch(exp, good, rec) == []
    bad_rec = dict(rec, tag=0xDEADBEEF)
    assert any("tag" in m for m in model.errlog_mismatch(exp, good, bad_rec))
    model.submit(0, exp)
    wrong = t.HceCompletion(tag=0xDEADBEEF, sq_idx=3, status=t.ST_DESC_BUS, phase=1, detail=2)
    _, errs = model.complete(0, wrong)
    assert len(errs) == 1 and errs[0].startswith("tag 0xdeadbeef != 0x00000000")


def test_desc_bus_detail_is_first_error_beat():
    """The detail is the first non-OKAY RRESP of the descriptor's beats, in beat order, not
    the first error range listed; a beat that does not hold the tag still makes the tag 0."""
    _, rd = make_mem()
    model = _setup()   # 128-bit beats: four per descriptor, the tag in beat 0
    slot = 0x8000 + 2 * 64
    model.add_err_range(t.HceErrRange(slot + 48, slot + 64, 2))  # beat 3 SLVERR
    model.add_err_range(t.HceErrRange(slot + 32, slot + 48, 3))  # beat 2 DECERR
    d = t.HceDescriptor(alg=t.ALG_CODE["sha256"], src_addr=0x100, src_len=8, flags=3, tag=5)
    exp = model.predict(0, 2, d, rd)
    assert exp.status == t.ST_DESC_BUS and exp.detail == 3 and exp.record_tag == 0
    assert model.predict(0, 1, d, rd).status == t.ST_OK
    assert model.predict(0, 3, d, rd).status == t.ST_OK
    small = t.HceTlm(t.CONFIGS["secure_boot"])  # 64-bit beats: eight, the tag in beat 1
    small.queues[0].configure(0x8000, 0x9000, 3, 3, halt_policy=False, weight=1)
    small.add_err_range(t.HceErrRange(slot + 56, slot + 64, 3))  # beat 7 only
    exp = small.predict(0, 2, d, rd)
    assert exp.status == t.ST_DESC_BUS and exp.detail == 3 and exp.record_tag == 0


def test_desc_ecc_and_aborted_tag_rules():
    _, rd = make_mem()
    model = _setup(halt=True)
    d = t.HceDescriptor(alg=t.ALG_CODE["sha256"], src_addr=0x100, src_len=8, flags=3,
                        tag=0x1234)
    exp = model.predict(0, 1, d, rd)
    model.expect_desc_ecc(exp, slot=1)
    assert exp.status == t.ST_DESC_ECC and exp.record_tag == 0 and exp.irq and exp.direct
    assert exp.halts and exp.detail == 1 and exp.out_data is None
    model.submit(0, exp)
    cpl = t.HceCompletion(tag=0x1234, sq_idx=1, status=t.ST_DESC_ECC, phase=1, detail=1)
    _, errs = model.complete(0, cpl)
    assert errs == ["tag 0x00001234 != 0x00000000 (untrusted descriptor: tag 0)"]
    rec = {"status": t.ST_DESC_ECC, "ram": 1, "queue": 0, "no_job": 0, "tag": 0, "sq_idx": 1,
           "addr": 1}
    cpl.tag = 0
    assert model.errlog_mismatch(exp, cpl, rec) == []
    assert model.errlog_mismatch(exp, cpl, dict(rec, ram=0)) == ["RAM id 0x0 != 0x1"]
    # ABORTED: tag 0 only for a descriptor that could not be trusted
    model.add_err_range(t.HceErrRange(0x8080, 0x80C0, 3))   # SQ slot 2
    untrusted = model.predict(0, 2, d, rd)
    trusted = model.predict(0, 3, d, rd)
    for e in (untrusted, trusted):
        model.expect_aborted(e)
        assert e.status == t.ST_ABORTED and e.detail == 0 and e.irq
    assert untrusted.record_tag == 0 and trusted.record_tag == 0x1234


# ------------------------------------------------------------------------------------------------
# Sessions and the context store (interfaces specification, "Sessions")
# ------------------------------------------------------------------------------------------------
def _ref_stream(alg, msg, length, n=b"", s=b""):
    """One-shot digest or XOF stream from hashlib / pycryptodome."""
    if alg.startswith("cshake") and (n or s):
        mod = cSHAKE128 if alg == "cshake128" else cSHAKE256
        return mod._new(msg, s, n).read(length)
    if alg in t.XOF_ALGS:
        return hashlib.new("shake_" + alg[-3:], msg).digest(length)
    return hashlib.new(alg, msg).digest()[:length]


def _session_model():
    model = _setup()
    model.sessions_supported = True
    return model


def _part(model, rd, alg, flags, slot, src=0, length=0, out_len=0, aux=0, n_len=0, s_len=0,
          sq_idx=0):
    d = t.HceDescriptor(alg=t.ALG_CODE[alg], flags=flags, ctx_slot=slot, src_addr=src,
                        src_len=length, dst_addr=0xF000, out_len=out_len, aux_addr=aux,
                        aux_len0=n_len, aux_len1=s_len, tag=0x55)
    return model.predict(0, sq_idx, d, rd)


F, L, SQ = t.FLAG_FIRST, t.FLAG_LAST, t.FLAG_SQUEEZE


@pytest.mark.parametrize("alg", list(t.ALG_CODE))
def test_session_chunks_equal_one_shot(alg):
    mem, rd = make_mem(seed=11)
    model = _session_model()
    rng = random.Random(t.ALG_CODE[alg])
    bsz = t.BLOCK_BYTES[alg]
    for trial in range(4):
        cuts = [0, rng.choice((0, 1, bsz - 1, bsz, bsz + 3)), rng.randint(0, 2 * bsz),
                rng.choice((0, bsz * 2 - 5, 9))]
        src = 0x100
        whole = b""
        slot = (trial * 7) % CFG.num_contexts
        n = s = b""
        aux = n_len = s_len = 0
        if alg.startswith("cshake") and trial % 2:
            n_len, s_len, aux = 3, 20, 0x8000
            n, s = bytes(mem[aux:aux + 3]), bytes(mem[aux + 3:aux + 23])
        for i, c in enumerate(cuts):
            last = i == len(cuts) - 1
            flags = (F if i == 0 else 0) | (L if last else 0)
            olen = 0
            if last and alg in t.XOF_ALGS:
                olen = rng.choice((1, 100, 300))
            exp = _part(model, rd, alg, flags, slot, src, c, olen, aux if i == 0 else 0,
                        n_len if i == 0 else 0, s_len if i == 0 else 0)
            whole += bytes(mem[src:src + c])
            src += c + 5
            assert exp.status == t.ST_OK
            if not last:
                assert exp.out_bytes == 0 and exp.out_data == b"" and exp.dst_len == 0
            else:
                want_len = olen or t.DIGEST_BYTES[alg]
                assert exp.out_data == _ref_stream(alg, whole, want_len, n, s)
                assert exp.out_bytes == want_len
                assert exp.msg == whole and exp.xof_skip == 0
        assert model.ctx.slots[slot].valid


def test_session_fixed_last_keeps_previous_context():
    mem, rd = make_mem(seed=3)
    model = _session_model()
    _part(model, rd, "sha512", F, 5, 0x100, 200)
    a = _part(model, rd, "sha512", L, 5, 0x400, 10)
    # the slot still holds the context before the LAST: a second LAST or an update goes on
    # from there
    b = _part(model, rd, "sha512", L, 5, 0x500, 33)
    assert a.out_data == hashlib.sha512(bytes(mem[0x100:0x1C8] + mem[0x400:0x40A])).digest()
    assert b.out_data == hashlib.sha512(bytes(mem[0x100:0x1C8] + mem[0x500:0x521])).digest()
    sl = model.ctx.slots[5]
    assert sl.valid and sl.phase == t.PHASE_ABSORB and sl.msg == bytes(mem[0x100:0x1C8])


@pytest.mark.parametrize("alg", list(t.XOF_ALGS))
def test_squeeze_resume_stream(alg):
    mem, rd = make_mem(seed=4)
    model = _session_model()
    rate = t.BLOCK_BYTES[alg]
    n_len, s_len = (4, 9) if alg.startswith("cshake") else (0, 0)
    n, s = bytes(mem[0x9000:0x9000 + n_len]), bytes(mem[0x9000 + n_len:0x9000 + n_len + s_len])
    _part(model, rd, alg, F, 2, 0x100, 50, aux=0x9000, n_len=n_len, s_len=s_len)
    first = _part(model, rd, alg, L, 2, 0x300, rate + 2, out_len=rate - 1)
    msg = bytes(mem[0x100:0x132] + mem[0x300:0x300 + rate + 2])
    pos = rate - 1
    assert model.ctx.slots[2].sqz_pos == rate - 1
    assert first.out_data == _ref_stream(alg, msg, pos, n, s)
    # squeeze lengths ending inside a block, exactly at its end (sqz_pos = rate, the next
    # squeeze permutes first), one byte and several blocks; squeeze ignores src and last
    for out_len, flags in ((1, SQ), (5, SQ | L), (rate - 5, SQ), (1, SQ), (3 * rate + 7, SQ)):
        e = _part(model, rd, alg, flags, 2, 0x7000, 99, out_len=out_len)
        assert e.status == t.ST_OK and e.xof_skip == pos
        assert e.out_data == _ref_stream(alg, msg, pos + out_len, n, s)[pos:]
        pos += out_len
        assert model.ctx.slots[2].sqz_pos == (pos - 1) % rate + 1
    assert model.ctx.slots[2].sqz_pos in range(1, rate + 1)
    # out_len 0 selects the default length
    e = _part(model, rd, alg, SQ, 2, out_len=0)
    assert e.out_bytes == t.DIGEST_BYTES[alg]
    assert e.out_data == _ref_stream(alg, msg, pos + e.out_bytes, n, s)[pos:]


def test_ctx_invalid_cases():
    mem, rd = make_mem()
    model = _session_model()
    # restore of an empty slot: update, last, squeeze
    for flags in (0, L, SQ):
        e = _part(model, rd, "shake128", flags, 9, 0x100, 10, out_len=4)
        assert e.status == t.ST_CTX_INVALID and e.detail == 9 and e.out_bytes == 0
        assert e.dst_len == 0 and e.out_data is None
    # algorithm mismatch
    _part(model, rd, "sha256", F, 9, 0x100, 10)
    e = _part(model, rd, "sha224", L, 9, 0x100, 10)
    assert e.status == t.ST_CTX_INVALID and e.detail == 9
    # squeeze of an absorb-phase context
    _part(model, rd, "shake256", F, 10, 0x100, 10)
    e = _part(model, rd, "shake256", SQ, 10, out_len=8)
    assert e.status == t.ST_CTX_INVALID and e.detail == 10
    # update and last of a squeeze-phase context
    _part(model, rd, "shake256", L, 10, 0x100, 10, out_len=8)
    assert model.ctx.slots[10].phase == t.PHASE_SQUEEZE
    for flags in (0, L):
        e = _part(model, rd, "shake256", flags, 10, 0x100, 10, out_len=8)
        assert e.status == t.ST_CTX_INVALID and e.detail == 10
    # a CTX_INVALID part changes nothing: the squeeze goes on
    e = _part(model, rd, "shake256", SQ, 10, out_len=8)
    assert e.status == t.ST_OK and e.xof_skip == 8
    # a new FIRST starts a fresh session on a slot in the squeeze phase
    e = _part(model, rd, "sha3_256", F, 10, 0x100, 10)
    assert e.status == t.ST_OK and model.ctx.slots[10].alg == "sha3_256"


def test_ctx_halt_policy_and_errlog_ram():
    mem, rd = make_mem()
    model = _setup(halt=True)
    model.sessions_supported = True
    e = _part(model, rd, "sha256", L, 1, 0x100, 10)
    assert e.status == t.ST_CTX_INVALID and e.halts
    assert t.HceTlm.ERRLOG_RAM[t.ST_CTX_ECC] == t.RAM_CTX


def test_ctx_ecc_double_and_single():
    mem, rd = make_mem()
    model = _session_model()
    _part(model, rd, "sha3_512", F, 3, 0x100, 100)
    _part(model, rd, "sha3_512", F, 4, 0x200, 100)
    assert model.ctx.valid_bits() == (1 << 3) | (1 << 4)
    model.ctx.flip(3, double=True)
    e = _part(model, rd, "sha3_512", 0, 3, 0x300, 10)
    assert e.status == t.ST_CTX_ECC and e.detail == 3 and e.out_bytes == 0
    assert model.ctx.valid_bits() == 1 << 4 and model.ctx.uncorrectable == 1
    e = _part(model, rd, "sha3_512", L, 3, 0x300, 10)
    assert e.status == t.ST_CTX_INVALID
    # single flip: corrected and counted once, the digest is right
    model.ctx.flip(4, double=False)
    e = _part(model, rd, "sha3_512", 0, 4, 0x300, 10)
    assert e.status == t.ST_OK and model.ctx.corrected == 1
    e = _part(model, rd, "sha3_512", L, 4, 0x400, 10)
    assert e.out_data == hashlib.sha3_512(bytes(mem[0x200:0x264] + mem[0x300:0x30A] +
                                                mem[0x400:0x40A])).digest()
    assert model.ctx.corrected == 1
    # software invalidation and reset
    model.ctx.invalidate(4)
    assert model.ctx.valid_bits() == 0
    _part(model, rd, "sha256", F, 0, 0x100, 1)
    model.reset()
    assert model.ctx.valid_bits() == 0


def test_session_descriptor_checks():
    mem, rd = make_mem()
    model = _session_model()
    # context slot beyond NUM_CONTEXTS for a session part; not checked for a one-shot job
    e = _part(model, rd, "sha256", F, CFG.num_contexts, 0x100, 4)
    assert e.status == t.ST_DESC_INVALID and e.detail == 9
    e = _part(model, rd, "sha256", F | L, CFG.num_contexts, 0x100, 4)
    assert e.status == t.ST_OK
    # squeeze with first, squeeze of a fixed-output algorithm
    e = _part(model, rd, "shake128", F | SQ, 0)
    assert e.status == t.ST_DESC_INVALID and e.detail == 8
    e = _part(model, rd, "sha3_256", SQ, 0)
    assert e.status == t.ST_DESC_INVALID and e.detail == 8
    # without session support every part is UNSUPPORTED
    plain = _setup()
    e = _part(plain, rd, "sha256", F, 0, 0x100, 4)
    assert e.status == t.ST_UNSUPPORTED


def test_session_bus_error_keeps_slot():
    """A part killed by a source-read error saves nothing: the slot keeps the first part's
    context, so the last part's digest covers the first and the last part only."""
    mem, rd = make_mem()
    model = _session_model()
    _part(model, rd, "sha256", F, 6, 0x100, 10)
    model.add_err_range(t.HceErrRange(0x2000, 0x2040, 2))
    e = _part(model, rd, "sha256", 0, 6, 0x2000, 10)
    assert e.status == t.ST_DATA_BUS
    e = _part(model, rd, "sha256", L, 6, 0x100, 10)
    assert e.status == t.ST_OK
    assert e.out_data == hashlib.sha256(bytes(rd(0x100, 10)) * 2).digest()


# ------------------------------------------------------------------------------------------------
# CHAIN and TREE (unit interfaces, "Chain, tree, key and MAC channels": Descriptor rules)
# ------------------------------------------------------------------------------------------------
def _cts_model(halt=False):
    model = _setup(halt=halt)
    model.sessions_supported = True
    model.unsupported_ops = (t.OP_HMAC, t.OP_KMAC)
    return model


def _midstate(model, rd, alg, slot, src, blocks):
    """A HASH part with first set and last clear over a prefix of whole blocks."""
    e = _part(model, rd, alg, F, slot, src, blocks * t.BLOCK_BYTES[alg])
    assert e.status == t.ST_OK
    return bytes(rd(src, blocks * t.BLOCK_BYTES[alg]))


def _chain_desc(alg, slot, aux, tl, cp, out_len=0, dst=0xF000):
    return t.HceDescriptor(op=t.OP_CHAIN, alg=t.ALG_CODE[alg], ctx_slot=slot, aux_addr=aux,
                           aux_len0=tl, dst_addr=dst, out_len=out_len, tag=0x77,
                           params=cp.pack())


def _tree_desc(alg, slot, aux, tl, src, tp, out_len=0, dst=0xF000):
    return t.HceDescriptor(op=t.OP_TREE, alg=t.ALG_CODE[alg], ctx_slot=slot, aux_addr=aux,
                           aux_len0=tl, src_addr=src, src_len=tp.leaf_count * tp.node_len,
                           dst_addr=dst, out_len=out_len, tag=0x78, params=tp.pack())


def test_cts_params_byte_layout():
    cp = t.HceChainParams(steps=255, ctr_off0=1, ctr_off1=2, ctr_width=3, fb_off=4, fb_len=5,
                          ctr_start=0x0A0B0C0D)
    b = cp.pack()
    assert b == bytes([255, 1, 2, 3, 4, 5, 0, 0, 0x0D, 0x0C, 0x0B, 0x0A, 0, 0, 0, 0])
    assert t.HceChainParams.unpack(b) == cp
    tp = t.HceTreeParams(leaf_count=4096, child_off=7, height_off=8, index_off=9, node_len=24,
                         stack_limit=3, scratch_addr=0x1234_5678_9AC0)
    b = tp.pack()
    assert b[:8] == bytes([0x00, 0x10, 0, 7, 8, 9, 24, 3])
    assert b[8:] == (0x1234_5678_9AC0).to_bytes(8, "little")
    assert t.HceTreeParams.unpack(b) == tp


def test_chain_prediction_step_by_step():
    mem, rd = make_mem(seed=21)
    model = _cts_model()
    rng = random.Random(21)
    for k, (alg, blocks) in enumerate((("sha256", 0), ("sha256", 2), ("sha512", 1),
                                       ("shake256", 2), ("sha3_384", 1), ("sha224", 1))):
        prefix = _midstate(model, rd, alg, k, 0x1000 * (k + 1), blocks)
        tl = t.cts_template_max(t.OP_CHAIN, alg)
        dlen = t.DIGEST_BYTES[alg]
        cp = t.HceChainParams(steps=rng.choice((1, 2, 17)), ctr_off0=tl - 4, ctr_off1=0,
                              ctr_width=rng.randint(1, 4), fb_off=1, fb_len=dlen - 1,
                              ctr_start=rng.randrange(1 << 32))
        out_len = 100 if alg == "shake256" else 0
        e = model.predict(0, k, _chain_desc(alg, k, 0x9000, tl, cp, out_len), rd)
        assert e.status == t.ST_OK, t.STATUS_NAME[e.status]
        assert e.out_bytes == (out_len or dlen) and e.dst_len == e.out_bytes
        assert len(e.hash_steps) == cp.steps
        tmpl = bytes(rd(0x9000, tl))
        prev = None
        for i, (msg, n, value) in enumerate(e.hash_steps):
            want = bytearray(tmpl)
            if i:
                want[1:dlen] = prev
            ctr = ((cp.ctr_start + i) % (1 << (8 * cp.ctr_width))).to_bytes(cp.ctr_width, "big")
            want[tl - 4:tl - 4 + cp.ctr_width] = ctr
            want[0:cp.ctr_width] = ctr
            assert msg == prefix + bytes(want)
            assert value == _ref_stream(alg, msg, n)
            prev = value[:dlen - 1]
        assert e.out_data == e.hash_steps[-1][2]
        # a CHAIN job saves nothing: the midstate serves the next job unchanged
        assert model.ctx.slots[k].msg == prefix


def test_tree_prediction_root_and_spill_plan():
    mem, rd = make_mem(seed=22)
    model = _cts_model()
    prefix = _midstate(model, rd, "sha256", 5, 0x100, 1)
    tp = t.HceTreeParams(leaf_count=33, child_off=3, height_off=0, index_off=68, node_len=32,
                         scratch_addr=0xC000)
    e = model.predict(0, 1, _tree_desc("sha256", 5, 0x9000, 72, 0x2000, tp), rd)
    assert e.status == t.ST_OK and e.out_bytes == 32 and e.dst_len == 32
    leaves = [bytes(rd(0x2000 + 32 * j, 32)) for j in range(33)]
    tmpl = bytes(rd(0x9000, 72))
    assert e.out_data == t._hash_model.tree("sha256", prefix, tmpl, leaves, 3, 0, 68, 32)
    assert len(e.hash_steps) == 32
    assert all(v == hashlib.sha256(msg).digest() for msg, _n, v in e.hash_steps)
    # 33 leaves: at most 6 live entries (leaf 31 pushed onto heights 4..0)
    assert e.scratch == (0xC000, 0xC000 + 64 * 6) and e.spill_must == 0
    # the limit: smallest non-zero of stack_limit, EREG_TREE_LIMIT and the stack, at least 2
    assert t.tree_onchip_limit(0, 0, 64) == 64
    assert t.tree_onchip_limit(5, 3, 64) == 3
    assert t.tree_onchip_limit(1, 0, 64) == 2
    assert t.tree_onchip_limit(0, 9, 64) == 9
    assert t.tree_spill_plan(4096, 2) == (13, 11)
    assert t.tree_spill_plan(3, 2) == (2, 0)
    tp.stack_limit = 2
    e = model.predict(0, 2, _tree_desc("sha256", 5, 0x9000, 72, 0x2000, tp), rd)
    assert e.spill_must == 4 and e.status == t.ST_OK
    # one leaf: the leaf itself, no hash
    tp1 = t.HceTreeParams(leaf_count=1, child_off=0, node_len=16, scratch_addr=0xC000)
    e = model.predict(0, 3, _tree_desc("sha256", 5, 0x9000, 32, 0x2000, tp1, out_len=16), rd)
    assert e.status == t.ST_OK and e.out_data == bytes(rd(0x2000, 16)) and e.hash_steps == []


def test_tree_spill_bus_errors():
    mem, rd = make_mem(seed=23)
    model = _cts_model()
    _midstate(model, rd, "sha512", 0, 0x100, 0)
    tp = t.HceTreeParams(leaf_count=64, child_off=0, node_len=64, stack_limit=2,
                         scratch_addr=0xC000)
    d = _tree_desc("sha512", 0, 0x9000, 140, 0x2000, tp)
    # the bottom entry (depth 0) is spilled for sure: an error on its write is WRITE_BUS ...
    rng_w = t.HceErrRange(0xC000, 0xC040, 2, on_read=False, on_write=True)
    model.add_err_range(rng_w)
    e = model.predict(0, 1, d, rd)
    assert e.status == t.ST_WRITE_BUS and e.out_bytes is None
    model.clear_err_ranges()
    # ... and on its read back DATA_BUS, no output
    model.add_err_range(t.HceErrRange(0xC000, 0xC040, 3, on_read=True, on_write=False))
    e = model.predict(0, 2, d, rd)
    assert e.status == t.ST_DATA_BUS and e.out_bytes == 0 and e.dst_len == 0
    model.clear_err_ranges()
    # a depth that may or may not spill (limit 2 of 7 live entries: depths 0..4 spill for
    # sure; an error above them is accepted, not required)
    model.add_err_range(t.HceErrRange(0xC000 + 64 * 4, 0xC000 + 64 * 5, 2, True, True))
    e = model.predict(0, 3, d, rd)
    assert e.status == t.ST_WRITE_BUS
    model.clear_err_ranges()
    tp.stack_limit = 4
    d = _tree_desc("sha512", 0, 0x9000, 140, 0x2000, tp)
    model.add_err_range(t.HceErrRange(0xC000 + 64 * 4, 0xC000 + 64 * 5, 2, True, True))
    e = model.predict(0, 4, d, rd)
    assert e.status == t.ST_OK and set(e.alt_status) == {t.ST_DATA_BUS, t.ST_WRITE_BUS}
    model.clear_err_ranges()
    # leaf and template reads
    model.add_err_range(t.HceErrRange(0x2000 + 64 * 10, 0x2000 + 64 * 11, 2, True, False))
    assert model.predict(0, 5, d, rd).status == t.ST_DATA_BUS
    model.clear_err_ranges()
    model.add_err_range(t.HceErrRange(0x9000, 0x9010, 2, True, False))
    assert model.predict(0, 6, d, rd).status == t.ST_DATA_BUS
    model.clear_err_ranges()
    model.add_err_range(t.HceErrRange(0xF000, 0xF040, 2, False, True))
    assert model.predict(0, 7, d, rd).status == t.ST_WRITE_BUS


def test_cts_midstate_ctx_invalid_and_ecc():
    mem, rd = make_mem(seed=24)
    model = _cts_model()
    tl = 40
    cp = t.HceChainParams(steps=3, ctr_off0=0, ctr_width=4, fb_off=4, fb_len=32)
    tp = t.HceTreeParams(leaf_count=4, child_off=0, node_len=16, scratch_addr=0xC000)
    # empty slot
    for d in (_chain_desc("sha256", 7, 0x9000, tl, cp),
              _tree_desc("sha256", 7, 0x9000, tl, 0x2000, tp)):
        e = model.predict(0, 0, d, rd)
        assert e.status == t.ST_CTX_INVALID and e.detail == 7 and e.out_bytes == 0
        assert e.dst_len == 0 and e.out_data is None
    # a one-leaf TREE reads no context: no midstate check, the leaf is the root
    tp1 = t.HceTreeParams(leaf_count=1, child_off=0, node_len=16, scratch_addr=0xC000)
    e = model.predict(0, 0, _tree_desc("sha256", 7, 0x9000, tl, 0x2000, tp1, out_len=16), rd)
    assert e.status == t.ST_OK and e.out_data == bytes(rd(0x2000, 16))
    # partial-block prefix (part_bytes not 0)
    _part(model, rd, "sha256", F, 7, 0x100, 65)
    assert model.predict(0, 0, _chain_desc("sha256", 7, 0x9000, tl, cp), rd).status == \
        t.ST_CTX_INVALID
    # wrong algorithm, and a finished (squeeze-phase) context
    _midstate(model, rd, "sha512", 8, 0x100, 1)
    assert model.predict(0, 0, _chain_desc("sha256", 8, 0x9000, tl, cp), rd).status == \
        t.ST_CTX_INVALID
    _part(model, rd, "shake256", F, 9, 0x100, 136)
    _part(model, rd, "shake256", L, 9, 0x100, 0, out_len=4)
    assert model.predict(0, 0, _chain_desc("shake256", 9, 0x9000, tl, cp), rd).status == \
        t.ST_CTX_INVALID
    # a double-bit word: CTX_ECC, slot invalidated; a single bit: corrected, counted
    _midstate(model, rd, "sha256", 10, 0x100, 1)
    model.ctx.flip(10, double=True)
    e = model.predict(0, 0, _chain_desc("sha256", 10, 0x9000, tl, cp), rd)
    assert e.status == t.ST_CTX_ECC and e.detail == 10 and not model.ctx.slots[10].valid
    _midstate(model, rd, "sha256", 11, 0x100, 1)
    model.ctx.flip(11, double=False)
    e = model.predict(0, 0, _chain_desc("sha256", 11, 0x9000, tl, cp), rd)
    assert e.status == t.ST_OK and model.ctx.corrected == 1


def _cts_ok_desc(op):
    cp = t.HceChainParams(steps=2, ctr_off0=0, ctr_off1=0xFF, ctr_width=4, fb_off=4,
                          fb_len=32)
    tp = t.HceTreeParams(leaf_count=8, child_off=0, height_off=64, index_off=65, node_len=32,
                         scratch_addr=0x1000)
    if op == t.OP_CHAIN:
        return _chain_desc("sha256", 0, 0x9000, 40, cp)
    return _tree_desc("sha256", 0, 0x9000, 69, 0x2000, tp)


def _with(d, **kw):
    d = t.HceDescriptor.unpack(d.pack())
    for k, v in kw.items():
        setattr(d, k, v)
    return d


def _with_params(d, cls, **kw):
    p = cls.unpack(d.params)
    for k, v in kw.items():
        setattr(p, k, v)
    return _with(d, params=p.pack())


@pytest.mark.parametrize("change,why", [
    ({"steps": 0}, "steps"), ({"ctr_width": 0}, "width"), ({"ctr_width": 5}, "width"),
    ({"ctr_off0": 37}, "counter 0"), ({"ctr_off1": 37}, "counter 1"), ({"fb_len": 0}, "fb_len"),
    ({"fb_len": 33}, "fb_len"), ({"fb_off": 9}, "feedback"), ({"rsvd": 1}, "reserved"),
    ({"rsvd_hi": 1 << 31}, "reserved"),
])
def test_chain_decode_rules(change, why):
    model = _cts_model()
    d = _with_params(_cts_ok_desc(t.OP_CHAIN), t.HceChainParams, **change)
    assert [c for c, _ in model.invalid_checks(d)] == [t.HceTlm.DETAIL_OP_PARAMS]
    assert any(why in r for r in t.cts_param_failures(d))


@pytest.mark.parametrize("change,why", [
    ({"leaf_count": 0}, "leaf count"), ({"leaf_count": 4097}, "leaf count"),
    ({"node_len": 0}, "node_len"), ({"node_len": 33}, "node_len"),
    ({"child_off": 6}, "children"), ({"height_off": 69}, "height"),
    ({"index_off": 66}, "index"), ({"scratch_addr": 0x1020}, "scratch"),
    ({"scratch_addr": 1 << 48}, "scratch"), ({"rsvd": 1}, "reserved"),
])
def test_tree_decode_rules(change, why):
    model = _cts_model()
    d = _with_params(_cts_ok_desc(t.OP_TREE), t.HceTreeParams, **change)
    p = t.HceTreeParams.unpack(d.params)
    d.src_len = p.leaf_count * p.node_len   # keep the source rule out of the way
    assert [c for c, _ in model.invalid_checks(d)] == [t.HceTlm.DETAIL_OP_PARAMS]
    assert any(why in r for r in t.cts_param_failures(d))


def test_cts_decode_template_and_lengths():
    model = _cts_model()
    assert model.invalid_checks(_cts_ok_desc(t.OP_CHAIN)) == []
    assert model.invalid_checks(_cts_ok_desc(t.OP_TREE)) == []
    limits = {"sha224": (55, 119), "sha256": (55, 119), "sha384": (111, 239),
              "sha512": (111, 239), "sha512_224": (111, 239), "sha512_256": (111, 239),
              "sha3_224": (143, 143), "sha3_256": (135, 135), "sha3_384": (103, 103),
              "sha3_512": (71, 71), "shake128": (167, 167), "shake256": (135, 135)}
    for alg, (chain_max, tree_max) in limits.items():
        assert t.cts_template_max(t.OP_CHAIN, alg) == chain_max
        assert t.cts_template_max(t.OP_TREE, alg) == tree_max
        c = _with(_cts_ok_desc(t.OP_CHAIN), alg=t.ALG_CODE[alg], aux_len0=chain_max)
        c = _with_params(c, t.HceChainParams, fb_len=min(32, t.DIGEST_BYTES[alg]))
        assert model.invalid_checks(c) == [], alg
        c.aux_len0 = chain_max + 1
        assert [x for x, _ in model.invalid_checks(c)] == [14], alg
        tr = _with(_cts_ok_desc(t.OP_TREE), alg=t.ALG_CODE[alg], aux_len0=tree_max)
        tr = _with_params(tr, t.HceTreeParams, node_len=16, height_off=0xFF, index_off=0xFF)
        tr.src_len = 8 * 16
        assert model.invalid_checks(tr) == [], alg
        tr.aux_len0 = tree_max + 1
        assert [x for x, _ in model.invalid_checks(tr)] == [14], alg
    chain_ok, tree_ok = _cts_ok_desc(t.OP_CHAIN), _cts_ok_desc(t.OP_TREE)
    for bad in (_with(chain_ok, aux_len0=0), _with(chain_ok, aux_len1=1),
                _with(chain_ok, src_len=1), _with(tree_ok, src_len=255),
                _with(tree_ok, aux_len1=2), _with(tree_ok, out_len=16)):
        assert [x for x, _ in model.invalid_checks(bad)] == [14], bad
    # out_len: TREE 0 or node_len; CHAIN at most the digest (the fixed-output rule, detail 11)
    assert model.invalid_checks(_with(tree_ok, out_len=32)) == []
    assert [x for x, _ in model.invalid_checks(_with(chain_ok, out_len=33))] == [11]
    shake = _with(chain_ok, alg=t.ALG_CODE["shake256"], out_len=5000)
    assert model.invalid_checks(shake) == []
    # flags one-shot, context slot in range, no cSHAKE
    assert [x for x, _ in model.invalid_checks(_with(tree_ok, flags=F))] == [8]
    assert [x for x, _ in model.invalid_checks(_with(chain_ok, flags=F | L | SQ))] == [8]
    assert [x for x, _ in model.invalid_checks(_with(chain_ok, ctx_slot=64))] == [9]
    assert [x for x, _ in model.invalid_checks(_with(tree_ok,
                                                     alg=t.ALG_CODE["cshake128"]))] == [7]
    # a descriptor that fails decode is DESC_INVALID with detail 14, no read issued
    mem, rd = make_mem()
    e = model.predict(0, 0, _with(tree_ok, src_len=1), rd)
    assert e.status == t.ST_DESC_INVALID and e.detail == 14 and e.direct and e.irq


def test_cts_unsupported_without_the_feature():
    mem, rd = make_mem()
    model = _setup()
    for op in (t.OP_CHAIN, t.OP_TREE):
        assert model.predict(0, 0, _cts_ok_desc(op), rd).status == t.ST_UNSUPPORTED


@pytest.mark.parametrize("op", (t.OP_CHAIN, t.OP_TREE))
def test_cts_decode_two_readings_agree(op):
    """The model's decode (invalid_checks, detail 14) and the rule list of cts_param_failures,
    two readings of the same contract text, agree on random mutations of valid descriptors."""
    model = _cts_model()
    rng = random.Random(op)
    fields = ("aux_len0", "aux_len1", "src_len", "out_len")
    for _ in range(3000):
        alg = rng.choice([a for a in t.ALG_CODE if not a.startswith("cshake")])
        d = _with(_cts_ok_desc(op), alg=t.ALG_CODE[alg])
        p = bytearray(d.params)
        for _k in range(rng.randint(1, 2)):
            if rng.random() < 0.6:
                i = rng.randrange(16)
                p[i] = rng.choice((0, 1, 0xFF, rng.randrange(256), p[i] + 1 & 0xFF,
                                   p[i] - 1 & 0xFF))
            else:
                f = rng.choice(fields)
                setattr(d, f, max(0, getattr(d, f) + rng.choice((-1, 1, -8, 8, 64, 200))))
        d.params = bytes(p)
        codes = [c for c, _ in model.invalid_checks(d)]
        fails = t.cts_param_failures(d)
        assert (t.HceTlm.DETAIL_OP_PARAMS in codes) == bool(fails) or \
            (t.HceTlm.DETAIL_OUT_LEN in codes and fails == ["out_len not 0 or node_len"]), \
            (d, codes, fails)
