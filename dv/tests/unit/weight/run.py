#!/usr/bin/env python3
import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(REPO_ROOT / "dv"))

import simrun  # noqa: E402

SEED = 5502
RUNS = [
    (
        "avp_weight",
        "test_weight",
        [
            "rtl/avp_clock_gate.v",
            "rtl/avp_ram_1rw.v",
            "rtl/avp_weight.v",
        ],
    ),
]


def main():
    sim = simrun.sim_from_env()
    build_root = simrun.build_dir_from_env(REPO_ROOT / "build" / "weight") / sim
    result = simrun.Result()
    for toplevel, test_module, sources in RUNS:
        result += simrun.run(
            sim=sim,
            toplevel=toplevel,
            sources=[REPO_ROOT / source for source in sources],
            includes=[REPO_ROOT / "rtl" / "include"],
            test_module=test_module,
            build_dir=build_root / test_module,
            seed=SEED,
            test_dir=Path(__file__).resolve().parent,
        )
    simrun.finish(result)


if __name__ == "__main__":
    main()
