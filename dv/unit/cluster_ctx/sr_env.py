"""Environment of the hce_cluster_ctx unit test: the cycle loop and the behavioural context
store of the cluster bench, a core model on the save/restore port (a save read returns a known
word one cycle later; every restore write is logged with its midstate flag), and run() that
holds one lane's save or restore request until the done pulse and returns its result. The core
model drains for a random 0..6 cycles after the engine asks for it (core_idle_i low), and the
checker requires every save read and restore write to fall in a stretch of core_req_o that has
seen core_idle_i; the cycles the core is held per operation are recorded (hold_cycles)."""

import os
import random

from ctx_store import CtxStore
from tb_cycle_loop import CycleLoop, reader

RES_OK, RES_INVALID, RES_ECC, RES_KILLED = range(4)


def meta_word(alg, op, sqz=0, part_bytes=0, sqz_pos=0, key_slot=0, key_gen=0, plain=0):
    """hce_ctx_meta_t (word CTX_W_META) as the package defines it: alg [3:0], op [15:8],
    flags [23:16] (bit 0 squeeze phase, bit 1 plain cSHAKE), part_bytes [31:24], sqz_pos
    [39:32], key_slot [47:40], key_gen [55:48]."""
    return (alg | op << 8 | (sqz | plain << 1) << 16 | part_bytes << 24 | sqz_pos << 32 |
            key_slot << 40 | key_gen << 48)


class SrEnv:
    def __init__(self, dut, seed, store_ready=0.8, store_delay=4):
        self.dut = dut
        self.rng = random.Random(seed + int(os.environ.get("HCE_SEED_OFFSET", "0")))
        self.loop = CycleLoop(dut, dut.clk_i, dut.rst_ni, watchdog_cycles=200_000)
        self.loop.add(self)
        self.store = self.loop.add(CtxStore(self, self.rng, store_ready, store_delay))
        self.log = self.loop.log
        self.state = [self.rng.getrandbits(64) for _ in range(25)]  # core words a save reads
        self.core_writes = []  # (idx, half mask, data, mid) of every restore write
        self.wr_cycles = []  # cycle of every restore write
        self.pad_writes = []  # kinds of the padding restore writes
        self.pad_cycles = []  # (cycle, kind) of the padding restore writes
        self.done = []  # (cycle, lane mask, result)
        self.r_rd_en = reader(dut.core_rd_en_o)
        self.r_rd_idx = reader(dut.core_rd_idx_o)
        self.r_rd_bb = reader(dut.core_rd_bb_o)
        self.r_wr_en = reader(dut.core_wr_en_o)
        self.r_wr_idx = reader(dut.core_wr_idx_o)
        self.r_wr_half = reader(dut.core_wr_half_o)
        self.r_wr_data = reader(dut.core_wr_data_o)
        self.r_wr_mid = reader(dut.core_wr_mid_o)
        self.r_done = reader(dut.done_o)
        self.r_res = reader(dut.res_o)
        self.r_pad_v = reader(dut.pad_rs_valid_o)
        self.r_pad_k = reader(dut.pad_rs_kind_o)
        self._rd_next = None
        self.r_core_req = reader(dut.core_req_o)
        self.drain_left = 0
        self.req_prev = 0
        self.owned = False
        self.hold = 0
        self.hold_cycles = []

    # ---- loop hooks ----------------------------------------------------------------------
    def reset(self):
        self.dut.save_req_i.value = 0
        self.dut.rst_req_i.value = 0
        self.dut.kill_i.value = 0
        self.dut.core_idle_i.value = 1

    def drive(self, cycle):
        self.dut.core_idle_i.value = int(self.drain_left == 0)
        if self._rd_next is not None:
            self.dut.core_rd_data_i.value = self._rd_next
            self._rd_next = None

    def sample(self, cycle):
        req = self.r_core_req()
        idle = self.drain_left == 0
        if req and self.drain_left:
            self.drain_left -= 1
        if req:
            self.hold += 1
            self.owned = self.owned or idle
        else:
            if self.req_prev:
                self.hold_cycles.append(self.hold)
            self.hold = 0
            self.owned = False
            self.drain_left = self.rng.randint(0, 6)  # the core's state when asked next
        self.req_prev = req
        if (self.r_rd_en() or self.r_wr_en()) and not (req and self.owned):
            self.loop.error("core port used while the engine does not hold a drained core")
        if self.r_rd_en():
            idx = self.r_rd_idx()
            self._rd_next = 0 if self.r_rd_bb() else self.state[idx % 25]
        if self.r_wr_en():
            self.wr_cycles.append(cycle)
            self.core_writes.append((self.r_wr_idx(), self.r_wr_half(), self.r_wr_data(),
                                     self.r_wr_mid()))
        if self.r_pad_v():
            self.pad_writes.append(self.r_pad_k())
            self.pad_cycles.append((cycle, self.r_pad_k()))
        if self.r_done():
            self.done.append((cycle, self.r_done(), self.r_res()))

    # ---- test API ------------------------------------------------------------------------
    async def start(self):
        dut = self.dut
        for sig in (dut.save_req_i, dut.rst_req_i, dut.kill_i, dut.req_slot_i, dut.req_alg_i,
                    dut.req_op_i, dut.req_sqz_i, dut.req_sqz_pos_i, dut.req_mid_i,
                    dut.req_key_slot_i, dut.req_key_gen_i, dut.req_key_chk_i,
                    dut.core_rd_data_i, dut.pad_cnt_i, dut.ctx_req_ready_i,
                    dut.ctx_rsp_valid_i, dut.ctx_rsp_rdata_i, dut.ctx_rsp_slot_valid_i,
                    dut.ctx_rsp_corr_i, dut.ctx_rsp_uncorr_i):
            sig.value = 0
        dut.core_idle_i.value = 1
        await self.loop.start()
        await self.loop.reset()

    def preload(self, slot, meta, state, count=0, part=()):
        """A saved context in the store model: metadata, count, state words, partial words."""
        w = self.store.words[slot]
        w[0] = meta
        w[1] = count & ((1 << 64) - 1)
        w[2] = count >> 64
        for i, s in enumerate(state):
            w[3 + i] = s
        for i, p in enumerate(part):
            w[28 + i] = p
        self.store.valid[slot] = True

    async def run(self, lane, save, slot, alg, op, sqz=0, sqz_pos=0, mid=0, key_slot=0,
                  key_gen=0, key_chk=0, pad_cnt=0):
        """One save or restore of lane; returns (result, restore writes, pad write kinds)."""
        dut = self.dut
        self.core_writes = []
        self.wr_cycles = []
        self.pad_writes = []
        self.pad_cycles = []
        self.done = []
        dut.req_slot_i.value = slot
        dut.req_alg_i.value = alg
        dut.req_op_i.value = op
        dut.req_sqz_i.value = sqz
        dut.req_sqz_pos_i.value = sqz_pos
        dut.req_mid_i.value = mid
        dut.req_key_slot_i.value = key_slot
        dut.req_key_gen_i.value = key_gen
        dut.req_key_chk_i.value = key_chk
        dut.pad_cnt_i.value = pad_cnt
        (dut.save_req_i if save else dut.rst_req_i).value = 1 << lane
        await self.loop.wait_for(lambda: bool(self.done), 2000, "save/restore done")
        dut.save_req_i.value = 0
        dut.rst_req_i.value = 0
        await self.loop.wait_for(lambda: self.store.idle(), 200, "store responses")
        await self.loop.cycles(3)
        cycle, mask, res = self.done[0]
        if mask != 1 << lane:
            self.loop.error(f"done_o {mask:#b} for a request of lane {lane}")
        return res, list(self.core_writes), list(self.pad_writes)

    def finish(self):
        self.loop.check()
