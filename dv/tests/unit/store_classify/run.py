#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import unit_runner  # noqa: E402

SEED = 1
RUNS = [
    ("avp_event_store", "test_event_store", ["rtl/avp_clock_gate.v", "rtl/avp_event_store.v"]),
    (
        "store_classify_tb",
        "test_store_classify",
        [
            "rtl/avp_clock_gate.v",
            "rtl/avp_event_store.v",
            "rtl/avp_classify.v",
            "dv/tests/unit/store_classify/store_classify_tb.v",
        ],
    ),
]

if __name__ == "__main__":
    unit_runner.main(Path(__file__).parent, SEED, RUNS)
