#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import unit_runner  # noqa: E402

SEED = 5730
SOURCES = [
    "rtl/avp_clock_gate.v",
    "rtl/avp_recip_rom.v",
    "rtl/avp_median_sort.v",
    "rtl/avp_median_calc.v",
    "rtl/avp_pu_sumset.v",
    "rtl/avp_median.v",
]
RUNS = [("avp_median", "test_median", SOURCES)]

if __name__ == "__main__":
    unit_runner.main(Path(__file__).parent, SEED, RUNS)
