#!/usr/bin/env python3
"""Build and run the configuration unit tests, from the repository root."""

import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(REPO_ROOT / "dv"))

import simrun  # noqa: E402

SEED = 3301
SOURCES = [
    REPO_ROOT / "rtl" / "avp_clock_gate.v",
    REPO_ROOT / "rtl" / "avp_config.v",
    REPO_ROOT / "rtl" / "avp_config_rec.v",
]


def main():
    sim = simrun.sim_from_env()
    build_dir = simrun.build_dir_from_env(REPO_ROOT / "build" / "config")
    result = simrun.run(
        sim=sim,
        toplevel="avp_config",
        sources=SOURCES,
        includes=[REPO_ROOT / "rtl" / "include"],
        test_module="test_config",
        build_dir=build_dir / sim,
        seed=SEED,
        test_dir=Path(__file__).resolve().parent,
    )
    simrun.finish(result)


if __name__ == "__main__":
    main()
