"""Environment of the two tree contexts of one core (hce_cts_tree_dual_tb_top): one TreeEnv
per context over the bench top's one-context port views (context 1's ports carry the prefix
b_), on one clock. Shared as in the core: the spill sequence and the write DMA's in-order
BRESP count (one list of bursts in flight, one scratch memory, one count of spill headers),
so each context's fill reads are released and checked against the core's numbers. The RAS
ports are context 0's environment's (the merged events of both banks)."""

import cocotb

from tree_env import OutModel, TreeEnv


class ContextView:
    """The bench top's ports of one context under the names of a lone hce_cts_tree."""

    def __init__(self, dut, prefix):
        self._dut = dut
        self._prefix = prefix

    def __getattr__(self, name):
        if name in ("clk_i", "rst_ni"):
            return getattr(self._dut, name)
        return getattr(self._dut, self._prefix + name)


def _shared(name):
    return property(lambda self: self.core_out[name],
                    lambda self, v: self.core_out.__setitem__(name, v))


class CoreOutModel(OutModel):
    """OutModel whose write-DMA state is the core's, shared by both contexts."""
    done_cnt = _shared("done_cnt")
    issued = _shared("issued")
    bresp = _shared("bresp")
    scratch = _shared("scratch")


class DualEnv:
    def __init__(self, dut, seed=1, watchdog_cycles=3_000_000):
        self.dut = dut
        self.a = TreeEnv(dut, seed=seed, watchdog_cycles=watchdog_cycles)
        self.b = TreeEnv(ContextView(dut, "b_"), seed=seed + 1000,
                         watchdog_cycles=watchdog_cycles)
        store = {"done_cnt": 0, "issued": 0, "bresp": [], "scratch": {}}
        for env in (self.a, self.b):
            env.out.__class__ = CoreOutModel
            env.out.core_out = store
        dut.lane1_b_i.value = 1
        dut.ctrl_cts_release_i.value = 0

    async def start(self):
        # One clock and one reset (context 0's loop); context 1's loop follows them.
        cocotb.start_soon(self.b.loop._run())
        await self.a.start()
        self.b.loop.in_reset = False

    def check(self):
        self.a.loop.check()
        self.b.loop.check()
