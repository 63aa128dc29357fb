#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import unit_runner  # noqa: E402

SEED = 5301
SOURCES = [
    "rtl/avp_sort.v",
    "rtl/avp_sort_array.v",
    "rtl/avp_chg_fifo.v",
    "rtl/avp_clock_gate.v",
]
RUNS = [("avp_sort", "test_sort", SOURCES)]

if __name__ == "__main__":
    unit_runner.main(Path(__file__).parent, SEED, RUNS)
