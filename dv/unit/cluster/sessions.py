"""Session parts for the cluster tests: a message split into chunks becomes a FIRST part, update
parts and a LAST part (then, for an XOF, SQUEEZE parts), each a ClusterJob that waits for the
STATUS of the part before it. Expected values: the whole message through the reference model
and hashlib / pycryptodome (they must agree); an XOF's LAST and SQUEEZE parts are consecutive
slices of one output stream. Also the checks of the context traffic of a finished part, from
the store's request log (interface contract)."""

import hce_hash_model as model
from cluster_job import ClusterJob
from hce_codes import (CTX_OP_READ, CTX_OP_WRITE, CTX_W_META, FLAG_FIRST, FLAG_LAST,
                       FLAG_SQUEEZE, ST_OK)
from ref_digest import library_digest


def session_parts(alg, chunks, out_len=None, sqz_lens=(), slot=0, n=b"", s=b"", lane=None,
                  resident=False, label=None):
    """Parts of one session over len(chunks) >= 2 chunks (the first FIRST, the last LAST, the
    ones between updates), then one SQUEEZE part per entry of sqz_lens (XOF only). resident:
    every part after the first continues the context kept by the cluster (the caller runs
    the parts on one lane with nothing else on its halves)."""
    assert len(chunks) >= 2
    full = b"".join(chunks)
    xof = model.is_xof(alg)
    if out_len is None:
        out_len = model.digest_bytes(alg)
    total = out_len + sum(sqz_lens) if xof else min(out_len, model.digest_bytes(alg))
    stream = model.digest(alg, full, total, n, s)
    if library_digest(alg, full, total, n, s) != stream:
        raise AssertionError(f"{alg}: model and library disagree on a session")
    tag = label or f"session {alg} slot {slot} chunks {[len(c) for c in chunks]}"
    parts = []
    prev = None
    for i, chunk in enumerate(chunks):
        first = i == 0
        last = i == len(chunks) - 1
        flags = (FLAG_FIRST if first else 0) | (FLAG_LAST if last else 0)
        exp = stream[:out_len if xof else total] if last else b""
        job = ClusterJob(alg, chunk, out_len if last else 0, n if first else b"",
                         s if first else b"", flags=flags,
                         label=f"{tag} part {i}{' last' if last else ''}", expected=exp,
                         slot=slot, resident=int(resident and not first), after=prev)
        job.force_lane = lane
        parts.append(job)
        prev = job
    rate = model.rate_bytes(alg) if xof else 0
    pos = out_len
    for k, ln in enumerate(sqz_lens):
        assert xof
        job = ClusterJob(alg, b"", ln, flags=FLAG_SQUEEZE, label=f"{tag} squeeze {k} at {pos}",
                         expected=stream[pos:pos + ln], first_chunk=rate - pos % rate,
                         slot=slot, resident=int(resident), after=prev)
        job.force_lane = lane
        parts.append(job)
        prev = job
        pos += ln
    return parts


def saves_context(job):
    """A part that writes its context: non-final parts, and an XOF's LAST and SQUEEZE parts."""
    return job.supported and not job.one_shot and (not job.final or model.is_xof(job.alg))


def restores_context(job):
    return job.supported and not job.one_shot and not job.first and not job.resident


def check_ctx_traffic(env, job):
    """Context requests of a finished part against the contract: a part that saved wrote its
    metadata word with set_valid last, accepted before its STATUS word; a part that ended in
    an error or saves nothing wrote nothing; a resident part read nothing; a one-shot job
    neither read nor wrote."""
    err = env.loop.error
    reqs = [e for e in env.ctx.log if job.accept_cycle <= e[0] <= job.status_cycle
            and e[2] == job.slot]
    writes = [e for e in reqs if e[1] == CTX_OP_WRITE]
    reads = [e for e in reqs if e[1] == CTX_OP_READ]
    if job.status == ST_OK and saves_context(job):
        if not writes or writes[-1][3] != CTX_W_META or not writes[-1][4]:
            err(f"{job.label}: saved without the metadata write with set_valid last")
        elif any(w[4] for w in writes[:-1]):
            err(f"{job.label}: set_valid before the last write of the save")
        elif writes[-1][0] >= job.status_cycle:
            err(f"{job.label}: STATUS word before its metadata write was accepted")
    elif writes:
        err(f"{job.label}: ended {job.status} and wrote {len(writes)} context words")
    if job.resident and reads:
        err(f"{job.label}: resident part read {len(reads)} context words")
    if job.one_shot and reqs:
        err(f"{job.label}: one-shot job sent {len(reqs)} context requests")
