"""One padding job of the bench: the start fields of hce_pad_job_t and the input streams."""

from dataclasses import dataclass, field

from pad_frames import ALG_CODE

MAC_NONE, MAC_IPAD, MAC_OPAD, MAC_KMAC = 0, 1, 2, 3
PFX_SRC_AUX, PFX_SRC_KEY = 0, 1


def byte_words(data):
    """A read segment as the sequencer delivers it: 8 bytes per word but the last, byte 0 in
    bits 7:0, last set on the final word. An empty segment has no word."""
    words = []
    for i in range(0, len(data), 8):
        chunk = data[i:i + 8]
        words.append((int.from_bytes(chunk, "little"), len(chunk), i + 8 >= len(data)))
    return words


@dataclass
class PadJob:
    lane: int
    alg: str
    msg: bytes = b""
    aux: bytes = b""  # auxiliary segment before the message (cSHAKE N || S, KMAC S)
    key: bytes = b""  # key-port bytes (HMAC, KMAC)
    mac: int = MAC_NONE
    kmac_tail: bool = False
    kmac_l: int = 0
    part: bool = False
    resume: bool = False
    rebase: bool = False
    xof_plain: bool = False
    # cSHAKE recipe (mac = MAC_NONE)
    pfx_enable: bool = False
    pfx_enc_rate: bool = False
    pfx_enc0: bool = False
    pfx_enc1: bool = False
    pfx_len0: int = 0
    pfx_len1: int = 0
    pfx_src: int = PFX_SRC_AUX
    pfx_xor: int = 0
    pfx_fill: int = 0
    # filled in by the environment
    blocks: list = field(default_factory=list)  # (bytes, final) in capture order
    name: str = ""

    def fields(self):
        """Values of the harness's job ports."""
        return {
            "job_alg_i": ALG_CODE[self.alg],
            "job_xof_plain_i": int(self.xof_plain),
            "job_src_empty_i": int(len(self.msg) == 0),
            "job_resume_i": int(self.resume),
            "job_part_i": int(self.part),
            "pfx_enable_i": int(self.pfx_enable),
            "pfx_enc_rate_i": int(self.pfx_enc_rate),
            "pfx_enc0_i": int(self.pfx_enc0),
            "pfx_enc1_i": int(self.pfx_enc1),
            "pfx_len0_i": self.pfx_len0,
            "pfx_len1_i": self.pfx_len1,
            "pfx_src_i": self.pfx_src,
            "pfx_xor_byte_i": self.pfx_xor,
            "pfx_fill_byte_i": self.pfx_fill,
            "job_mac_i": self.mac,
            "job_key_len_i": len(self.key),
            "job_s_len_i": len(self.aux) if self.mac == MAC_KMAC else 0,
            "job_kmac_tail_i": int(self.kmac_tail),
            "job_kmac_l_i": self.kmac_l,
            "job_rebase_i": int(self.rebase),
        }

    def seq_words(self):
        return byte_words(self.aux) + byte_words(self.msg)

    def key_words(self):
        return byte_words(self.key)

    def stream(self):
        return b"".join(b for b, _ in self.blocks)

    def finals(self):
        return [f for _, f in self.blocks]

    def describe(self):
        return (self.name or
                f"{self.alg} lane {self.lane} mac {self.mac} msg {len(self.msg)} aux "
                f"{len(self.aux)} key {len(self.key)} L {self.kmac_l} part {int(self.part)} "
                f"resume {int(self.resume)} rebase {int(self.rebase)}")


def cshake_job(lane, alg, msg, n, s):
    """A cSHAKE job as the cluster controller frames it: N || S in one auxiliary segment, all
    three encodings; empty N and S is plain SHAKE (no prefix, suffix 0x1F)."""
    plain = not n and not s
    return PadJob(lane=lane, alg=alg, msg=msg, aux=n + s, xof_plain=plain,
                  pfx_enable=not plain, pfx_enc_rate=True, pfx_enc0=True, pfx_enc1=True,
                  pfx_len0=len(n), pfx_len1=len(s))


def kmac_job(lane, alg, msg, key, s, l_bits, tail=True):
    return PadJob(lane=lane, alg=alg, msg=msg, aux=s, key=key, mac=MAC_KMAC, kmac_tail=tail,
                  kmac_l=l_bits)


def hmac_job(lane, alg, msg, key, outer=False):
    return PadJob(lane=lane, alg=alg, msg=msg, key=key, mac=MAC_OPAD if outer else MAC_IPAD)
