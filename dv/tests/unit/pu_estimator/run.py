#!/usr/bin/env python3
import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(REPO_ROOT / "dv"))

import simrun  # noqa: E402

SEED = 5514
SOURCES = [
    "rtl/avp_clock_gate.v",
    "rtl/avp_recip_rom.v",
    "rtl/avp_count_rom.v",
    "rtl/avp_pu_fold.v",
    "rtl/avp_pu_estimator.v",
]


def main():
    sim = simrun.sim_from_env()
    build_root = simrun.build_dir_from_env(REPO_ROOT / "build" / "pu_estimator") / sim
    missing = [source for source in SOURCES if not (REPO_ROOT / source).is_file()]
    if missing:
        for source in missing:
            print(f"missing design file {source}")
        simrun.finish(simrun.Result(failed=["test_pu_estimator.sources"]))
    result = simrun.run(
        sim=sim,
        toplevel="avp_pu_estimator",
        sources=[REPO_ROOT / source for source in SOURCES],
        includes=[REPO_ROOT / "rtl" / "include"],
        test_module="test_pu_estimator",
        build_dir=build_root / "test_pu_estimator",
        seed=SEED,
        test_dir=Path(__file__).resolve().parent,
    )
    simrun.finish(result)


if __name__ == "__main__":
    main()
