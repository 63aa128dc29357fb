#!/usr/bin/env python3
import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(REPO_ROOT / "dv"))

import simrun  # noqa: E402

SOURCES = [
    REPO_ROOT / "rtl" / "avp_clock_gate.v",
    REPO_ROOT / "rtl" / "avp_link_rx.v",
    REPO_ROOT / "rtl" / "avp_lane_rx.v",
    REPO_ROOT / "rtl" / "avp_crc32_64.v",
]
INCLUDES = [REPO_ROOT / "rtl" / "include"]
SEED = 1


def main():
    sim = simrun.sim_from_env()
    build_dir = simrun.build_dir_from_env(REPO_ROOT / "build" / "link_rx") / sim
    result = simrun.run(
        sim,
        toplevel="avp_link_rx",
        sources=SOURCES,
        includes=INCLUDES,
        test_module="test_link_rx",
        build_dir=build_dir,
        seed=SEED,
    )
    simrun.finish(result)


if __name__ == "__main__":
    main()
