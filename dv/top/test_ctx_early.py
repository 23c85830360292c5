"""test_ctx_early: the context store serves requests from the first cycles after reset, while
its RAM is still being zeroed. Both domains are reset, one queue is set up, and one two-part
SHA-256 session per core (FIRST then LAST, on the highest context slots, the ones the sweep
reaches last) is submitted at once. A probe on the store (hce_top_public.vlt) gives the eclk
cycle after the reset release at which the first slot became valid (a save completed) and the
one at which the sweep ended; the first must come before the second (the figures are printed as
INFO). Every digest is checked by the scoreboard, and every slot not used reads invalid. With
fewer than 16 contexts (Secure-boot: 4 slots, 256 eclk of sweep) the sweep ends before software
can get a job to the store; there the order of the two figures is printed, not checked (the
unit bench dv/unit/ctx test_ctx_early covers requests during the sweep on both
configurations)."""

SHORT_SWEEP = 16 * 64  # eclk: a sweep shorter than this ends before any software request

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from hce_base_test import HceBaseTest
from hce_ctx_check import check_ctx_valid, require_sessions
from hce_seq_session import HceSeqSession, HceSessionPart
import hce_tlm as tlm


@pyuvm.test()
class test_ctx_early(HceBaseTest):
    SEED = 2801
    MAX_CYCLES = 400_000

    async def body(self):
        env = self.env
        dut = env.dut
        await require_sessions(env)
        rng = random.Random(self.SEED)
        try:
            store = dut.u_eng_top.u_ctx_store
            sweep_done = store.u_sweep.done_q
            valid = store.slot_valid_o
        except AttributeError as e:
            env.sb.error(f"context-store probes missing from the build: {e}")
            return
        marks = {}

        async def watch():
            n = 0
            while "done" not in marks or "valid" not in marks:
                await RisingEdge(dut.eclk)
                n += 1
                if int(dut.eresetn.value) == 0 or int(dut.aresetn.value) == 0:
                    n = 0
                    marks.clear()
                    continue
                if "valid" not in marks and int(valid.value):
                    marks["valid"] = n
                if "done" not in marks and int(sweep_done.value):
                    marks["done"] = n
        env.watchdog.paused = True
        w = cocotb.start_soon(watch())
        await env.reset(("a", "e"), cycles=10)
        await env.init_after_reset()
        env.watchdog.paused = False
        await env.driver.setup_queue(0, sq_log2=4, cq_log2=4)
        nctx = self.cfg.num_contexts
        seqs = []
        for c in range(self.cfg.num_cores):
            slot = nctx - 1 - c
            parts = [HceSessionPart(0, tlm.FLAG_FIRST, rng.randbytes(100)),
                     HceSessionPart(0, tlm.FLAG_LAST, rng.randbytes(40))]
            seqs.append(HceSeqSession(f"early{c}", env=env, alg="sha256", slot=slot,
                                      parts=parts, rng=random.Random(rng.randrange(1 << 30))))
        await self.run_seqs(seqs)
        await self.wait_done()
        for _ in range(200_000):
            if "done" in marks and "valid" in marks:
                break
            await RisingEdge(dut.eclk)
        w.cancel()
        first, done = marks.get("valid"), marks.get("done")
        self.logger.info("INFO: first context saved %s eclk after the reset release; sweep of "
                         "%d slots ended after %s eclk", first, nctx, done)
        if first is None or done is None:
            env.sb.error(f"no save seen ({first}) or the sweep never ended ({done})")
        elif first >= done and nctx * 64 >= SHORT_SWEEP:
            env.sb.error(f"the first save completed after the sweep ({first} >= {done} eclk): "
                         f"the case of a request during the sweep did not run")
        elif first >= done:
            # Secure-boot: 4 slots are swept in 256 eclk, before software can have set up a
            # queue and a job reached the store; the unit bench covers requests in the sweep.
            self.logger.info("INFO: the sweep of %d slots (%d eclk) ends before the first "
                             "request can reach the store; not reachable from software here",
                             nctx, done)
        await check_ctx_valid(env, "after the early sessions")
