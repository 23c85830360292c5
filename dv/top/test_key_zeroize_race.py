"""test_key_zeroize_race: a zeroize racing a queued job that uses the slot (the required corner
case), landing in each window the specification names (Unit interfaces, "Key use in the
cluster"), over the CSRs (KEY_ZEROIZE) and the sideband port:

* while the job waits in its queue (the engine is disabled, REG_CTRL = 0, while the zeroize
  lands): the job's ACQUIRE finds the slot empty, KEY_EMPTY;
* while the job waits in the dispatcher window (every core runs an 8 KiB SHA-512 job; the
  lane-occupancy monitor shows the HMAC job in the window, not on a core, after the zeroize has
  landed): KEY_EMPTY;
* mid-block (HMAC-SHA-256 and KMAC256 over 8 KiB, after ten CORE_BLOCK commands of the job's
  lane): the lane holds the slot, the zeroize is pending, the job ends KEY_ZEROIZED; and the same
  on one lane of a paired core while the other lane's HMAC job, on another key slot, completes
  with the correct MAC;
* during the outer pass (the first CORE_INIT of the job's lane after its inner CORE_DIGEST, on
  the core-command probe): KEY_ZEROIZED.

In every case no destination byte changes (the guard pattern around and inside the destination
stays, and the destination is not a live buffer for the write monitor, so any write there is a
stray write), the job's record has exactly one error-log record, the slot ends empty and not
pending (KEY_STATUS, KEY_PENDING), and a job loaded again afterwards on the slot gives the right
MAC."""

import random

import pyuvm

import hce_tlm as tlm
from hce_mac_base_test import HceMacBaseTest
from hce_timing import aclk_cycles

CORE_INIT = 0
CORE_BLOCK = 1
CORE_DIGEST = 3


def expect_killed(item, status):
    """The job ends with status, detail 0, and writes nothing (its destination is no live
    buffer)."""
    tlm.expect_poisoned(item.expect, status, tlm.KEY_STATUS_DETAIL)
    item.expect.dst_len = 0


@pyuvm.test()
class test_key_zeroize_race(HceMacBaseTest):
    SEED = 3501
    MAX_CYCLES = 1_500_000

    async def main(self):
        env = self.env
        await self.require_mac()
        rng = random.Random(self.SEED)
        self.rng = rng
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4, irq_mode=(q % 2 == 0))
        self.first = 0
        self.slot = 0
        self.other = 1 % self.cfg.num_keys
        for via in ("csr", "sideband"):
            await self.in_queue(via)
            await self.in_window("sideband" if via == "csr" else "csr")
            await self.mid_block(via, tlm.OP_HMAC, "sha256")
            await self.outer_pass("sideband" if via == "csr" else "csr")
        await self.mid_block("csr", tlm.OP_KMAC, "cshake256")
        await self.paired_lane("sideband")
        await self.check_key_regs("at the end")

    # -- helpers ------------------------------------------------------------------------------
    async def fresh_key(self):
        await self.load_key(self.slot, self.random_key(self.rng), tlm.POL_ALL,
                            via=self.rng.choice(("csr", "sideband")))

    async def zeroize_now(self, via, wait=True):
        """Issue the zeroize; with wait until it has landed (slot clear, nothing pending)."""
        if via == "csr":
            await self.keycsr.zeroize(self.slot)
        else:
            op = self.key_agent.zeroize(self.slot)
            await op.done.wait()
        if wait:
            self.keys.zeroize(self.slot)
            await self.wait_key_regs(f"zeroize ({via})")

    async def after_case(self, what, items):
        """The slot ends empty and not pending; a fresh key on it works again."""
        env = self.env
        for it in items:
            if not await self.wait_until(lambda it=it: self.done(it), 60_000):
                env.sb.error(f"{what}: {it} did not complete")
        if self.keys.slots[self.slot].valid:
            # the pending zeroize ran once the killed job released the slot
            self.keys.zeroize(self.slot)
        await self.wait_key_regs(f"{what}: after the job")
        self.first = await self.drain_log(what, self.first)
        await self.fresh_key()
        await self.run_items([self.mac_item(0, tlm.OP_HMAC, "sha384", self.slot,
                                            self.rng.randbytes(50), name="after_race")])

    def hmac(self, alg="sha512", n=8192, q=0, slot=None, op=tlm.OP_HMAC):
        s = self.rng.randbytes(9) if op == tlm.OP_KMAC else b""
        return self.mac_item(q, op, alg, self.slot if slot is None else slot,
                             self.rng.randbytes(n), s=s, name=f"race_{alg}_{n}")

    # -- the windows ----------------------------------------------------------------------------
    async def in_queue(self, via):
        env = self.env
        await self.fresh_key()
        await env.driver.enable_engine(False)
        it = self.hmac("sha256", 300)
        await self.run_items([it], wait=False)
        await aclk_cycles(env.dut.aclk, 200)
        await self.zeroize_now(via)
        expect_killed(it, tlm.ST_KEY_EMPTY)
        if self.done(it):
            env.sb.error("in-queue case: the job completed while the engine was disabled")
        await env.driver.enable_engine(True)
        await self.after_case(f"zeroize while the job waits in its queue ({via})", [it])

    async def in_window(self, via):
        env = self.env
        await self.fresh_key()
        nq = self.cfg.num_queues
        blockers = [self.mac_item(1 % nq, tlm.OP_HASH, "sha512", 0, self.rng.randbytes(8192),
                                  name=f"blocker{c}") for c in range(self.cfg.num_cores)]
        await self.run_items(blockers, wait=False)
        for b in blockers:
            if await self.wait_running(b) is None:
                return
        it = self.hmac("sha512", 500)
        await self.run_items([it], wait=False)

        def in_win():
            return any(e.tag == it.tag and e.state == "wait"
                       for e in self.lanemon.win.values()) if it.expect else False
        if not await self.wait_until(in_win, 20_000, step=4):
            env.sb.error("window case: the HMAC job never waited in the dispatcher window")
        await self.zeroize_now(via)
        if not in_win() or any(self.done(b) for b in blockers):
            env.sb.error("window case: the HMAC job left the dispatcher window (or a core "
                         "freed) before the zeroize had landed: the case did not run")
        expect_killed(it, tlm.ST_KEY_EMPTY)
        await self.after_case(f"zeroize while the job waits in the dispatcher window ({via})",
                              blockers + [it])

    async def mid_block(self, via, op, alg):
        env = self.env
        await self.fresh_key()
        it = self.hmac(alg, 8192, op=op)
        await self.run_items([it], wait=False)
        loc = await self.wait_running(it)
        if loc is None:
            return
        blocks = [0]

        def count(cmd_op):
            if cmd_op == CORE_BLOCK:
                blocks[0] += 1
            return blocks[0] >= 10
        if not await self.core_cmds(*loc, count):
            env.sb.error(f"mid-block case: ten blocks of {it} never seen")
        if self.done(it):
            env.sb.error("mid-block case: the job completed before the zeroize")
        expect_killed(it, tlm.ST_KEY_ZEROIZED)
        await self.zeroize_now(via, wait=False)
        await self.after_case(f"zeroize mid-block ({via}, {alg})", [it])

    async def outer_pass(self, via):
        env = self.env
        await self.fresh_key()
        it = self.hmac("sha512", 4096)
        await self.run_items([it], wait=False)
        loc = await self.wait_running(it)
        if loc is None:
            return
        state = {"digest": False}

        def outer(cmd_op):
            if cmd_op == CORE_DIGEST:
                state["digest"] = True
                return False
            return cmd_op == CORE_INIT and state["digest"]
        if not await self.core_cmds(*loc, outer):
            env.sb.error(f"outer-pass case: the outer CORE_INIT of {it} never seen")
        expect_killed(it, tlm.ST_KEY_ZEROIZED)
        await self.zeroize_now(via, wait=False)
        await self.after_case(f"zeroize during the outer pass ({via})", [it])

    async def paired_lane(self, via):
        """Two HMAC-SHA-256 jobs on one core (both lanes), on two key slots; zeroize one slot
        mid-block: that lane's job ends KEY_ZEROIZED, the other lane's completes with the right
        MAC."""
        env = self.env
        await self.fresh_key()
        await self.load_key(self.other, self.random_key(self.rng), tlm.POL_ALL)
        nq = self.cfg.num_queues
        a = self.hmac("sha256", 8192, q=0)
        b = self.hmac("sha256", 8192, q=1 % nq, slot=self.other)
        await self.run_items([a, b], wait=False)
        la = await self.wait_running(a)
        lb = await self.wait_running(b)
        if la is None or lb is None:
            return
        if la[0] != lb[0]:
            self.logger.info("paired-lane case: the two jobs run on cores %d and %d (not "
                             "paired); the case still checks the other job", la[0], lb[0])
        blocks = [0]

        def count(cmd_op):
            if cmd_op == CORE_BLOCK:
                blocks[0] += 1
            return blocks[0] >= 10
        await self.core_cmds(*la, count)
        expect_killed(a, tlm.ST_KEY_ZEROIZED)
        await self.zeroize_now(via, wait=False)
        await self.after_case(f"zeroize of one lane's slot on a paired core ({via})", [a, b])
        if self.done(b) and b.expect.status != tlm.ST_OK:
            env.sb.error("paired-lane case: the other lane's job did not complete OK")
