#!/usr/bin/env python3
import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(REPO_ROOT / "dv"))

import simrun  # noqa: E402

TEST_DIR = Path(__file__).resolve().parent
SOURCES = [
    REPO_ROOT / "rtl" / "avp_recip_rom.v",
    REPO_ROOT / "rtl" / "avp_pair_engine.v",
    TEST_DIR / "tb_pair_engine.v",
]
SEED = 20261


def main():
    sim = simrun.sim_from_env()
    build_dir = simrun.build_dir_from_env(REPO_ROOT / "build" / "pair_engine") / sim
    result = simrun.run(
        sim=sim,
        toplevel="tb_pair_engine",
        sources=SOURCES,
        includes=[REPO_ROOT / "rtl" / "include"],
        test_module="test_pair_engine",
        build_dir=build_dir,
        seed=SEED,
        test_dir=TEST_DIR,
    )
    simrun.finish(result)


if __name__ == "__main__":
    main()
