"""Parameters of the build under test (from the Makefile's CONFIG); no test in this file."""

import os

CONFIGS = {
    "dc": {"num_queues": 8, "beat_bytes": 16, "window": 16, "num_contexts": 64, "num_keys": 16},
    "sb": {"num_queues": 2, "beat_bytes": 8, "window": 4, "num_contexts": 4, "num_keys": 2},
    # Datacenter-RoT with the recomputation option (VERIFY=1)
    "dcv": {"num_queues": 8, "beat_bytes": 16, "window": 16, "num_contexts": 64, "num_keys": 16,
            "verify": True},
}

PARAMS = CONFIGS[os.environ.get("HCE_CONFIG", "dc")]
