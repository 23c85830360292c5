"""AXI port mux, read side: the read DMA, descriptor and spill clients issue bursts with their ID
classes; a subordinate answers out of order across IDs with interleaved beats; every client gets
exactly the beats of its class, in port order, while clients stall R at random.
"""

import random
from collections import deque

import cocotb

from tb_wdma import ADDR_W, AXI_DATA_W, BB, NUM_QUEUES, WdmaEnv

AXI_ID_W = 6
AXI_LEN_W = 8
# Outstanding bursts a client may have (the mux's defaults in the harness: RD_OUTSTANDING 16,
# PREFETCH_PER_QUEUE 4, NUM_CORES 4), which the bound port checker enforces.
MAX_OUTSTANDING = [16, 4 * NUM_QUEUES, 4]


class ReadClients:
    """Three read clients and a read subordinate on the manager port."""

    def __init__(self, dut, rng, n_per_client):
        self.dut = dut
        self.rng = rng
        self.ars = [deque() for _ in range(3)]
        for c in range(3):
            for _ in range(n_per_client):
                axi_id = (c << 4) | rng.randrange(16 if c == 0 else 8 if c == 1 else 4)
                length = rng.randrange(16)
                page = rng.randrange(1 << 20) << 12
                addr = page + rng.randrange((4096 - (length + 1) * BB) // BB + 1) * BB
                self.ars[c].append((axi_id, addr, length))
        self.ar_valid = [0, 0, 0]
        self.r_ready = 0
        self.sub_ar_ready = 0
        self.per_id = {}
        self.r_cur = None
        self.r_valid = 0
        self.sent = [[] for _ in range(3)]   # beats sent on the port, per class
        self.got = [[] for _ in range(3)]
        self.issued = [0, 0, 0]
        self.outstanding = [0, 0, 0]
        self.port_ars = []

    def tag(self, axi_id, addr, beat):
        return random.Random((axi_id << 56) ^ (addr << 4) ^ beat).getrandbits(AXI_DATA_W)

    def edge(self, s):
        for c in range(3):
            if self.ar_valid[c] and (s["ar_ready"] >> c) & 1:
                self.ars[c].popleft()
                self.ar_valid[c] = 0
                self.issued[c] += 1
                self.outstanding[c] += 1
        if s["m_arvalid"] and self.sub_ar_ready:
            axi_id, addr, length = s["m_ar"]
            self.port_ars.append(axi_id)
            self.per_id.setdefault(axi_id, deque()).append(
                {"id": axi_id, "addr": addr, "len": length, "beat": 0})
        if self.r_valid and s["m_rready"]:
            b = self.r_cur
            self.sent[b["id"] >> 4].append((b["id"], self.tag(b["id"], b["addr"], b["beat"]),
                                           int(b["beat"] == b["len"])))
            b["beat"] += 1
            if b["beat"] > b["len"]:
                self.per_id[b["id"]].popleft()
            self.r_cur = None
            self.r_valid = 0
        for c in range(3):
            if (s["r_valid"] >> c) & 1 and (self.r_ready >> c) & 1:
                self.got[c].append((s["r_id"], s["r_data"], s["r_last"]))
                self.outstanding[c] -= s["r_last"]
                exp = self.sent[c][len(self.got[c]) - 1]
                assert self.got[c][-1] == exp, f"client {c}: beat {self.got[c][-1][0]:#x} " \
                                               f"does not match the port order"
            assert not ((s["r_valid"] >> c) & 1) or (s["r_id"] >> 4) == c, "R to a wrong client"

    def drive(self):
        dut = self.dut
        ids = addrs = lens = 0
        for c in range(3):
            if (not self.ar_valid[c] and self.ars[c] and self.rng.random() < 0.5
                    and self.outstanding[c] < MAX_OUTSTANDING[c]):
                self.ar_valid[c] = 1
            if self.ars[c]:
                axi_id, addr, length = self.ars[c][0]
                ids |= axi_id << (c * AXI_ID_W)
                addrs |= addr << (c * ADDR_W)
                lens |= length << (c * AXI_LEN_W)
        dut.rc_ar_valid_i.value = self.ar_valid[0] | (self.ar_valid[1] << 1) | (
            self.ar_valid[2] << 2)
        dut.rc_ar_id_i.value = ids
        dut.rc_ar_addr_i.value = addrs
        dut.rc_ar_len_i.value = lens
        self.r_ready = sum((1 << c) for c in range(3) if self.rng.random() < 0.7)
        dut.rc_r_ready_i.value = self.r_ready
        self.sub_ar_ready = 1 if self.rng.random() < 0.7 else 0
        dut.m_axi_arready_i.value = self.sub_ar_ready
        if not self.r_valid:
            ready = [q[0] for q in self.per_id.values() if q]
            if ready and self.rng.random() < 0.8:
                self.r_cur = self.rng.choice(ready)
                b = self.r_cur
                dut.m_axi_rid_i.value = b["id"]
                dut.m_axi_rdata_i.value = self.tag(b["id"], b["addr"], b["beat"])
                dut.m_axi_rresp_i.value = 0
                dut.m_axi_rlast_i.value = int(b["beat"] == b["len"])
                self.r_valid = 1
        dut.m_axi_rvalid_i.value = self.r_valid

    def sample(self):
        dut = self.dut
        s = {"ar_ready": int(dut.rc_ar_ready_o.value), "m_arvalid": int(dut.m_axi_arvalid_o.value),
             "m_rready": int(dut.m_axi_rready_o.value), "r_valid": int(dut.rc_r_valid_o.value)}
        if s["m_arvalid"]:
            s["m_ar"] = (int(dut.m_axi_arid_o.value), int(dut.m_axi_araddr_o.value),
                         int(dut.m_axi_arlen_o.value))
            assert int(dut.m_axi_arsize_o.value) == BB.bit_length() - 1
        if s["r_valid"]:
            s["r_id"] = int(dut.rc_r_id_o.value)
            s["r_data"] = int(dut.rc_r_data_o.value)
            s["r_last"] = int(dut.rc_r_last_o.value)
        return s

    def done(self, n):
        return all(self.issued[c] == n for c in range(3)) and not any(
            q for q in self.per_id.values()) and not self.r_valid and all(
            len(self.got[c]) == len(self.sent[c]) for c in range(3))


@cocotb.test()
async def test_axi_mux_read(dut):
    env = WdmaEnv(dut, seed=0x5EED_0105)
    await env.start()
    n = 60
    rc = ReadClients(dut, env.rng, n)
    while not rc.done(n):
        await env.step(rc)
        assert env.cycle < 50_000, "watchdog: read clients not served"
    beats = [len(g) for g in rc.got]
    dut._log.info("read bursts per client %s, beats per client %s, cycles %d", rc.issued, beats,
                  env.cycle)
    assert all(b > 0 for b in beats)
