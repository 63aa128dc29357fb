#!/usr/bin/env python3
import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(REPO_ROOT / "dv"))

import simrun  # noqa: E402

SOURCES = [
    REPO_ROOT / "rtl" / "avp_pack.v",
    REPO_ROOT / "rtl" / "avp_out_fifo.v",
    REPO_ROOT / "rtl" / "avp_axis_buf.v",
    REPO_ROOT / "rtl" / "avp_clock_gate.v",
    REPO_ROOT / "rtl" / "avp_ram_1r1w.v",
]
SEED = 5302


def main():
    sim = simrun.sim_from_env()
    build_dir = simrun.build_dir_from_env(REPO_ROOT / "build" / "pack") / sim
    result = simrun.run(
        sim=sim,
        toplevel="avp_pack",
        sources=SOURCES,
        includes=[REPO_ROOT / "rtl" / "include"],
        test_module="test_pack",
        build_dir=build_dir,
        seed=SEED,
        test_dir=Path(__file__).resolve().parent,
    )
    simrun.finish(result)


if __name__ == "__main__":
    main()
