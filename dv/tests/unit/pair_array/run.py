#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import unit_runner  # noqa: E402

SEED = 20262
SOURCES = [
    "rtl/avp_clock_gate.v",
    "rtl/avp_recip_rom.v",
    "rtl/avp_pair_engine.v",
    "rtl/avp_pair_row.v",
    "rtl/avp_pair_array.v",
]
RUNS = [("avp_pair_array", "test_pair_array", SOURCES)]

if __name__ == "__main__":
    unit_runner.main(Path(__file__).parent, SEED, RUNS)
