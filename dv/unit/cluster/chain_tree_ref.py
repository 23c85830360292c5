"""Expected CHAIN and TREE results, written from the interface contract ("Descriptor rules":
CHAIN steps over a patched template, TREE as the left-balanced tree of RFC 6962 section 2.1),
with every hash from hashlib / pycryptodome (ref_digest.library_digest) over prefix || T, and
the parameter words of hce_chain_params_t and hce_tree_params_t."""

from ref_digest import library_digest


def chain_params(steps, ctr_off0, ctr_off1, ctr_width, fb_off, fb_len, ctr_start):
    return (steps | ctr_off0 << 8 | ctr_off1 << 16 | ctr_width << 24 | fb_off << 32 |
            fb_len << 40 | ctr_start << 64)


def tree_params(leaf_count, child_off, height_off, index_off, node_len, stack_limit=0,
                scratch=0):
    return (leaf_count | child_off << 24 | height_off << 32 | index_off << 40 |
            node_len << 48 | stack_limit << 56 | scratch << 64)


def chain_templates(tmpl, steps, ctr_off0, ctr_off1, ctr_width, fb_off, fb_len, ctr_start,
                    step_out):
    """T_0 .. T_{steps-1}; step_out(i, T_i) gives step i's output (its first fb_len bytes feed
    step i + 1)."""
    temps = []
    prev = None
    for i in range(steps):
        t = bytearray(tmpl)
        if i:
            t[fb_off:fb_off + fb_len] = prev[:fb_len]
        ctr = ((ctr_start + i) % (1 << (8 * ctr_width))).to_bytes(ctr_width, "big")
        t[ctr_off0:ctr_off0 + ctr_width] = ctr
        if ctr_off1 != 0xFF:
            t[ctr_off1:ctr_off1 + ctr_width] = ctr
        temps.append(bytes(t))
        prev = step_out(i, bytes(t))
    return temps, prev


def chain_result(alg, prefix, tmpl, steps, ctr_off0, ctr_off1, ctr_width, fb_off, fb_len,
                 ctr_start, out_len):
    """The last step's out_len bytes."""
    def out(i, t):
        n = out_len if i == steps - 1 else max(fb_len, 1)
        return library_digest(alg, prefix + t, n)
    _, last = chain_templates(tmpl, steps, ctr_off0, ctr_off1, ctr_width, fb_off, fb_len,
                              ctr_start, out)
    return last


def tree_root(alg, prefix, tmpl, leaves, node_len, child_off, height_off, index_off):
    """MTH(D[0:n]) with node(a, h, left, right) = H(prefix || T)[:node_len]."""
    def node(a, h, left, right):
        t = bytearray(tmpl)
        t[child_off:child_off + node_len] = left
        t[child_off + node_len:child_off + 2 * node_len] = right
        if height_off != 0xFF:
            t[height_off] = h + 1
        if index_off != 0xFF:
            t[index_off:index_off + 4] = (a >> (h + 1)).to_bytes(4, "big")
        return library_digest(alg, prefix + bytes(t), node_len)

    def mth(a, n):
        if n == 1:
            return leaves[a]
        k = 1
        while k * 2 < n:
            k *= 2
        h = k.bit_length() - 1
        return node(a, h, mth(a, k), mth(a + k, n - k))

    return mth(0, len(leaves))
