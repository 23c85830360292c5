"""Writes of the engine registers that are read only (doc/registers.rst, Access types and
responses, and the forwarded registers; doc/units/dispatcher.rst, Engine registers;
doc/units/verify.rst, Registers). Each round drives new random state into the inputs behind the
registers, then to every register below writes a random value with random byte strobes:

- RO (a write answers SLVERR and changes nothing): DISP_STATUS ([0] idle, [1] issue pending,
  [2] bad job id, [12:8] window entries in use), LANE_BUSY, LANE_SHA256 and LANE_ASSIGNED (bit
  2c+l for lane l of core c), WIN_VALID and WIN_RUNNING (bit j for job id j); in the VERIFY
  build (CONFIG=dcv) VFY_FAULT_LAST ([1:0] primary core, [2] its lane, [5:4] copy core, [6] its
  lane, [31] a fault was recorded) after a random fault report, and the reserved words 0x74 to
  0x7C (their reads answer SLVERR as unmapped offsets do, so only the write is checked).
- Writes ignored, OKAY: KEY_STATUS and KEY_PENDING (the key store's slot bits), CTX_VALID_LO and
  CTX_VALID_HI (the context store's slot bits 31:0 and 63:32); without MASKED_KECCAK (every
  configuration of this bench) ENT_STATUS reads 0 and ignores writes.

The register reads the state of its inputs before and after the write. At the end the
writable registers set before the writes (TREE_LIMIT, CG_CTRL and its cg_disable_o) and the
counters (JOBS_IN, JOBS_DONE, JOBS_ABORTED, RAS_DROPPED, zero: no event was driven) still hold
their values."""

import os

import cocotb
from cocotb.triggers import FallingEdge

from eng_tb import EREG_CG_CTRL, EREG_JOBS_ABORTED, EREG_JOBS_DONE, EREG_JOBS_IN, \
    EREG_RAS_DROPPED, NUM_CORES, EngEnv

VERIFY = os.environ.get("HCE_CONFIG", "dc") == "dcv"
LANES = 2
WINDOW, CONTEXTS, KEYS = 16, 64, 16  # the bench's DISPATCH_WINDOW, NUM_CONTEXTS, NUM_KEYS
EREG_DISP_STATUS, EREG_LANE_BUSY, EREG_LANE_SHA256, EREG_LANE_ASSIGNED = 0x00, 0x04, 0x08, 0x0C
EREG_WIN_VALID, EREG_WIN_RUNNING, EREG_TREE_LIMIT = 0x10, 0x14, 0x28
EREG_ENT_STATUS, EREG_VFY_FAULT_LAST = 0x40, 0x70
VFY_RESERVED = (0x74, 0x78, 0x7C)
# Absolute CSR offsets answered by the engine registers (the engine window starts at 0x800).
REG_KEY_STATUS, REG_KEY_PENDING, REG_CTX_VALID_LO, REG_CTX_VALID_HI = 0x548, 0x54C, 0x584, 0x588
ENG_BASE = 0x800
FAULT_W = 22  # hce_vfy_fault_t: prm_core[21:20] prm_lane[19] cpy_core[18:17] cpy_lane[16]


def drive_state(dut, rng):
    """Random state on every input a read-only register shows; returns the expected reads."""
    lane_bits = NUM_CORES * LANES
    st = {"idle": rng.getrandbits(1), "pend": rng.getrandbits(1), "bad": rng.getrandbits(1),
          "count": rng.randrange(WINDOW + 1), "valid": rng.getrandbits(WINDOW),
          "running": rng.getrandbits(WINDOW), "assigned": rng.getrandbits(lane_bits),
          "busy": rng.getrandbits(lane_bits), "sha256": rng.getrandbits(lane_bits),
          "ctx": rng.getrandbits(CONTEXTS), "key": rng.getrandbits(KEYS),
          "kpend": rng.getrandbits(KEYS)}
    dut.disp_idle_i.value = st["idle"]
    dut.disp_issue_pending_i.value = st["pend"]
    dut.disp_bad_job_id_i.value = st["bad"]
    dut.disp_win_count_i.value = st["count"]
    dut.disp_win_valid_i.value = st["valid"]
    dut.disp_win_running_i.value = st["running"]
    dut.disp_lane_assigned_i.value = st["assigned"]
    dut.cl_lane_busy_i.value = st["busy"]
    dut.cl_lane_sha256_i.value = st["sha256"]
    dut.ctx_slot_valid_i.value = st["ctx"]
    dut.key_slot_valid_i.value = st["key"]
    dut.key_slot_pending_i.value = st["kpend"]
    ro = {
        "DISP_STATUS": (ENG_BASE + EREG_DISP_STATUS,
                        st["idle"] | st["pend"] << 1 | st["bad"] << 2 | st["count"] << 8),
        "LANE_BUSY": (ENG_BASE + EREG_LANE_BUSY, st["busy"]),
        "LANE_SHA256": (ENG_BASE + EREG_LANE_SHA256, st["sha256"]),
        "LANE_ASSIGNED": (ENG_BASE + EREG_LANE_ASSIGNED, st["assigned"]),
        "WIN_VALID": (ENG_BASE + EREG_WIN_VALID, st["valid"]),
        "WIN_RUNNING": (ENG_BASE + EREG_WIN_RUNNING, st["running"]),
    }
    ignored = {
        "KEY_STATUS": (REG_KEY_STATUS, st["key"]),
        "KEY_PENDING": (REG_KEY_PENDING, st["kpend"]),
        "CTX_VALID_LO": (REG_CTX_VALID_LO, st["ctx"] & 0xFFFF_FFFF),
        "CTX_VALID_HI": (REG_CTX_VALID_HI, st["ctx"] >> 32),
        "ENT_STATUS": (ENG_BASE + EREG_ENT_STATUS, 0),
    }
    return ro, ignored


async def fault_report(env):
    """One random fault report on a random channel (VERIFY); returns VFY_FAULT_LAST's value."""
    dut, rng = env.dut, env.rng
    pc = rng.randrange(NUM_CORES)
    cc = rng.choice([c for c in range(NUM_CORES) if c != pc])
    pl, cl, k = rng.randrange(2), rng.randrange(2), rng.randrange(NUM_CORES)
    word = (pc << 20) | (pl << 19) | (cc << 17) | (cl << 16) | rng.getrandbits(16)
    await FallingEdge(dut.clk_i)
    dut.vfy_fault_valid_i.value = 1 << k
    dut.vfy_fault_i.value = word << (FAULT_W * k)
    await FallingEdge(dut.clk_i)
    dut.vfy_fault_valid_i.value = 0
    return (1 << 31) | (cl << 6) | (cc << 4) | (pl << 2) | pc


async def access(env, addr, write=False, wdata=0, wstrb=0xF):
    """A CSR access at an absolute offset (the bench's csr() takes engine-window offsets)."""
    return await env.csr(addr - ENG_BASE, write, wdata, wstrb)


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_eng_ro(dut):
    env = EngEnv(dut, seed=0xE6_0501)
    await env.start()
    rng = env.rng
    limit = rng.getrandbits(8 * NUM_CORES)
    await env.write(EREG_TREE_LIMIT, limit)
    await env.write(EREG_CG_CTRL, 1)
    errors = []
    for rnd in range(8):
        ro, ignored = drive_state(dut, rng)
        if VERIFY:
            ro["VFY_FAULT_LAST"] = (ENG_BASE + EREG_VFY_FAULT_LAST, await fault_report(env))
        for table, want_err in ((ro, 1), (ignored, 0)):
            for name, (addr, want) in table.items():
                before, err = await access(env, addr)
                if err or before != want:
                    errors.append(f"round {rnd}: {name} read 0x{before:x} (SLVERR {err}), "
                                  f"0x{want:x} expected before the write")
                value, strb = rng.getrandbits(32), rng.choice([0xF, 0xF, rng.randrange(1, 16)])
                _, err = await access(env, addr, True, value, strb)
                if err != want_err:
                    errors.append(f"round {rnd}: write of 0x{value:08x} (strobes 0x{strb:x}) "
                                  f"to {name} answered {'SLVERR' if err else 'OKAY'}, "
                                  f"{'SLVERR' if want_err else 'OKAY'} expected")
                after, err = await access(env, addr)
                if err or after != want:
                    errors.append(f"round {rnd}: {name} read 0x{after:x} (SLVERR {err}) after "
                                  f"the write of 0x{value:08x}, 0x{want:x} expected")
        if VERIFY:
            for off in VFY_RESERVED:
                value = rng.getrandbits(32)
                _, err = await env.csr(off, True, value)
                if not err:
                    errors.append(f"round {rnd}: write of 0x{value:08x} to the reserved word "
                                  f"0x{off:02x} answered OKAY, SLVERR expected")
    mask = (1 << (8 * NUM_CORES)) - 1
    for name, off, want in (("TREE_LIMIT", EREG_TREE_LIMIT, limit & mask),
                            ("CG_CTRL", EREG_CG_CTRL, 1), ("JOBS_IN", EREG_JOBS_IN, 0),
                            ("JOBS_DONE", EREG_JOBS_DONE, 0),
                            ("JOBS_ABORTED", EREG_JOBS_ABORTED, 0),
                            ("RAS_DROPPED", EREG_RAS_DROPPED, 0)):
        got = await env.read(off)
        if got != want:
            errors.append(f"{name} reads 0x{got:x} after the writes, 0x{want:x} expected")
    if int(dut.cg_disable_o.value) != 1:
        errors.append("cg_disable_o fell during the writes")
    for e in errors[:40]:
        dut._log.error(e)
    assert not errors, f"{len(errors)} errors; first: {errors[0]}"
