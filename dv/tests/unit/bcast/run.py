#!/usr/bin/env python3
import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(REPO_ROOT / "dv"))

import simrun  # noqa: E402

SOURCES = [
    REPO_ROOT / "rtl" / "avp_clock_gate.v",
    REPO_ROOT / "rtl" / "avp_bcast_place.v",
    REPO_ROOT / "rtl" / "avp_bcast_bins.v",
    REPO_ROOT / "rtl" / "avp_bcast_slot.v",
    REPO_ROOT / "rtl" / "avp_bcast_nbr.v",
    REPO_ROOT / "rtl" / "avp_bcast_beat.v",
    REPO_ROOT / "rtl" / "avp_bcast.v",
]
SEED = 20263


def main():
    sim = simrun.sim_from_env()
    build_root = simrun.build_dir_from_env(REPO_ROOT / "build" / "bcast") / sim
    result = simrun.run(
        sim=sim,
        toplevel="avp_bcast",
        sources=SOURCES,
        includes=[REPO_ROOT / "rtl" / "include"],
        test_module="test_bcast",
        build_dir=build_root,
        seed=SEED,
        test_dir=Path(__file__).resolve().parent,
    )
    simrun.finish(result)


if __name__ == "__main__":
    main()
