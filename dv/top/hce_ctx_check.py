"""Register checks shared by the session and context-store tests: the context valid bits
(REG_CTX_VALID_LO/HI against the model's context store), the RAM_CTX event counter and the
error log (one record per non-OK completion, matched field by field)."""

from __future__ import annotations

from typing import List, Tuple

import hce_tlm as tlm
from hce_timing import aclk_cycles


async def read_ctx_valid(env) -> int:
    lo = await env.csr.read(tlm.REG_CTX_VALID_LO)
    hi = await env.csr.read(tlm.REG_CTX_VALID_HI) if env.cfg.num_contexts > 32 else 0
    return lo | (hi << 32)


async def check_ctx_valid(env, where: str) -> int:
    """REG_CTX_VALID_* must equal the model's valid bits; bits at or above NUM_CONTEXTS 0."""
    got = await read_ctx_valid(env)
    want = env.model.ctx.valid_bits()
    if got != want:
        env.sb.error(f"{where}: REG_CTX_VALID 0x{got:016x}, model 0x{want:016x} (differs in "
                     f"0x{got ^ want:016x})")
    return got


async def read_ctx_counts(env) -> Tuple[int, int]:
    """(corrected, uncorrectable) of CORR_CNT[RAM_CTX] (read only; a write clears it)."""
    v = await env.csr.read(tlm.REG_CORR_CNT_BASE + 4 * tlm.RAM_CTX)
    return v & 0xFFFF, v >> 16


async def settle_writes(env, where: str, limit: int = 20_000) -> None:
    """Wait until the memory has sent every write response, then 50 cycles. Software pops a
    completion record as soon as it is in memory (its phase bit), but the completion writer
    writes the job's error-log record on that record's BRESP (completion writer page, the
    BRESP effects), so a drain that starts right after the pop can come before the record.
    The 50 cycles cover the B channel's queue and hold register; the record is logged one
    cycle after its BRESP is taken."""
    mem = env.mem_agent.mem
    for _ in range(limit // 16):
        if not mem.pending_b:
            break
        await aclk_cycles(env.dut.aclk, 16)
    else:
        env.sb.error(f"{where}: write responses still pending {limit} cycles on; the error log "
                     f"is read anyway")
    await aclk_cycles(env.dut.aclk, 50)


async def check_error_log(env, errs: List[tuple], where: str) -> None:
    """Pop every error-log record and match it to the non-OK completions errs
    ([(expectation, record)]); each must have exactly one record with its status, queue, SQ
    index, tag, RAM id and detail. On overflow only the records present are matched."""
    sb = env.sb
    await settle_writes(env, where)
    st = await env.csr.read(tlm.REG_ERRLOG_STATUS)
    entries, overflow = st & 0xFF, (st >> 8) & 1
    if not overflow and entries != len(errs):
        sb.error(f"{where}: error log holds {entries} records for {len(errs)} error "
                 f"completions")
    unmatched = list(errs)
    for _ in range(entries):
        d0 = await env.csr.read(tlm.REG_ERRLOG_DATA0)
        d1 = await env.csr.read(tlm.REG_ERRLOG_DATA1)
        d2 = await env.csr.read(tlm.REG_ERRLOG_DATA2)
        await env.csr.write(tlm.REG_ERRLOG_POP, 1)
        rec = tlm.HceTlm.errlog_fields(d0, d1, d2)
        match = None
        for k, (exp, cpl) in enumerate(unmatched):
            if exp.queue == rec["queue"] and exp.sq_idx == rec["sq_idx"] and \
                    cpl.status == rec["status"] and cpl.tag == rec["tag"]:
                match = k
                break
        if match is None:
            sb.error(f"{where}: error-log record {rec} matches no error completion")
            continue
        exp, cpl = unmatched.pop(match)
        for e in env.model.errlog_mismatch(exp, cpl, rec):
            sb.error(f"{where}: error-log record of {exp.describe()}: {e}")
    if not overflow:
        for exp, cpl in unmatched:
            sb.error(f"{where}: no error-log record for {exp.describe()} [{cpl}]")
    else:
        await env.csr.write(tlm.REG_ERRLOG_POP, 1 << 8)
    st = await env.csr.read(tlm.REG_ERRLOG_STATUS)
    if st & 0xFF:
        sb.error(f"{where}: error log not empty after popping every record (0x{st:08x})")


async def require_sessions(env) -> None:
    """The session tests run on a build with multi-part sessions: FEATURE bit 7 must be set
    (the test goes on, so that every part's status is reported as well)."""
    feat = await env.csr.read(tlm.REG_FEATURE)
    if not (feat >> tlm.FEAT_SESSIONS) & 1:
        env.sb.error(f"FEATURE 0x{feat:08x}: bit {tlm.FEAT_SESSIONS} (multi-part sessions) "
                     f"clear, the build has no context store")
    env.model.sessions_supported = True
