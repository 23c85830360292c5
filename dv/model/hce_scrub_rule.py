"""Reference model of the scrub controller's uncorrectable-word report rule (common cells page,
Background scrub controller; registers page, Error log), for the benches of the RAM owners.

The model sees, once per cycle (sampled before the clock edge), the controller's RAM-side port
signals: user reads and writes in their grant cycle, the scrub read grant with its address and
live parts, and the RAM's result flags (the owner's inputs to the controller, so a bench also
checks the owner's wiring through its scenarios: a job's read of a held word must give no
report). It predicts every report on uncorr_o / uncorr_addr_o:

* a live uncorrectable result of a word that was the held find at the scrub read's grant
  changes nothing;
* one of a word that a user read after the scrub read (before any write of it) is dropped;
* one of a word that a user wrote while the scrub read was in flight is reported at once;
* any other is held if no find is held (or the held find leaves in that cycle), else left;
* the held find is dropped by a user read of its word and reported by a user write of it or by a
  scrub read of it without a live part;
* a user read whose result has an uncorrectable part, of a word not written since the read,
  makes the word job-seen (one per controller, the last): a scrub find of it is not held or
  reported, and a user write of it or a scrub read of it without a live part clears it;
* reports leave in order, one per cycle, one cycle after their cause.

It also counts, per word content (one user write), the user reads of that word after a
scrubber found it uncorrectable, so a bench can check that no word gives both a report and a
job's read.
"""


class ScrubRuleModel:
    """Held find, reads in flight and the report queue of one scrub controller."""

    def __init__(self, rsp_lat=2):
        self.rsp_lat = rsp_lat
        self.cycle = 0
        self.held = None  # address
        self.flights = []  # dicts: due, addr, live, held, user, stale
        self.rep_q = []  # addresses, oldest first
        self.reports = []  # (cycle, addr) seen on uncorr_o
        self.dropped = 0  # held finds dropped by a user read
        self.found = []  # (cycle, addr) of live uncorrectable scrub results not held yet
        self.left = 0  # finds left while another was held
        self.read_after_find = set()  # addresses a user read while found-and-unreported
        self.reported_addrs = set()
        self.user_flights = []  # dicts: due, addr, stale
        self.js = None  # job-seen address

    def step(self, usr_rd, usr_rd_addr, usr_wr, usr_wr_addr, gnt, gnt_addr, gnt_live,
             rsp_uncorr, uncorr_o, uncorr_addr_o):
        """One cycle. gnt_live: the live parts at the grant (a mask). rsp_uncorr: the RAM's
        uncorrectable flags per part in this cycle. Returns an error string or None;
        uncorr_o / uncorr_addr_o are the controller's outputs in this cycle."""
        c = self.cycle
        due_f = [f for f in self.flights if f["due"] == c]
        rsp_uncorr_live = bool(due_f) and (rsp_uncorr & due_f[0]["live"]) != 0
        due_u = [f for f in self.user_flights if f["due"] == c]
        self.user_flights = [f for f in self.user_flights if f["due"] != c]
        ur_bad = None
        if due_u and rsp_uncorr and not due_u[0]["stale"] and not (
                usr_wr and usr_wr_addr == due_u[0]["addr"]):
            ur_bad = due_u[0]["addr"]
        err = None
        exp = self.rep_q.pop(0) if self.rep_q else None
        if bool(uncorr_o) != (exp is not None):
            err = f"cycle {c}: uncorr_o {uncorr_o}, expected report {exp}"
        elif uncorr_o and uncorr_addr_o != exp:
            err = f"cycle {c}: uncorr_addr_o {uncorr_addr_o}, expected {exp}"
        if uncorr_o:
            self.reports.append((c, uncorr_addr_o))
            self.reported_addrs.add(uncorr_addr_o)
        new = []
        hf_rd = self.held is not None and (
            (usr_rd and usr_rd_addr == self.held) or ur_bad == self.held)
        hf_wr = self.held is not None and usr_wr and usr_wr_addr == self.held
        hf_dead = self.held is not None and gnt and gnt_addr == self.held and not gnt_live
        hf_rep = self.held is not None and not hf_rd and (hf_wr or hf_dead)
        held_next = None if (hf_rd or hf_rep) else self.held
        if hf_rd:
            self.dropped += 1
        if hf_rep:
            new.append(self.held)
        due = [f for f in self.flights if f["due"] == c]
        self.flights = [f for f in self.flights if f["due"] != c]
        if due:
            f = due[0]
            if rsp_uncorr_live and not f["held"] and self.js != f["addr"]:
                user = f["user"] or (usr_rd and usr_rd_addr == f["addr"] and not f["stale"])
                stale = f["stale"] or (usr_wr and usr_wr_addr == f["addr"])
                hf_free = self.held is None or hf_rd or hf_rep
                if user:
                    pass
                elif stale:
                    new.append(f["addr"])
                elif hf_free:
                    held_next = f["addr"]
                    self.found.append((c, f["addr"]))
                else:
                    self.left += 1
        if self.js is not None and ((usr_wr and usr_wr_addr == self.js) or (
                gnt and gnt_addr == self.js and not gnt_live)):
            self.js = None
        if ur_bad is not None:
            self.js = ur_bad
        for f in self.user_flights:
            if usr_wr and usr_wr_addr == f["addr"]:
                f["stale"] = True
        if usr_rd:
            self.user_flights.append({"due": c + self.rsp_lat, "addr": usr_rd_addr,
                                      "stale": False})
        for f in self.flights:
            if usr_rd and usr_rd_addr == f["addr"] and not f["stale"]:
                f["user"] = True
            if usr_wr and usr_wr_addr == f["addr"]:
                f["stale"] = True
        if usr_rd and self.held is not None and usr_rd_addr == self.held:
            self.read_after_find.add(usr_rd_addr)
        if gnt:
            self.flights.append({
                "due": c + self.rsp_lat,
                "addr": gnt_addr,
                "live": gnt_live,
                "held": self.held is not None and self.held == gnt_addr,
                "user": False,
                "stale": bool(usr_wr and usr_wr_addr == gnt_addr),
            })
        self.rep_q.extend(new)
        if len(self.rep_q) > 2:
            err = err or f"cycle {c}: {len(self.rep_q)} reports due"
        self.held = held_next
        self.cycle += 1
        return err

    def step_dut(self, h):
        """One cycle from the port values of an hce_scrub_ctl instance handle h (cocotb, read
        in ReadOnly before the clock edge). Returns an error string or None."""
        gnt = int(h.rd_gnt_i.value) and int(h.rd_req_o.value)
        return self.step(
            int(h.usr_rd_en_i.value), int(h.usr_rd_addr_i.value),
            int(h.usr_wr_en_i.value), int(h.usr_wr_addr_i.value),
            gnt, int(h.rd_addr_o.value), int(h.rd_live_i.value),
            int(h.rsp_uncorr_i.value) if int(h.rsp_valid_i.value) else 0,
            int(h.uncorr_o.value), int(h.uncorr_addr_o.value))
