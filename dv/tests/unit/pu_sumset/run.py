#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import unit_runner  # noqa: E402

SEED = 6127
SOURCES = [
    "rtl/avp_clock_gate.v",
    "rtl/avp_pu_sumset.v",
    "dv/tests/unit/pu_sumset/pu_sumset_tb.v",
]
RUNS = [("pu_sumset_tb", "test_pu_sumset", SOURCES)]

if __name__ == "__main__":
    unit_runner.main(Path(__file__).parent, SEED, RUNS)
