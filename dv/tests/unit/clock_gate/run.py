#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import unit_runner  # noqa: E402

SEED = 1
SOURCES = [
    "rtl/avp_clock_gate.v",
    "dv/tests/unit/clock_gate/clock_gate_tb.v",
]
RUNS = [("clock_gate_tb", "test_clock_gate", SOURCES)]

if __name__ == "__main__":
    unit_runner.main(Path(__file__).parent, SEED, RUNS)
