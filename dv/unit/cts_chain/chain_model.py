"""Chain-step messages written from the interface contract (section "Chain, tree, key and MAC
channels", Descriptor rules / CHAIN), independent of the RTL.

Step i = 0..steps-1 hashes prefix || T_i. T_0 is the template with the counter patched; T_i
(i >= 1) is the template with bytes fb_off..fb_off+fb_len-1 replaced by the first fb_len bytes
of step i-1's output, then the counter patched. The counter (ctr_start + i) mod 2^(8 ctr_width)
is written big-endian in ctr_width bytes at ctr_off0 and, unless 0xFF, at ctr_off1 (after
ctr_off0, so its bytes win where the two overlap); counter bytes win over feedback bytes.
Step outputs come from hashlib / pycryptodome over prefix || T_i (the squeeze words of a real
step), so the feedback is what the engine would feed back.
"""

from ref_digest import library_digest

CTR_UNUSED = 0xFF


def counter_bytes(ctr_start, step, width):
    return ((ctr_start + step) % (1 << (8 * width))).to_bytes(width, "big")


def patch(tmpl, step, p, prev_out):
    t = bytearray(tmpl)
    if prev_out is not None:
        t[p["fb_off"]:p["fb_off"] + p["fb_len"]] = prev_out[:p["fb_len"]]
    cb = counter_bytes(p["ctr_start"], step, p["ctr_width"])
    for off in (p["ctr_off0"], p["ctr_off1"]):
        if off != CTR_UNUSED:
            t[off:off + p["ctr_width"]] = cb
    return bytes(t)


def step_output(alg, prefix, msg, nbytes):
    return library_digest(alg, prefix + msg, nbytes)


def chain_messages(alg, prefix, tmpl, p, digest_bytes):
    """Messages T_0..T_{steps-1} and the feedback bytes of steps 0..steps-2."""
    msgs = []
    fbs = []
    prev = None
    for i in range(p["steps"]):
        t = patch(tmpl, i, p, prev)
        msgs.append(t)
        prev = step_output(alg, prefix, t, digest_bytes)
        if i < p["steps"] - 1:
            fbs.append(prev[:p["fb_len"]])
    return msgs, fbs


def squeeze_words(data):
    """Squeeze output words of one command from skip 0: (word, nbytes), 8 bytes each but the
    last, byte 0 in bits 7:0, bytes above nbytes zero."""
    out = []
    for off in range(0, len(data), 8):
        chunk = data[off:off + 8]
        out.append((int.from_bytes(chunk, "little"), len(chunk)))
    return out


def pack_params(p):
    """hce_chain_params_t (descriptor bytes 48-63) as an integer, byte 48 in bits 7:0."""
    return (p["steps"] | p["ctr_off0"] << 8 | p["ctr_off1"] << 16 | p["ctr_width"] << 24 |
            p["fb_off"] << 32 | p["fb_len"] << 40 | p["ctr_start"] << 64)
