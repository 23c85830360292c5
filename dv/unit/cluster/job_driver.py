"""Job source acting as the dispatcher: keeps a window of jobs, presents one whose lane rule is
met (SHA-224/256 on either lane beside another SHA-224/256 job; 64-bit and Keccak jobs on lane
0 with both lanes idle), sometimes one whose rule is not met yet (the cluster must hold
job_ready_o low), and checks at every transfer that the cluster accepted it only when the
rule held according to lane_busy_o / lane_sha256_o."""

from tb_cycle_loop import reader


class JobDriver:
    FIELDS = ("job_job_id_i", "job_lane_i", "job_op_i", "job_alg_i", "job_flags_i",
              "job_ctx_slot_i", "job_key_slot_i", "job_src_addr_i", "job_src_len_i",
              "job_aux_addr_i", "job_aux_len0_i", "job_aux_len1_i", "job_out_len_i",
              "job_params_i", "job_retry_i", "job_ctx_resident_i", "job_masked_i")

    def __init__(self, env, rng, early_prob=0.1, window=4, gap_prob=0.2):
        self.env = env
        self.loop = env.loop
        self.dut = env.dut
        self.rng = rng
        self.early_prob = early_prob
        self.window = window
        self.gap_prob = gap_prob
        self.pending = []
        self.cur = None
        self.busy = [0, 0]
        self.sha = [0, 0]
        self.recent = [None, None]  # (cycle, job) of the last acceptance per lane
        self.free_ids = list(range(16))
        self.sigs = {f: getattr(self.dut, f) for f in self.FIELDS}
        self._valid = None
        self.on_accept = None
        self.s_valid = self.dut.job_valid_i
        self.r_busy = reader(self.dut.lane_busy_o)
        self.r_sha = reader(self.dut.lane_sha256_o)
        self.r_ready = reader(self.dut.job_ready_o)

    def submit(self, job):
        self.pending.append(job)

    def idle(self):
        return self.cur is None and not self.pending

    def release_id(self, job_id):
        if job_id not in self.free_ids:
            self.free_ids.append(job_id)

    def reset(self):
        self.pending.clear()
        self.cur = None
        self.busy = [0, 0]
        self.sha = [0, 0]
        self.recent = [None, None]
        self.free_ids = list(range(16))
        self._set_valid(0)

    def _set_valid(self, val):
        if self._valid != val:
            self.s_valid.value = val
            self._valid = val

    def _lane_state(self, cycle):
        busy = list(self.busy)
        sha = list(self.sha)
        for ln in (0, 1):
            rec = self.recent[ln]
            # lane_busy_o is registered: in the cycle after an acceptance it may not show the
            # new job yet. From the second cycle on the port itself tells (an UNSUPPORTED job
            # can be gone again then, per the cluster specification's job flow).
            if rec is not None and cycle - rec[0] <= 1:
                busy[ln] = 1
                sha[ln] = int(rec[1].pairable)
        return busy, sha

    @staticmethod
    def legal(job, lane, busy, sha):
        if job.pairable:
            other = 1 - lane
            return not busy[lane] and (not busy[other] or sha[other])
        return lane == 0 and not busy[0] and not busy[1]

    def _choose(self, cycle):
        busy, sha = self._lane_state(cycle)
        if not self.free_ids:
            return None
        # A session part waits for the STATUS of the part before it; session parts with a
        # forced lane are taken in window order, other forced jobs strictly in order.
        cand = [j for j in self.pending[:self.window] if j.after is None or
                j.after.status is not None]
        head = self.pending[0] if self.pending else None
        if head is not None and head.force_lane is not None and head.after is None and \
                not head.session:
            if head.present_early or self.legal(head, head.force_lane, busy, sha):
                return head, head.force_lane
            return None
        for job in cand:
            if job.force_lane is not None:
                if self.legal(job, job.force_lane, busy, sha):
                    return job, job.force_lane
                continue
            lanes = [0, 1] if job.pairable and job.supported else [0]
            self.rng.shuffle(lanes)
            for lane in lanes:
                if self.legal(job, lane, busy, sha):
                    return job, lane
        if cand and self.rng.random() < self.early_prob:
            job = cand[0]
            lane = self.rng.choice([0, 1]) if job.pairable and job.supported else 0
            if job.force_lane is not None:
                lane = job.force_lane
            return job, lane
        return None

    def drive(self, cycle):
        if self.cur is None:
            self._set_valid(0)
        if self.cur is None and self.pending:
            if self.gap_prob > 0.0 and self.rng.random() < self.gap_prob:
                return
            pick = self._choose(cycle)
            if pick is None:
                return
            job, lane = pick
            self.pending.remove(job)
            job.lane = lane
            job.job_id = self.free_ids.pop(0)
            self.env.place(job)
            self.cur = job
            for name, val in job.fields().items():
                self.sigs[name].value = val
            self._set_valid(1)

    def sample(self, cycle):
        busy = self.r_busy()
        sha = self.r_sha()
        self.busy = [busy & 1, busy >> 1 & 1]
        self.sha = [sha & 1, sha >> 1 & 1]
        if self.cur is not None and self.r_ready():
            job = self.cur
            busy, sha = self._lane_state(cycle)
            if job.supported and not self.legal(job, job.lane, busy, sha):
                held = ", ".join(f"{j.label} (id {j.job_id}) on lane {j.lane}"
                                 for j in self.env.running.values())
                self.loop.error(f"{job.label}: accepted on lane {job.lane} while lane_busy_o="
                                f"{busy} lane_sha256_o={sha} (lane 0 first; lane rule not "
                                f"met; running: {held or 'none'})")
            job.accept_cycle = cycle
            self.recent[job.lane] = (cycle, job)
            self.cur = None  # valid drops in the next drive() unless another job follows
            if self.on_accept:
                self.on_accept(job, cycle)
