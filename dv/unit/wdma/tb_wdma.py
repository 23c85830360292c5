"""Write-path testbench environment: write DMA, completion writer and AXI port mux (no test in
this file).

Components, stepped by one cycle loop (inputs driven at the falling edge; after ReadOnly() the
settled values show what the next rising edge samples):
  AxiWriteSub  AXI4 write subordinate on the mux's manager port: random AWREADY/WREADY, B after a
               random latency, out of order across IDs (in order per ID), SLVERR/DECERR on chosen
               bursts (data or completion records); applies strobes to a byte memory.
  Engine       starts jobs (job-table write), then sends each job's DATA words in bursts of up to
               16 words (random nbytes, partial words mid-stream, burst_end) interleaved across
               jobs like the output arbiter, then its STATUS word; reuses job ids after
               cw_job_free. Also sends direct completions.
               Some jobs also send spill bursts (header word with the 64-byte aligned scratch
               address and the core, then 8 spill words, burst_end on the last) between their
               data bursts, on random cores.
  Checks       (from the specification) bytes land at the destination with no stray strobes;
               a spill burst is one AW at its header's address with AWID {IDC_SPILL, core},
               64 bytes, all strobes, at most SPILL_PER_CORE per core in flight, its bytes
               exactly the burst's words; its BRESP counts in the job's writes (the record
               waits for it, an error BRESP gives WRITE_BUS), its bytes never in out_bytes or
               at the destination; spill_done_cnt_o of each core counts the spill BRESPs taken
               (never ahead of the port's, equal at the end);
               every data burst of a job has its BRESP before the job's record is written; the
               record (tag, SQ index, status with WRITE_BUS on a failed data write, out_bytes,
               detail, phase per ring pass) sits at cq_base + 16 * the queue's issue pointer,
               which moves by one per record in AW order (several records of a queue in
               flight); cq_tail advances after the record's OKAY BRESP and not on a failed one;
               cq_irq, cw_job_free, cw_cpl_done, cw_err, cw_halt and error records (RAM id of
               the status) follow the record BRESPs in order. A failed record write closes its
               queue: every later completion of it (in flight or not) gives cw_job_free,
               cw_cpl_done, cw_halt, its own error record and a record-write error record, no
               cq_irq, no cw_err, and its cq_tail stays.
"""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

AXI_DATA_W = int(os.environ.get("HCE_AXI_DATA_W", "128"))
WR_OUTSTANDING = int(os.environ.get("HCE_WR_OUTSTANDING", "8"))
NUM_QUEUES = int(os.environ.get("HCE_NUM_QUEUES", "8"))
DISPATCH_WINDOW = int(os.environ.get("HCE_DISPATCH_WINDOW", "16"))
BB = AXI_DATA_W // 8
ADDR_W = 48
RING_IDX_W = 12
CLK_PS = 2000
RESP_OKAY, RESP_SLVERR, RESP_DECERR = 0, 2, 3
ST_OK, ST_DESC_INVALID, ST_DATA_BUS, ST_WRITE_BUS, ST_ABORTED = 0x00, 0x01, 0x04, 0x06, 0x0F
ST_DATA_ECC, ST_CTX_ECC = 0x05, 0x08
ST_RETRY = 0x7F
ST_DESC_ECC, ST_KEY_ECC, ST_STACK_ECC, ST_STATE_PARITY = 0x03, 0x0D, 0x07, 0x0E
RAM_RD_BUF, RAM_DESC_BUF, RAM_CTX, RAM_KEY, RAM_NODE_STACK, RAM_STATE_BANK = 0, 1, 2, 3, 4, 5
RAM_NONE = 0xF
RAM_OF_STATUS = {ST_DATA_ECC: RAM_RD_BUF, ST_DESC_ECC: RAM_DESC_BUF, ST_CTX_ECC: RAM_CTX,
                 ST_KEY_ECC: RAM_KEY, ST_STACK_ECC: RAM_NODE_STACK,
                 ST_STATE_PARITY: RAM_STATE_BANK}


def err_rec(status, q, sq_idx, tag, detail):
    """Expected error-log record of a completion's own status (specification table)."""
    addr = (detail >> 8) & 0x1F if status == ST_STATE_PARITY else detail
    return (status, q, sq_idx, tag, RAM_OF_STATUS.get(status, RAM_NONE), addr)


def mark_rec(q, sq_idx, tag):
    """Expected record-write error record."""
    return (ST_WRITE_BUS, q, sq_idx, tag, RAM_NONE, DETAIL_RECORD_WRITE)
DETAIL_RECORD_WRITE = 0xFFFF
OUT_BURST_WORDS = 16
CPL_PER_QUEUE = 4  # hce_dma_pkg
CPL_OUTSTANDING = 8
SPILL_PER_CORE = 4  # hce_dma_pkg
SPILL_CREDITS = 5   # hce_pkg: the output arbiter's spill credits per core (in flight and park)
SPILL_RET_W = 3     # hce_pkg: width of the write DMA's Gray count of spill BRESPs
SPILL_BYTES = 64
NUM_SPILL_CORES = 4
SCRATCH_BASE = 0x0000_3000_0000


def guard_byte(addr):
    return (addr * 7 + 3) & 0xFF


def small_config():
    return AXI_DATA_W == 64


class Job:
    def __init__(self, jid, queue, sq_idx, tag, dst, words, status, detail, irq):
        self.jid = jid
        self.queue = queue
        self.sq_idx = sq_idx
        self.tag = tag
        self.dst = dst
        self.words = words          # list of (data64, nbytes)
        self.data = b"".join(w.to_bytes(8, "little")[:n] for w, n in words)
        self.status = status
        self.detail = detail
        self.irq = irq
        self.open_bursts = 0        # data bursts issued without BRESP
        self.data_bursts = 0
        self.write_err = False
        self.record_seen = False
        self.first = []             # words of a first attempt ended by ST_RETRY (other bytes)
        self.retry_state = 0        # 0 none or done, 1 first attempt due, 2 ST_RETRY sent
        self.retry_data_taken = False
        self.spills = []            # planned spill bursts: (core, scratch address, 8 words)
        self.spill_pos = 0

    def beat_range(self):
        lo = self.dst // BB
        hi = (self.dst + max(len(self.data), 1) - 1) // BB
        return lo, hi


class AxiWriteSub:
    def __init__(self, env, aw_ready_p=0.8, w_ready_p=0.8, lat=(2, 40), data_err_p=0.0,
                 rec_err_p=0.0, spill_err_p=0.0):
        self.env = env
        self.rng = env.rng
        self.aw_ready_p = aw_ready_p
        self.w_ready_p = w_ready_p
        self.lat = lat
        self.data_err_p = data_err_p
        self.rec_err_p = rec_err_p
        self.spill_err_p = spill_err_p
        self.spill_out = [0] * NUM_SPILL_CORES   # spill bursts in flight per core
        self.spill_b = [0] * NUM_SPILL_CORES     # spill BRESPs given per core
        self.spill_bursts = 0
        self.spill_errs = 0
        self.mem = {}
        self.aw_q = deque()          # bursts waiting for W beats
        self.b_q = {}                # id -> deque of bursts waiting for B
        self.aw_ready = 0
        self.w_ready = 0
        self.b_cur = None
        self.b_valid = 0
        self.outstanding = [0, 0, 0, 0]
        self.max_outstanding = [0, 0, 0, 0]
        self.data_bursts = 0
        self.rec_bursts = 0
        self.rec_out = {}            # AWID -> records in flight
        self.max_rec_per_queue = 0

    def edge(self, now, s):
        env = self.env
        if s["aw_valid"] and self.aw_ready:
            axi_id, addr, length, size = s["aw_id"], s["aw_addr"], s["aw_len"], s["aw_size"]
            cls = axi_id >> 4
            assert cls in (0, 1, 2), f"AWID {axi_id:#x} of an unexpected class"
            assert size == BB.bit_length() - 1 and length <= 15 and addr % BB == 0
            assert addr % 4096 + (length + 1) * BB <= 4096, f"AW {addr:#x} crosses 4 KiB"
            burst = {"id": axi_id, "cls": cls, "addr": addr, "len": length, "beat": 0,
                     "bytes": {}, "job": None}
            if cls == 0:
                job = env.job_of_beat(addr // BB)
                assert job is not None, f"data burst at {addr:#x} outside every destination"
                lo, hi = job.beat_range()
                assert addr // BB + length <= hi, f"data burst at {addr:#x} runs past its job"
                burst["job"] = job
                job.open_bursts += 1
                job.data_bursts += 1
                self.data_bursts += 1
            elif cls == 2:
                core = axi_id & 0xF
                assert core < NUM_SPILL_CORES, f"spill AWID {axi_id:#x}"
                assert env.spill_exp[core], f"spill AW of core {core} without a spill burst"
                job, sp_addr, words = env.spill_exp[core].popleft()
                assert addr == sp_addr and (length + 1) * BB == SPILL_BYTES, (
                    f"spill AW at {addr:#x} len {length}, expected {sp_addr:#x}, 64 bytes")
                burst["job"] = job
                burst["spill"] = b"".join(w.to_bytes(8, "little") for w in words)
                job.open_bursts += 1
                self.spill_out[core] += 1
                self.spill_bursts += 1
                assert self.spill_out[core] <= SPILL_PER_CORE, \
                    f"core {core}: more than {SPILL_PER_CORE} spill bursts in flight"
            else:
                self.rec_bursts += 1
            self.outstanding[cls] += 1
            self.max_outstanding[cls] = max(self.max_outstanding[cls], self.outstanding[cls])
            if cls == 0:
                assert self.outstanding[0] <= WR_OUTSTANDING, "too many data writes outstanding"
            elif cls == 1:
                # completion records: CPL_PER_QUEUE per queue (one AWID), CPL_OUTSTANDING in all
                self.rec_out[axi_id] = self.rec_out.get(axi_id, 0) + 1
                self.max_rec_per_queue = max(self.max_rec_per_queue, self.rec_out[axi_id])
                assert self.rec_out[axi_id] <= CPL_PER_QUEUE, "too many records of a queue"
                assert self.outstanding[1] <= CPL_OUTSTANDING, "too many records outstanding"
            self.aw_q.append(burst)
        if s["w_valid"] and self.w_ready:
            burst = self.aw_q[0]
            beat_addr = burst["addr"] + burst["beat"] * BB
            data = s["w_data"].to_bytes(BB, "little")
            for i in range(BB):
                if (s["w_strb"] >> i) & 1:
                    burst["bytes"][beat_addr + i] = data[i]
            assert s["w_last"] == int(burst["beat"] == burst["len"]), "WLAST on a wrong beat"
            burst["beat"] += 1
            if burst["beat"] > burst["len"]:
                self.aw_q.popleft()
                # Data lands at its BRESP, which comes out of order across IDs: a write issued
                # earlier can land after a later one unless the engine waits for its BRESP.
                if burst["cls"] == 1:
                    self.mem.update(burst["bytes"])
                if burst["cls"] == 0:
                    job = burst["job"]
                    for a in burst["bytes"]:
                        assert job.dst <= a < job.dst + len(job.data), (
                            f"strobe at {a:#x} outside job {job.jid}'s destination {job.dst:#x}+"
                            f"{len(job.data)}, burst {burst['addr']:#x} len {burst['len']} words "
                            f"{[n for _, n in job.words]} bytes {sorted(burst['bytes'])}")
                    err_p = self.data_err_p
                elif burst["cls"] == 2:
                    sb = burst["spill"]
                    got = bytes(burst["bytes"].get(burst["addr"] + i, -1) & 0xFF
                                for i in range(SPILL_BYTES))
                    assert len(burst["bytes"]) == SPILL_BYTES and got == sb, (
                        f"spill burst at {burst['addr']:#x}: {len(burst['bytes'])} strobed "
                        f"bytes, data {'ok' if got == sb else 'differs'}")
                    err_p = self.spill_err_p
                else:
                    env.record_written(burst)
                    err_p = self.rec_err_p
                resp = RESP_OKAY
                if err_p and self.rng.random() < err_p:
                    resp = self.rng.choice([RESP_SLVERR, RESP_DECERR])
                burst["resp"] = resp
                lat = self.rng.randint(*self.lat) if isinstance(self.lat, tuple) else self.lat
                burst["t_b"] = now + lat
                self.b_q.setdefault(burst["id"], deque()).append(burst)
        if s["b_valid"] and s["b_ready"]:
            burst = self.b_cur
            self.b_q[burst["id"]].popleft()
            self.outstanding[burst["cls"]] -= 1
            if burst["cls"] == 1:
                self.rec_out[burst["id"]] -= 1
            self.b_cur = None
            self.b_valid = 0
            if burst["cls"] in (0, 2):
                if burst["cls"] == 0:
                    self.mem.update(burst["bytes"])
                else:
                    core = burst["id"] & 0xF
                    self.spill_out[core] -= 1
                    self.spill_b[core] += 1
                    env.spill_mem.update(burst["bytes"])
                    if burst["resp"] != RESP_OKAY:
                        self.spill_errs += 1
                job = burst["job"]
                job.open_bursts -= 1
                if burst["resp"] != RESP_OKAY:
                    job.write_err = True
            else:
                env.record_bresp(burst)

    def drive(self, now):
        dut = self.env.dut
        self.aw_ready = 1 if self.rng.random() < self.aw_ready_p else 0
        self.w_ready = 1 if (self.aw_q and self.rng.random() < self.w_ready_p) else 0
        dut.m_axi_awready_i.value = self.aw_ready
        dut.m_axi_wready_i.value = self.w_ready
        if self.b_valid:
            return
        ready = [q[0] for q in self.b_q.values() if q and q[0]["t_b"] <= now]
        if ready and self.rng.random() < 0.8:
            self.b_cur = self.rng.choice(ready)
            dut.m_axi_bid_i.value = self.b_cur["id"]
            dut.m_axi_bresp_i.value = self.b_cur["resp"]
            self.b_valid = 1
        dut.m_axi_bvalid_i.value = self.b_valid


class WdmaEnv:
    def __init__(self, dut, seed, **axi_kw):
        self.dut = dut
        self.rng = random.Random(seed)
        self.axi = AxiWriteSub(self, **axi_kw)
        self.cycle = 0
        self.cq_base = [0x0000_2000_0000 + q * 0x1_0000 + self.rng.randrange(64) * 16
                        for q in range(NUM_QUEUES)]
        self.cq_log2 = [self.rng.choice([2, 3]) for _ in range(NUM_QUEUES)]
        self.tail = [0] * NUM_QUEUES
        self.tail_phase = [1] * NUM_QUEUES  # phase of the entry at the tail
        self.rec_ok_q = [0] * NUM_QUEUES  # records written with OKAY, per queue
        self.phase = [1] * NUM_QUEUES  # phase at the issue pointer
        self.iss = [0] * NUM_QUEUES  # issue pointer: entry of the next record write
        self.closed_at = [None] * NUM_QUEUES  # cycle of the record-write error that closed it
        self.closed_ev = [{"done": 0, "halt": 0, "mark": 0, "own": 0} for _ in range(NUM_QUEUES)]
        self.jobs = []
        self.beat_owner = {}          # beat index -> Job
        self.free_ids = deque(range(DISPATCH_WINDOW))
        self.running = {}             # job id -> Job (job table written)
        self.word_q = deque()         # pending words: (kind, jid, data, nbytes, burst_end, st, det)
        self.job_plan = deque()
        self.spill_runs = False  # send each job's spill bursts back to back
        # spill_credit: send a core's spill burst only while fewer than SPILL_CREDITS of its
        # bursts wait for their BRESP by spill_ret_gray_o, as the output arbiter does
        self.spill_credit = False
        self.spill_sent = [0] * NUM_SPILL_CORES  # spill headers sent per core
        self.credit_holds = 0                    # times a spill burst waited for its credit
        self.dcpl_plan = deque()
        self.tag_map = {}             # tag -> Job or direct completion dict
        self.sq_idx = [0] * NUM_QUEUES
        self.next_dst = 0x0000_1000_0000 + self.rng.randrange(BB)
        self.exp = {"free": [], "done": [], "err": [], "halt": [], "irq": [], "rec": []}
        self.got = {"free": [], "done": [], "err": [], "halt": [], "irq": [], "rec": []}
        self.rec_b_ok = 0
        self.rec_b_err = 0
        self.last_rec_b = -100
        self.word_valid = 0
        self.dcpl_valid = 0
        self.dcpl_cur = None
        self.jt_pending = None
        self.err_ready_p = 0.7
        self.err_ready = 0
        self.completed = 0
        self.total = 0
        self.out_gap_p = 0.2
        self.retries = 0
        self.job_queues = None        # queues the jobs are spread over (None: all)
        self.guard_mode = False       # the units' reset follows the port guard's acknowledge
        self.frozen = False           # the units were reset: the model checks nothing more
        self.rew_prev = 0             # rew_done_tgl_o in the cycle before
        self.rew_toggles = 0          # toggles seen (one per ST_RETRY)
        self.spill_exp = [deque() for _ in range(NUM_SPILL_CORES)]  # headers taken, no AW yet
        self.spill_mem = {}
        self.spill_done = [0] * NUM_SPILL_CORES  # last spill_done_cnt_o seen per core
        self.next_scratch = SCRATCH_BASE

    # --------------------------------------------------------------------------- set-up
    async def start(self):
        dut = self.dut
        for name in ("out_valid_i", "out_kind_i", "out_job_i", "out_data_i", "out_nbytes_i",
                     "out_burst_end_i", "out_spill_i", "out_spill_hdr_i", "out_status_i",
                     "out_detail_i", "jt_wr_valid_i",
                     "jt_wr_job_id_i", "jt_queue_i", "jt_sq_idx_i", "jt_tag_i", "jt_dst_i",
                     "jt_out_len_i", "jt_irq_i", "dcpl_valid_i", "dcpl_queue_i", "dcpl_sq_idx_i",
                     "dcpl_tag_i", "dcpl_status_i", "dcpl_detail_i", "err_rec_ready_i",
                     "m_axi_awready_i", "m_axi_wready_i", "m_axi_bid_i", "m_axi_bresp_i",
                     "m_axi_bvalid_i", "rc_ar_valid_i", "rc_ar_id_i", "rc_ar_addr_i", "rc_ar_len_i",
                     "rc_r_ready_i", "m_axi_arready_i", "m_axi_rid_i", "m_axi_rdata_i",
                     "m_axi_rresp_i", "m_axi_rlast_i", "m_axi_rvalid_i", "port_req_i"):
            getattr(dut, name).value = 0
        dut.guard_mode_i.value = int(self.guard_mode)
        base = 0
        log2 = 0
        for q in range(NUM_QUEUES):
            base |= self.cq_base[q] << (q * ADDR_W)
            log2 |= self.cq_log2[q] << (q * 4)
        dut.cq_base_i.value = base
        dut.cq_log2_i.value = log2
        dut.q_enable_i.value = (1 << NUM_QUEUES) - 1
        dut.q_restart_i.value = 0
        # Reset is low before the first clock edge, so that no checker samples the random
        # initial state outside reset.
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        await Timer(CLK_PS, unit="ps")
        cocotb.start_soon(Clock(dut.clk_i, CLK_PS, unit="ps").start())
        for _ in range(5):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        if self.guard_mode:
            # the units leave reset once the guard has seen no request (hce_reset timing)
            for _ in range(6):
                await FallingEdge(dut.clk_i)

    def rand_words(self, length):
        words = []
        left = length
        while left:
            nb = 8 if self.rng.random() < 0.8 else self.rng.randint(1, 8)
            nb = min(nb, left)
            words.append((self.rng.getrandbits(64), nb))
            left -= nb
        return words

    def plan_jobs(self, n, length_fn, status_fn=None, irq_p=0.5, cross_4k_p=0.1, retry_p=0.0,
                  spill_p=0.0, spill_max=4, spill_cores=None):
        cores = list(range(NUM_SPILL_CORES)) if spill_cores is None else list(spill_cores)
        for _ in range(n):
            length = length_fn(self.rng)
            words = self.rand_words(length)
            st, det = (ST_OK, 0) if status_fn is None else status_fn(self.rng)
            # A retried job first sends a prefix of other bytes and an ST_RETRY status word.
            first = None
            if retry_p and self.rng.random() < retry_p:
                first = self.rand_words(self.rng.randint(0, length))
            spills = []
            if first is None and spill_p and self.rng.random() < spill_p:
                for _ in range(self.rng.randint(1, spill_max)):
                    # scratch entries 64-byte aligned, sometimes the last entry of a 4 KiB page
                    if self.rng.random() < 0.2:
                        self.next_scratch = (self.next_scratch // 4096 + 1) * 4096 - SPILL_BYTES
                    spills.append((self.rng.choice(cores), self.next_scratch,
                                   [self.rng.getrandbits(64) for _ in range(8)]))
                    self.next_scratch += SPILL_BYTES * self.rng.randint(1, 3)
            self.job_plan.append((words, st, det, self.rng.random() < irq_p, cross_4k_p, first,
                                  spills))
        self.total += n

    def plan_direct(self, n):
        for _ in range(n):
            st = self.rng.choice([ST_DESC_INVALID, ST_ABORTED, 0x02, 0x03])
            self.dcpl_plan.append({"queue": self.rng.randrange(NUM_QUEUES), "status": st,
                                   "detail": self.rng.getrandbits(16)})
        self.total += n

    def new_tag(self):
        while True:
            t = self.rng.getrandbits(32)
            if t not in self.tag_map:
                return t

    def job_of_beat(self, beat):
        return self.beat_owner.get(beat)

    # --------------------------------------------------------------------------- engine side
    def start_job(self):
        if not self.job_plan or not self.free_ids or self.jt_pending is not None:
            return
        if len(self.running) >= DISPATCH_WINDOW:
            return
        words, st, det, irq, cross_p, first, spills = self.job_plan.popleft()
        jid = self.free_ids.popleft()
        q = self.rng.randrange(NUM_QUEUES) if self.job_queues is None else \
            self.rng.choice(self.job_queues)
        length = sum(n for _, n in words)
        dst = self.next_dst
        if self.rng.random() < cross_p:
            dst = ((dst // 4096) + 1) * 4096 - self.rng.randint(1, max(1, min(length, 200)))
            dst = max(dst, self.next_dst)
        job = Job(jid, q, self.sq_idx[q], self.new_tag(), dst, words, st, det, irq)
        if first is not None:
            job.first = first
            job.retry_state = 1
        job.spills = spills
        self.sq_idx[q] = (self.sq_idx[q] + 1) & 0xFFFF
        lo, hi = job.beat_range()
        for b in range(lo, hi + 1):
            assert b not in self.beat_owner
            self.beat_owner[b] = job
        self.next_dst = (hi + 2) * BB + self.rng.randrange(BB)
        self.tag_map[job.tag] = job
        self.jobs.append(job)
        self.running[jid] = job
        self.jt_pending = job
        # the job's words follow later, in bursts of the output arbiter
        job.word_pos = 0
        job.ready_at = self.cycle + self.rng.randint(4, 30)
        job.status_sent = False

    def refill_words(self):
        if self.word_q:
            return
        cands = [j for j in self.running.values()
                 if not j.status_sent and j.ready_at <= self.cycle]
        if not cands:
            return
        if self.spill_credit:
            # a job whose next word is a spill burst without credit waits (the arbiter does not
            # grant its cluster); the others go on
            held = [j for j in cands if j.spill_pos < len(j.spills) and
                    not self.spill_credit_ok(j.spills[j.spill_pos][0])]
            self.credit_holds += len(held)
            cands = [j for j in cands if j not in held]
            if not cands:
                return
        job = self.rng.choice(cands)
        if self.spill_runs:
            # a job's spill bursts back to back, before any other word
            runs = [j for j in cands if j.spill_pos < len(j.spills)]
            job = runs[0] if runs else job
        words = job.first if job.retry_state == 1 else job.words
        if job.spill_pos < len(job.spills) and \
                (job.word_pos >= len(words) or self.rng.random() < 0.4):
            self.spill_sent[job.spills[job.spill_pos][0]] += 1
            # a spill burst between the job's data bursts (one arbiter burst)
            core, addr, sw = job.spills[job.spill_pos]
            job.spill_pos += 1
            self.word_q.append((0, job.jid, addr | (core << ADDR_W), 8, 0, 0, 0, 1, 1,
                                (core, addr, sw)))
            for k, w in enumerate(sw):
                self.word_q.append((0, job.jid, w, 8, int(k == 7), 0, 0, 1, 0, None))
        elif job.word_pos < len(words):
            n = min(self.rng.randint(1, OUT_BURST_WORDS), len(words) - job.word_pos)
            for k in range(n):
                w, nb = words[job.word_pos + k]
                end = (k == n - 1)
                self.word_q.append((0, job.jid, w, nb, int(end), 0, 0, 0, 0, None))
            job.word_pos += n
        elif job.retry_state == 1:
            # the first attempt ends with ST_RETRY; the retry sends every word from the start
            self.word_q.append((1, job.jid, self.rng.getrandbits(64), 0, 0, ST_RETRY,
                                self.rng.getrandbits(16), 0, 0, None))
            job.retry_state = 2
            job.word_pos = 0
            self.retries += 1
        else:
            self.word_q.append((1, job.jid, self.rng.getrandbits(64), 0, 0, job.status,
                                job.detail, 0, 0, None))
            job.status_sent = True

    def spill_credit_ok(self, core) -> bool:
        """Fewer than SPILL_CREDITS of the core's spill bursts wait for their BRESP, by the
        write DMA's Gray count spill_ret_gray_o."""
        g = (int(self.dut.spill_ret_gray_o.value) >> (SPILL_RET_W * core)) & \
            ((1 << SPILL_RET_W) - 1)
        b = 0
        for k in reversed(range(SPILL_RET_W)):
            b |= (((b >> (k + 1)) & 1) ^ ((g >> k) & 1)) << k
        owed = (self.spill_sent[core] - b) % (1 << SPILL_RET_W)
        return owed < SPILL_CREDITS

    # --------------------------------------------------------------------------- checks
    def record_written(self, burst):
        data = bytes(burst["bytes"].get(burst["addr"] + i, 0) for i in range(16))
        assert len(burst["bytes"]) == 16, "record write without all 16 strobes"
        q = burst["id"] & 0xF
        assert q < NUM_QUEUES
        idx = (burst["addr"] - self.cq_base[q]) // 16
        assert burst["addr"] == self.cq_base[q] + self.iss[q] * 16, (
            f"queue {q}: record at index {idx}, expected {self.iss[q]}")
        tag = int.from_bytes(data[0:4], "little")
        sq_idx = int.from_bytes(data[4:6], "little")
        status = data[6]
        phase = data[7]
        out_bytes = int.from_bytes(data[8:12], "little")
        detail = int.from_bytes(data[12:14], "little")
        assert data[14:16] == b"\0\0", "reserved record bytes not zero"
        assert phase == self.phase[q], f"queue {q}: phase {phase}, expected {self.phase[q]}"
        self.iss[q] = (self.iss[q] + 1) % (1 << self.cq_log2[q])
        if self.iss[q] == 0:
            self.phase[q] ^= 1
        ent = self.tag_map.get(tag)
        assert ent is not None, f"record with unknown tag {tag:#x}"
        if isinstance(ent, Job):
            job = ent
            assert not job.record_seen, "second record for a job"
            job.record_seen = True
            assert job.queue == q and job.sq_idx == sq_idx
            assert job.open_bursts == 0, f"job {job.jid}: record before all data BRESPs"
            got = bytes(self.axi.mem.get(job.dst + i, -1) & 0xFF for i in range(len(job.data)))
            if got != job.data:
                bad = next(i for i in range(len(got)) if got[i] != job.data[i])
                missing = [i for i in range(len(job.data)) if job.dst + i not in self.axi.mem]
                raise AssertionError(
                    f"job {job.jid}: destination bytes differ at record time, first at offset "
                    f"{bad} of {len(job.data)} (dst {job.dst:#x}), unwritten offsets "
                    f"{missing[:8]}, words {[n for _, n in job.words]}")
            exp_st = ST_WRITE_BUS if job.write_err else job.status
            assert status == exp_st, f"job {job.jid}: status {status:#x}, expected {exp_st:#x}"
            assert out_bytes == len(job.data), f"job {job.jid}: out_bytes {out_bytes}"
            assert detail == job.detail
            burst["ent"] = ("job", job, exp_st)
        else:
            d = ent
            assert not d.get("seen"), "second record for a direct completion"
            d["seen"] = True
            assert d["queue"] == q and d["sq_idx"] == sq_idx
            assert status == d["status"] and out_bytes == 0 and detail == d["detail"]
            burst["ent"] = ("dir", d, d["status"])

    def record_bresp(self, burst):
        q = burst["id"] & 0xF
        kind, ent, st = burst["ent"]
        self.last_rec_b = self.cycle
        sq_idx = ent.sq_idx if kind == "job" else ent["sq_idx"]
        tag = ent.tag if kind == "job" else ent["tag"]
        detail = ent.detail if kind == "job" else ent["detail"]
        if kind != "job":
            ent["bresp"] = True
        if self.closed_at[q] is not None:
            # issued behind the failing record: handled as failed (checked with the drops)
            if burst["resp"] != RESP_OKAY:
                self.rec_b_err += 1
            return
        self.exp["done"].append(q)
        if kind == "job":
            self.exp["free"].append(ent.jid)
        if burst["resp"] == RESP_OKAY:
            self.rec_b_ok += 1
            self.rec_ok_q[q] += 1
            self.tail[q] = (self.tail[q] + 1) % (1 << self.cq_log2[q])
            if self.tail[q] == 0:
                self.tail_phase[q] ^= 1
            # A direct completion always raises the CQ interrupt (programming model).
            if kind != "job" or ent.irq:
                self.exp["irq"].append(q)
            if st != ST_OK:
                self.exp["err"].append(q)
                self.exp["rec"].append(err_rec(st, q, sq_idx, tag, detail))
        else:
            self.rec_b_err += 1
            self.closed_at[q] = self.cycle
            self.exp["halt"].append(q)
            if st != ST_OK:
                self.exp["rec"].append(err_rec(st, q, sq_idx, tag, detail))
            self.exp["rec"].append(mark_rec(q, sq_idx, tag))
        self.completed += 1

    def reopen(self, q):
        """A QCMD restart of a closed queue with nothing of it in flight: its CQ reopens at the
        tail with the tail's phase."""
        self.closed_at[q] = None
        self.iss[q] = self.tail[q]
        self.phase[q] = self.tail_phase[q]

    def closed_path(self, q):
        """Events of a closed queue caused after its closing BRESP (a registered pulse is seen
        two model cycles after the handshake that caused it)."""
        return self.closed_at[q] is not None and self.cycle >= self.closed_at[q] + 2

    def closed_event(self, kind, q, value=None):
        """Completions of a closed queue: released without a write (or with the BRESP of a
        record issued before the close), in an order the model does not predict; counted."""
        ev = self.closed_ev[q]
        if kind == "free":
            job = value
            assert job.queue == q and job.status_sent and job.open_bursts == 0, \
                f"job {job.jid} of closed queue {q} released before its completion was due"
            job.record_seen = True
        elif kind == "done":
            ev["done"] += 1
            self.completed += 1
        elif kind == "halt":
            ev["halt"] += 1
        elif kind == "rec":
            st, rq, sq_idx, tag, ram, addr = value
            ent = self.tag_map.get(tag)
            assert ent is not None, f"error record of closed queue {q} with unknown tag {tag:#x}"
            e_sq = ent.sq_idx if isinstance(ent, Job) else ent["sq_idx"]
            assert rq == q and sq_idx == e_sq, f"error record {value} of closed queue {q}"
            if value == mark_rec(q, sq_idx, tag):
                ev["mark"] += 1
            else:
                e_st = (ST_WRITE_BUS if ent.write_err else ent.status) if isinstance(ent, Job) \
                    else ent["status"]
                e_det = ent.detail if isinstance(ent, Job) else ent["detail"]
                assert value == err_rec(e_st, q, sq_idx, tag, e_det), \
                    f"error record {value} of closed queue {q}, expected " \
                    f"{err_rec(e_st, q, sq_idx, tag, e_det)}"
                ev["own"] += 1
        else:
            raise AssertionError(f"{kind} event of queue {q} after its CQ closed")

    def check_closed(self):
        for q in range(NUM_QUEUES):
            ev = self.closed_ev[q]
            assert ev["done"] == ev["halt"] == ev["mark"], \
                f"closed queue {q}: {ev} (one halt and one record-write record per completion)"

    def check_events(self):
        for k in self.got:
            g, e = self.got[k], self.exp[k]
            assert g == e[:len(g)], f"{k} events {g[-5:]} do not follow the record BRESPs"

    # --------------------------------------------------------------------------- cycle loop
    def sample(self):
        dut = self.dut
        s = {
            "aw_valid": int(dut.m_axi_awvalid_o.value),
            "w_valid": int(dut.m_axi_wvalid_o.value),
            "b_valid": self.axi.b_valid,
            "b_ready": int(dut.m_axi_bready_o.value),
            "out_ready": int(dut.out_ready_o.value),
            "dcpl_ready": int(dut.dcpl_ready_o.value),
            "free": int(dut.cw_job_free_valid_o.value),
            "done": int(dut.cw_cpl_done_valid_o.value),
            "err": int(dut.cw_err_valid_o.value),
            "halt": int(dut.cw_halt_valid_o.value),
            "irq": int(dut.cq_irq_o.value),
            "rec_valid": int(dut.err_rec_valid_o.value),
            "spill_done": int(dut.spill_done_cnt_o.value),
            "spill_ret": int(dut.spill_ret_gray_o.value),
        }
        if s["aw_valid"]:
            s["aw_id"] = int(dut.m_axi_awid_o.value)
            s["aw_addr"] = int(dut.m_axi_awaddr_o.value)
            s["aw_len"] = int(dut.m_axi_awlen_o.value)
            s["aw_size"] = int(dut.m_axi_awsize_o.value)
        if s["w_valid"]:
            s["w_data"] = int(dut.m_axi_wdata_o.value)
            s["w_strb"] = int(dut.m_axi_wstrb_o.value)
            s["w_last"] = int(dut.m_axi_wlast_o.value)
        if s["free"]:
            s["free_id"] = int(dut.cw_job_free_id_o.value)
        if s["done"]:
            s["done_q"] = int(dut.cw_cpl_done_queue_o.value)
        if s["err"]:
            s["err_q"] = int(dut.cw_err_queue_o.value)
        if s["halt"]:
            s["halt_q"] = int(dut.cw_halt_queue_o.value)
        if s["rec_valid"] and self.err_ready:
            s["rec"] = int(dut.err_rec_o.value)
        s["tail"] = int(dut.cq_tail_o.value)
        s["rew"] = int(dut.rew_done_tgl_o.value)
        return s

    def edge(self, s):
        self.axi.edge(self.cycle, s)
        if self.frozen:
            return
        # Rewind done: one toggle per ST_RETRY, once every write of the first attempt has its
        # BRESP (the engine sends the retry's words only after it).
        ch, self.rew_prev = s["rew"] ^ self.rew_prev, s["rew"]
        for jid in range(32):
            if not (ch >> jid) & 1:
                continue
            job = self.running.get(jid)
            assert job is not None and job.retry_state == 2 and \
                not getattr(job, "rew_toggled", False), \
                f"job {jid}: rewind-done toggle without an ST_RETRY waiting for it"
            assert job.open_bursts == 0, \
                f"job {jid}: rewind-done toggle with {job.open_bursts} writes without BRESP"
            job.rew_toggled = True
            self.rew_toggles += 1
        if self.word_valid and s["out_ready"]:
            kind, jid = self.word_q[0][0], self.word_q[0][1]
            job = self.running.get(jid)
            if kind == 0 and job is not None and job.retry_state == 2 and \
                    not job.retry_data_taken:
                # the retry's first DATA word: every write of the first attempt has its BRESP
                job.retry_data_taken = True
                assert job.open_bursts == 0, \
                    f"job {jid}: retry data taken with {job.open_bursts} writes of the first" \
                    f" attempt without BRESP"
            hdr = self.word_q[0][9]
            if hdr is not None:
                core, addr, sw = hdr
                self.spill_exp[core].append((job, addr, sw))
            self.word_q.popleft()
            self.word_valid = 0
        if self.dcpl_valid and s["dcpl_ready"]:
            self.dcpl_valid = 0
            self.dcpl_cur = None
        if s["free"]:
            jid = s["free_id"]
            job = self.running.pop(jid)
            if self.closed_path(job.queue):
                self.closed_event("free", job.queue, job)
            else:
                self.got["free"].append(jid)
                assert job.record_seen
            self.free_ids.append(jid)
        for k in ("done", "err", "halt"):
            if s[k]:
                q = s[k + "_q"]
                if self.closed_path(q):
                    self.closed_event(k, q)
                else:
                    self.got[k].append(q)
        for q in range(NUM_QUEUES):
            if (s["irq"] >> q) & 1:
                if self.closed_path(q):
                    self.closed_event("irq", q)
                self.got["irq"].append(q)
        if "rec" in s:
            r = s["rec"]
            rec = ((r >> 71) & 0xFF, (r >> 68) & 0x7, (r >> 52) & 0xFFFF, (r >> 20) & 0xFFFFFFFF,
                   (r >> 16) & 0xF, r & 0xFFFF)
            n = len(self.got["rec"])
            nxt = self.exp["rec"][n] if n < len(self.exp["rec"]) else None
            if rec != nxt and self.closed_at[rec[1]] is not None:
                self.closed_event("rec", rec[1], rec)
            else:
                self.got["rec"].append(rec)
        self.check_events()
        for c in range(NUM_SPILL_CORES):
            cnt = (s["spill_done"] >> (8 * c)) & 0xFF
            ahead = (self.axi.spill_b[c] - cnt) & 0xFF
            assert cnt == self.spill_done[c] or cnt == (self.spill_done[c] + 1) & 0xFF, \
                f"core {c}: spill_done_cnt_o jumped from {self.spill_done[c]} to {cnt}"
            assert ahead < 4, f"core {c}: spill_done_cnt_o {cnt} against " \
                              f"{self.axi.spill_b[c]} spill BRESPs on the port"
            self.spill_done[c] = cnt
            g = (s["spill_ret"] >> (SPILL_RET_W * c)) & ((1 << SPILL_RET_W) - 1)
            low = cnt & ((1 << SPILL_RET_W) - 1)
            assert g == low ^ (low >> 1), \
                f"core {c}: spill_ret_gray_o {g:#x} is not the Gray code of {cnt} spill BRESPs"

        if self.cycle - self.last_rec_b > 4:
            for q in range(NUM_QUEUES):
                t = (s["tail"] >> (q * RING_IDX_W)) & ((1 << RING_IDX_W) - 1)
                assert t == self.tail[q], f"queue {q}: cq_tail {t}, expected {self.tail[q]}"

    def drive(self):
        dut = self.dut
        self.axi.drive(self.cycle)
        if self.frozen:
            dut.jt_wr_valid_i.value = 0
            dut.out_valid_i.value = 0
            dut.dcpl_valid_i.value = 0
            dut.err_rec_ready_i.value = 1
            return
        # job-table write: one cycle pulse
        if self.jt_pending is not None:
            j = self.jt_pending
            dut.jt_wr_valid_i.value = 1
            dut.jt_wr_job_id_i.value = j.jid
            dut.jt_queue_i.value = j.queue
            dut.jt_sq_idx_i.value = j.sq_idx
            dut.jt_tag_i.value = j.tag
            dut.jt_dst_i.value = j.dst
            dut.jt_out_len_i.value = len(j.data)
            dut.jt_irq_i.value = int(j.irq)
            self.jt_pending = None
        else:
            dut.jt_wr_valid_i.value = 0
            if self.rng.random() < 0.3:
                self.start_job()
        if not self.word_valid:
            self.refill_words()
            if self.word_q and self.rng.random() >= self.out_gap_p:
                kind, jid, data, nb, end, st, det, sp, hdr, _ = self.word_q[0]
                dut.out_spill_i.value = sp
                dut.out_spill_hdr_i.value = hdr
                dut.out_kind_i.value = kind
                dut.out_job_i.value = jid
                dut.out_data_i.value = data
                dut.out_nbytes_i.value = nb
                dut.out_burst_end_i.value = end
                dut.out_status_i.value = st
                dut.out_detail_i.value = det
                self.word_valid = 1
        dut.out_valid_i.value = self.word_valid
        if not self.dcpl_valid and self.dcpl_plan and self.rng.random() < 0.02:
            d = self.dcpl_plan.popleft()
            q = d["queue"]
            d["sq_idx"] = self.sq_idx[q]
            self.sq_idx[q] = (self.sq_idx[q] + 1) & 0xFFFF
            d["tag"] = self.new_tag()
            self.tag_map[d["tag"]] = d
            dut.dcpl_queue_i.value = q
            dut.dcpl_sq_idx_i.value = d["sq_idx"]
            dut.dcpl_tag_i.value = d["tag"]
            dut.dcpl_status_i.value = d["status"]
            dut.dcpl_detail_i.value = d["detail"]
            self.dcpl_valid = 1
        dut.dcpl_valid_i.value = self.dcpl_valid
        self.err_ready = 1 if self.rng.random() < self.err_ready_p else 0
        dut.err_rec_ready_i.value = self.err_ready

    async def step(self, extra=None):
        """One cycle; extra (optional) has edge(s), drive() and sample() of another agent."""
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        if self.cycle > 1:
            self.edge(self._s)
            if extra:
                extra.edge(self._x)
        self.drive()
        if extra:
            extra.drive()
        await ReadOnly()
        self._s = self.sample()
        if extra:
            self._x = extra.sample()

    async def run(self, max_cycles):
        while self.completed < self.total:
            await self.step()
            assert self.cycle < max_cycles, (
                f"watchdog: {self.completed}/{self.total} completions after {self.cycle} cycles")
        for _ in range(30):
            await self.step()
        for k in self.got:
            assert self.got[k] == self.exp[k], f"{k}: got {len(self.got[k])} events, expected " \
                                               f"{len(self.exp[k])}"
        self.check_closed()
        for c in range(NUM_SPILL_CORES):
            assert self.spill_done[c] == self.axi.spill_b[c] & 0xFF, \
                f"core {c}: spill_done_cnt_o {self.spill_done[c]} at the end, " \
                f"{self.axi.spill_b[c]} spill BRESPs"
            assert not self.spill_exp[c], f"core {c}: spill burst without its AW"
        for job in self.jobs:
            assert job.record_seen, f"job {job.jid} without a record"
        # no byte written outside every job's destination
        for a in self.axi.mem:
            job = self.beat_owner.get(a // BB)
            in_cq = any(self.cq_base[q] <= a < self.cq_base[q] + 16 * (1 << self.cq_log2[q])
                        for q in range(NUM_QUEUES))
            assert in_cq or (job and job.dst <= a < job.dst + len(job.data)), (
                f"stray write at {a:#x}")
