#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import unit_runner  # noqa: E402

SEED = 5302
SOURCES = [
    "rtl/avp_pack.v",
    "rtl/avp_out_fifo.v",
    "rtl/avp_axis_buf.v",
    "rtl/avp_clock_gate.v",
    "rtl/avp_ram_1r1w.v",
]
RUNS = [("avp_pack", "test_pack", SOURCES)]

if __name__ == "__main__":
    unit_runner.main(Path(__file__).parent, SEED, RUNS)
