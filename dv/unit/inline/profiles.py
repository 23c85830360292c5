"""Stream profiles used by the inline-unit tests (one table, several tests)."""

from tb_inline import APPEND, RECORD, Profile

# tid: profile. Disabled (8) and unknown (9: algorithm code 6, 14: HMAC in this bench's HASH
# set is not used) TIDs give STREAM_TID.
RANDOM_PROFILES = {
    0: Profile(mode=APPEND, alg=1),
    1: Profile(mode=APPEND, alg=3),
    2: Profile(mode=RECORD, alg=1),
    3: Profile(mode=APPEND, alg=9),
    4: Profile(mode=APPEND, alg=12, out_len=100),
    5: Profile(mode=RECORD, alg=11),
    6: Profile(mode=APPEND, alg=0),
    7: Profile(mode=APPEND, alg=13, out_len=256),
    8: Profile(enable=0),
    9: Profile(alg=6),
    10: Profile(mode=APPEND, alg=2, max_len=3000),
    11: Profile(mode=RECORD, alg=4, max_len=2000),
    12: Profile(mode=APPEND, alg=10),
    13: Profile(mode=APPEND, alg=5),
    14: Profile(mode=APPEND, alg=8, out_len=29),
    15: Profile(mode=APPEND, alg=13, out_len=20),
}


def load(env, table=RANDOM_PROFILES):
    for tid, prof in table.items():
        env.set_profile(tid, prof)
