#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import unit_runner  # noqa: E402

SEED = 20261
SOURCES = [
    "rtl/avp_recip_rom.v",
    "rtl/avp_pair_engine.v",
    "dv/tests/unit/pair_engine/tb_pair_engine.v",
]
RUNS = [("tb_pair_engine", "test_pair_engine", SOURCES)]

if __name__ == "__main__":
    unit_runner.main(Path(__file__).parent, SEED, RUNS)
