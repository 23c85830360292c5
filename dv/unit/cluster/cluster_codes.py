"""Encodings of hce_pkg used by the cluster bench beyond those of the core bench (hce_codes):
key-store requests, the key and stack statuses, and the pass kinds of the chain and tree
sequencer (typed from the package's enums)."""

# hce_key_req_op_e
KEY_REQ_ACQUIRE = 0
KEY_REQ_FETCH = 1
KEY_REQ_RELEASE = 2

# hce_status_e
ST_STACK_ECC = 0x07
ST_KEY_EMPTY = 0x0A
ST_KEY_POLICY = 0x0B
ST_KEY_ZEROIZED = 0x0C
ST_KEY_ECC = 0x0D

# hce_pass_init_e
PASS_INIT_IV = 0
PASS_INIT_RESTORE = 1
PASS_INIT_MID = 2
