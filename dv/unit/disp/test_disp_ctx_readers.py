"""Dispatcher context rules of CHAIN and TREE, directed: jobs that only read their context slot
(the cached midstate) run at the same time on one slot; a session part on that slot (a writer)
starts only after every older reader has ended, and readers younger than the writer start only
after it; a SHA-256 TREE job owns its core (lane 0 of an idle core, no job of the pairing class
beside it), a SHA-256 CHAIN job pairs."""

import cocotb

from disp_tb import DispTb, Job, F_FIRST, OP_CHAIN, OP_TREE


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_disp_ctx_readers(dut):
    tb = DispTb(dut, 0xD15_0007)
    await tb.start()
    nlanes = 2 * tb.ncores
    tb.end_delay = (300, 300)
    readers = [Job(0, q % tb.nq, "sha256", ctx=5, op=OP_CHAIN) for q in range(nlanes)]
    for j in readers:
        tb.submit(j)
    await tb.run_until(lambda: all(j.attempts for j in readers), 200, "chain readers start")
    writer = Job(0, 0, "sha256", flags=F_FIRST, ctx=5)
    late = Job(0, 1 % tb.nq, "sha256", ctx=5, op=OP_CHAIN)
    tb.end_delay = (20, 40)
    tb.submit(writer)
    tb.submit(late)
    await tb.run_until(tb.all_final, 5000, "readers, writer and late reader")
    acc = {a[1].seq: a[0] for a in tb.accepts}
    if tb.ncores > 1 and tb.pair_accepts == 0:
        tb.error("no SHA-256 CHAIN job was paired beside another")
    if not acc[writer.seq] > max(acc[j.seq] for j in readers):
        tb.error("the writer started before the readers")
    if not acc[late.seq] > acc[writer.seq]:
        tb.error("a reader younger than the writer started before it")

    # TREE SHA-256 owns its core: with CHAIN jobs queued behind it, none lands on its lane 1.
    tb.end_delay = (200, 200)
    tree = Job(0, 0, "sha256", ctx=6, op=OP_TREE)
    tb.submit(tree)
    chains = [Job(0, (q + 1) % tb.nq, "sha256", ctx=6, op=OP_CHAIN) for q in range(nlanes)]
    for j in chains:
        tb.submit(j)
    await tb.run_until(tb.all_final, 8000, "tree and chains")
    if tree.tgts[0] & 1:
        tb.error(f"TREE job on lane 1 (target {tree.tgts[0]})")
    tb.check()
