#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import unit_runner  # noqa: E402

SEED = 4401
RUNS = [
    ("avp_monitor", "test_monitor", ["rtl/avp_clock_gate.v", "rtl/avp_monitor.v"]),
    ("avp_power", "test_power", ["rtl/avp_clock_gate.v", "rtl/avp_power.v"]),
]

if __name__ == "__main__":
    unit_runner.main(Path(__file__).parent, SEED, RUNS)
