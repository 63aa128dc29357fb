import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO_ROOT / "dv"))

import simrun  # noqa: E402

INCLUDES = [REPO_ROOT / "rtl" / "include"]


def main(test_dir, seed, runs):
    """Build and run each (toplevel, test module, sources) of runs, then exit with the suite's result.

    Sources are paths from the repository root. Every test module builds in
    its own folder below BUILD_DIR/<simulator>.
    """
    test_dir = Path(test_dir).resolve()
    sim = simrun.sim_from_env()
    build_root = simrun.build_dir_from_env(REPO_ROOT / "build" / test_dir.name) / sim
    result = simrun.Result()
    for toplevel, test_module, sources in runs:

        # A missing design file fails by name rather than as a build error
        missing = [source for source in sources if not (REPO_ROOT / source).is_file()]
        if missing:
            for source in missing:
                print(f"missing design file {source}")
            result.failed.append(f"{test_module}.sources")
            continue

        result += simrun.run(
            sim=sim,
            toplevel=toplevel,
            sources=[REPO_ROOT / source for source in sources],
            includes=INCLUDES,
            test_module=test_module,
            build_dir=build_root / test_module,
            seed=seed,
            test_dir=test_dir,
        )
    simrun.finish(result)
