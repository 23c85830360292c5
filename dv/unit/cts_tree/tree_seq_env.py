"""Environment of the sequencer and tree sequencer together (hce_cts_tree_tb_top): the tree
environment with the lane's sequencer in RTL, so the models move down one level.

  SeqJobCtl  the controller: starts the sequencer job (template segment, to_cts) and the tree
             sequencer in one cycle, kills both; a poison report of the sequencer is answered
             with a kill, as the controller does (DATA_BUS / DATA_ECC)
  RdmaModel  the read DMA of lane 0 over a test memory: takes read commands (random stalls),
             returns 16-byte beats packed from byte 0 in command order after a random latency
             with random gaps, holds a spill read until spill_seq_ok(done, spill_seq), and can
             poison one beat
The core, output and RAS models are those of tree_env. Checks added: every command's stream,
job id and fields (the template segment first, then the tree sequencer's commands with their
spill fields), the sequencer never sends a word to the padding unit in a to_cts job, and both
units go idle after every job, kill and poison.
"""

from tb_cycle_loop import reader
from tree_env import ADDR_MASK, CORE_ID, MASK64, pack, spill_seq_ok

BEAT_BYTES = 16
TMPL_ADDR = 0x7_0000


class SeqJobCtl:
    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.s_start = dut.ctrl_start_i
        self.s_pair = dut.ctrl_cts_pair_i
        self.s_seq_job = dut.ctrl_seq_job_i
        self.s_cts_job = dut.ctrl_cts_job_i
        self.s_kill = dut.ctrl_kill_i
        self.r_idle = reader(dut.cts_ctrl_idle_o)
        self.r_seq_idle = reader(dut.seq_ctrl_idle_o)
        self.r_done = reader(dut.cts_ctrl_done_o)
        self.r_err = reader(dut.cts_ctrl_err_o)
        self.r_err_status = reader(dut.cts_ctrl_err_status_o)
        self.r_err_detail = reader(dut.cts_ctrl_err_detail_o)
        self.r_poison = reader(dut.seq_ctrl_poison_o)
        self.r_pad_valid = reader(dut.seq_pad_valid_o)
        self.start_req = None
        self.kill_req = False
        self.on = False
        self.idle = 0
        self.dones = []
        self.errs = []
        self.poisons = []

    def reset(self):
        self.s_start.value = 0
        self.s_pair.value = 0
        self.s_seq_job.value = 0
        self.s_cts_job.value = 0
        self.s_kill.value = 0
        self.start_req = None
        self.kill_req = False
        self.on = False

    def drive(self, cycle):
        if self.on:
            self.s_start.value = 0
            self.s_pair.value = 0
            self.s_kill.value = 0
            self.on = False
        if self.start_req is not None:
            job = self.start_req
            self.s_pair.value = 1 if job.pair else 0
            tl = len(job.spec.template)
            # hce_seq_job_t: job_id, aux_addr, aux_len (17), src_addr, src_len (32), to_cts
            self.s_seq_job.value = pack([(job.job_id, 4), (TMPL_ADDR, 48), (tl, 17), (0, 48),
                                         (0, 32), (1, 1)])
            self.s_cts_job.value = job.word()
            self.s_start.value = 1
            self.start_req = None
            self.on = True
        if self.kill_req:
            self.s_kill.value = 1
            self.kill_req = False
            self.on = True
            self.env.on_kill()

    def sample(self, cycle):
        self.idle = self.r_idle() and self.r_seq_idle()
        if self.r_done() & 1:
            self.dones.append(cycle)
        if self.r_err():
            self.errs.append((cycle, self.r_err_status(), self.r_err_detail()))
        if self.r_poison():
            self.poisons.append(cycle)
            self.kill_req = True
        if self.r_pad_valid():
            self.env.loop.error("a word of a to_cts job offered to the padding unit")


class RdmaModel:
    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.s_cmd_ready = dut.rd_cmd_ready_i
        self.r_cmd_valid = reader(dut.rd_cmd_valid_o)
        self.r_cmd = reader(dut.rd_cmd_o)
        self.s_valid = dut.rd_valid_i
        self.s_meta = dut.rd_meta_i
        self.s_data = dut.rd_data_i
        self.r_ready = reader(dut.rd_ready_o)
        self.rng = env.rng
        self.cmd_ready_p = 0.7
        self.gap_p = 0.2
        self.lat = (4, 30)
        self.spill_lat = (4, 30)
        self.poison_at = None  # (command number, beat number, bus_err)
        self.last_cmd = None
        self.clear()

    def clear(self):
        self.job = None
        self.entries = []
        self.cur = None
        self.leaf_j = 0
        self.cmd_n = 0
        self.cmd_ready = 0
        self.commands = 0
        self.spill_reads = 0
        self.tmpl = []  # kept for the tests' arm conditions (the template is a command here)

    def reset(self):
        self.clear()
        self.s_cmd_ready.value = 0
        self.s_valid.value = 0
        self.s_meta.value = 0
        self.s_data.value = 0

    def start(self, job):
        self.job = job
        self.entries = []
        self.leaf_j = 0
        self.cmd_n = 0

    def kill(self):
        # The read DMA keeps returning the beats of commands it has taken: the sequencer
        # drains them.
        self.job = None

    def _beats(self, data, poison_beat=None, bus_err=1):
        beats = []
        for i in range(0, len(data), BEAT_BYTES):
            chunk = data[i:i + BEAT_BYTES]
            last = i + BEAT_BYTES >= len(data)
            pz = 1 if poison_beat == len(beats) else 0
            beats.append((int.from_bytes(chunk, "little"), len(chunk), last, pz, bus_err))
        return beats

    def _next_beat(self, cycle):
        if not self.entries:
            return None
        e = self.entries[0]
        if e["beats"] is None:
            if cycle < e["ready_at"]:
                return None
            if e["spill"]:
                if not spill_seq_ok(self.env.out.done_cnt, e["seq"]):
                    return None
                data = self.env.out.scratch.get(e["addr"], bytes(64))[:e["len"]]
            else:
                data = e["data"]
            e["beats"] = self._beats(data, e["poison"], e["bus_err"])
        b = e["beats"].pop(0)
        if not e["beats"]:
            self.entries.pop(0)
        return b

    def drive(self, cycle):
        self.cmd_ready = 1 if self.rng.random() < self.cmd_ready_p else 0
        self.s_cmd_ready.value = self.cmd_ready
        if self.cur is None and self.rng.random() >= self.gap_p:
            self.cur = self._next_beat(cycle)
        if self.cur is not None:
            data, n, last, pz, be = self.cur
            self.s_data.value = data
            self.s_meta.value = pack([(n, 5), (int(last), 1), (pz, 1), (be, 1)])
            self.s_valid.value = 1
        else:
            self.s_valid.value = 0

    def sample(self, cycle):
        loop = self.env.loop
        if self.cur is not None and self.r_ready():
            self.cur = None
        valid = self.r_cmd_valid()
        cmd = self.r_cmd() if valid else None
        if self.last_cmd is not None and (not valid or cmd != self.last_cmd):
            loop.error("rd_cmd: valid or payload changed while stalled")
        self.last_cmd = None
        if not valid:
            return
        if not self.cmd_ready:
            self.last_cmd = cmd
            return
        spill_seq = cmd & 0xFF
        spill = (cmd >> 8) & 1
        length = (cmd >> 9) & 0xFFFFFFFF
        addr = (cmd >> 41) & ADDR_MASK
        job_id = (cmd >> 89) & 0xF
        stream = (cmd >> 93) & 0x7
        self.commands += 1
        if stream != (CORE_ID << 1):
            loop.error(f"read command stream {stream}")
        job = self.env.last_job
        if job_id != job.job_id:
            loop.error(f"read command job id {job_id}")
        s = job.spec
        n = self.cmd_n
        self.cmd_n += 1
        poison, bus_err = None, 1
        if self.poison_at is not None and self.poison_at[0] == n:
            poison, bus_err = self.poison_at[1], self.poison_at[2]
            self.poison_at = None
        if n == 0:
            if addr != TMPL_ADDR or length != len(s.template) or spill:
                loop.error(f"first command {addr:#x} {length} {spill}: not the template")
            data = s.template
            lat = self.rng.randint(*self.lat)
        elif spill:
            self.spill_reads += 1
            if length != s.node_len:
                loop.error(f"spill read length {length}")
            self.env.out.check_fill(addr, spill_seq)
            data = None
            lat = self.rng.randint(*self.spill_lat)
        else:
            want = job.src_addr + self.leaf_j * s.node_len
            if addr != want or length != s.node_len or spill_seq:
                loop.error(f"leaf read {self.leaf_j}: {addr:#x} {length}, expected {want:#x}")
            off = addr - job.src_addr
            data = job.mem[off:off + length]
            self.leaf_j += 1
            lat = self.rng.randint(*self.lat)
        self.entries.append({"spill": spill, "seq": spill_seq, "addr": addr, "len": length,
                             "data": data, "ready_at": cycle + lat, "beats": None,
                             "poison": poison, "bus_err": bus_err})


def make_env(dut, seed, **kw):
    from tree_env import TreeEnv

    return TreeEnv(dut, seed=seed, ctl_cls=SeqJobCtl, seq_cls=RdmaModel, **kw)


__all__ = ["make_env", "MASK64"]
