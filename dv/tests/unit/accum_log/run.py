#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import unit_runner  # noqa: E402

SEED = 5501
SOURCES = [
    "rtl/avp_clock_gate.v",
    "rtl/avp_log_rom.v",
    "rtl/avp_ptab_rom.v",
    "rtl/avp_accum_log.v",
]
RUNS = [
    ("avp_accum_log", "test_accum_log", SOURCES),
    ("avp_accum_log", "test_accum_carry", SOURCES),
]

if __name__ == "__main__":
    unit_runner.main(Path(__file__).parent, SEED, RUNS)
