#!/usr/bin/env python3
"""Build and run the monitor and power unit tests, from the repository root."""

import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(REPO_ROOT / "dv"))

import simrun  # noqa: E402

SEED = 4401
UNITS = [
    ("avp_monitor", "test_monitor"),
    ("avp_power", "test_power"),
]


def main():
    sim = simrun.sim_from_env()
    build_dir = simrun.build_dir_from_env(REPO_ROOT / "build" / "monitor")
    result = simrun.Result()
    for toplevel, test_module in UNITS:
        result += simrun.run(
            sim=sim,
            toplevel=toplevel,
            sources=[REPO_ROOT / "rtl" / "avp_clock_gate.v", REPO_ROOT / "rtl" / f"{toplevel}.v"],
            includes=[REPO_ROOT / "rtl" / "include"],
            test_module=test_module,
            build_dir=build_dir / sim / toplevel,
            seed=SEED,
            test_dir=Path(__file__).resolve().parent,
        )
    simrun.finish(result)


if __name__ == "__main__":
    main()
