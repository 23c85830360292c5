"""Queue-control stimulus of the Abacus-HCE top-level tests (abort, disable): a sequence of
jobs of mixed lengths on one queue (short, a few blocks, several KiB, long XOF outputs), so
that at any point some jobs of the queue run in the engine, some wait in the prefetch buffer
and some are still in the SQ; and the software steps those tests share (freezing launches,
reading a stable SQ head, mapping SQ indices to submission order, draining the error log)."""

from __future__ import annotations

import random

import hce_tlm as tlm
from hce_seq_bulk import make_item
from hce_seq_jobs import HceSeqJobs
from hce_timing import aclk_cycles

MIX_ALGS = ("sha256", "sha512", "sha3_256", "sha3_512", "shake128", "shake256", "sha384",
            "cshake256")


def mixed_item(rng: random.Random, q: int, max_len: int = 8192):
    kind = rng.random()
    if kind < 0.35:
        length = rng.randint(0, min(200, max_len))
    elif kind < 0.7:
        length = rng.randint(min(200, max_len), min(2000, max_len))
    else:
        length = rng.randint(min(2000, max_len), max_len)
    it = make_item(rng, q, rng.choice(MIX_ALGS), length)
    if it.alg in tlm.XOF_ALGS and rng.random() < 0.3:
        it.out_len = rng.randint(600, 1100)   # several squeeze blocks: a long output phase
    return it


class HceSeqQctl(HceSeqJobs):
    """count jobs of mixed lengths on one queue."""

    def __init__(self, name="hce_seq_qctl", queue=0, count=8, max_len=8192, rng=None):
        super().__init__(name, rng=rng)
        self.queue = queue
        self.count = count
        self.max_len = max_len

    def build_items(self):
        self.items = [mixed_item(self.rng, self.queue, self.max_len) for _ in range(self.count)]


def abs_pos(exp) -> int:
    """Submission position of a job on its queue (0 for the first descriptor of the rings)."""
    return exp.doorbell_abs - 1


def head_abs(head: int, tail_abs: int, sq_size: int) -> int:
    """Absolute position of an SQ_HEAD reading, with tail_abs descriptors announced (at most
    sq_size - 1 of them outstanding)."""
    return tail_abs - ((tail_abs - head) % sq_size)


def item_done(env, item) -> bool:
    """The item's record was popped and checked (its expectation left the model)."""
    qm = env.model.queues[item.queue]
    return item.expect is not None and qm.outstanding.get(item.sq_idx) is not item.expect


async def wait_until(env, cond, limit: int, step: int = 16) -> bool:
    waited = 0
    while not cond():
        if waited >= limit:
            return False
        await aclk_cycles(env.dut.aclk, step)
        waited += step
    return True


async def wait_doorbells(env, q: int, limit: int = 20_000) -> bool:
    """Every item handed to the driver for q is in the SQ and announced by a doorbell whose
    CSR write has completed (the driver counts a doorbell before its write)."""
    drv = env.driver
    sw = drv.qs[q]
    ok = await wait_until(env, lambda: not sw.backlog and not sw.in_submit and
                          sw.doorbell_written_abs == sw.sq_tail_abs, limit)
    for _ in range(100):
        if env.csr.master.idle():
            break
        await aclk_cycles(env.dut.aclk, 4)
    return ok


async def stable_head(env, q: int, step: int = 64, limit: int = 200):
    """SQ_HEAD once it reads the same three times step cycles apart (launches frozen)."""
    prev = None
    same = 0
    for _ in range(limit):
        h = await env.csr.qread(q, tlm.QREG_SQ_HEAD)
        if h == prev:
            same += 1
            if same >= 2:
                return h
        else:
            same = 0
        prev = h
        await aclk_cycles(env.dut.aclk, step)
    env.sb.error(f"q{q}: SQ_HEAD did not settle within {step * limit} cycles with the engine "
                 f"disabled (last {prev})")
    return prev


async def wait_no_inflight(env, q: int, limit: int = 40_000):
    """QREG_STATUS of q once it shows no job in flight (None on time-out, reported)."""
    st = 0
    for _ in range(limit // 32):
        st = await env.csr.qread(q, tlm.QREG_STATUS)
        if not (st >> 8) & 0xFF:
            return st
        await aclk_cycles(env.dut.aclk, 32)
    env.sb.error(f"q{q}: jobs still in flight {limit} cycles on (QREG_STATUS 0x{st:08x})")
    return None


# The completion writer's effects of a record's BRESP are single-cycle pulses one cycle after
# the handshake (write DMA page, On the record's BRESP), and the RAS block writes the record
# into the log in the cycle it arrives (CSR page, RAS block): the log holds it two aclk edges
# after the handshake. The error cause is registered one cycle after that, INTR_RAW is set with
# it and irq_err_o is registered from INTR_RAW: four edges after the handshake in all.
RECORD_LOGGED_EDGES = 2
ERR_IRQ_EDGES = 4


async def wait_records_logged(env, what: str, edges: int = RECORD_LOGGED_EDGES,
                              limit: int = 40_000) -> bool:
    """Wait until the engine has taken the B of every write burst that the memory accepted
    before this call (every completion record software has popped is among them), then the
    given aclk edges. Software takes a record as soon as it is in memory, before its BRESP;
    the job's error-log record is written only at that BRESP (registers page, Error log; write
    DMA page), and a B may wait in the port mux's hold register while the completion writer's
    error register is full, so the wait is for the handshake itself. Needs the memory's B
    tracking (HceAxiMem.start_b_tracking); a time-out is reported as an error."""
    mem = env.mem_agent.mem
    upto = mem.wr_bursts
    owed = mem.unanswered(upto)
    waited = 0
    while not mem.writes_answered(upto):
        if waited >= limit:
            env.sb.error(f"{what}: the write responses of {mem.unanswered(upto)} accepted "
                         f"writes not taken by the engine {limit} cycles on; the error log is "
                         f"read anyway")
            return False
        await aclk_cycles(env.dut.aclk, 1)
        waited += 1
    env.logger.info("%s: %d write responses owed at the drain, all taken %d aclk cycles on",
                    what, owed, waited)
    await aclk_cycles(env.dut.aclk, edges)
    return True


async def drain_error_log(env, first: int, what: str):
    """Pop every error-log record; each must match one of the non-OK completions popped since
    index first of the scoreboard's list, and each of those must have one record (no overflow
    is expected: the caller drains before 16 records can pile up). The log is read once the
    BRESP of every record written so far has been taken (wait_records_logged)."""
    sb = env.sb
    await wait_records_logged(env, what)
    errs = list(sb.error_completions[first:])
    st = await env.csr.read(tlm.REG_ERRLOG_STATUS)
    entries = st & 0xFF
    if (st >> 8) & 1:
        sb.error(f"{what}: error log overflowed (ERRLOG_STATUS 0x{st:08x}, {len(errs)} error "
                 f"completions since the last drain)")
    elif entries != len(errs):
        sb.error(f"{what}: error log holds {entries} records for {len(errs)} error completions")
    for _ in range(entries):
        d0 = await env.csr.read(tlm.REG_ERRLOG_DATA0)
        d1 = await env.csr.read(tlm.REG_ERRLOG_DATA1)
        d2 = await env.csr.read(tlm.REG_ERRLOG_DATA2)
        await env.csr.write(tlm.REG_ERRLOG_POP, 1)
        rec = tlm.HceTlm.errlog_fields(d0, d1, d2)
        match = None
        for k, (exp, cpl) in enumerate(errs):
            if exp.queue == rec["queue"] and exp.sq_idx == rec["sq_idx"] and \
                    cpl.status == rec["status"] and cpl.tag == rec["tag"]:
                match = k
                break
        if match is None:
            sb.error(f"{what}: error-log record {rec} matches no error completion")
            continue
        exp, cpl = errs.pop(match)
        for e in env.model.errlog_mismatch(exp, cpl, rec):
            sb.error(f"{what}: error-log record of {exp.describe()}: {e}")
    if not (st >> 8) & 1:
        for exp, cpl in errs:
            sb.error(f"{what}: no error-log record for {exp.describe()} [{cpl}]")
    else:
        # Any write of ERRLOG_POP removes the head record: the overflow flag is cleared only
        # once every record has been popped, so that this write removes none.
        await env.csr.write(tlm.REG_ERRLOG_POP, 1 << 8)
    return len(sb.error_completions)
