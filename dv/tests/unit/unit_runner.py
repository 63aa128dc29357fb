import argparse
import os
import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO_ROOT / "dv"))

import simrun  # noqa: E402

INCLUDES = [REPO_ROOT / "rtl" / "include"]


def main(test_dir, seed, runs):
    """Build and run each (toplevel, test module, sources) of runs, then exit with the suite's result.

    Sources are paths from the repository root. Every test module builds in
    its own folder below BUILD_DIR/<simulator>. With --macros (or
    UNIT_MACROS=1) only the test modules whose sources hold a RAM wrapper run,
    with AVP_RAM_MACROS defined and the macro models added.
    """
    parser = argparse.ArgumentParser(description=f"Unit tests of {Path(test_dir).name}.")
    parser.add_argument("--macros", action="store_true", default=os.environ.get("UNIT_MACROS") == "1",
                        help="map the RAM wrappers to the macro models (also UNIT_MACROS=1)")
    args = parser.parse_args()

    test_dir = Path(test_dir).resolve()
    sim = simrun.sim_from_env()
    default_build = REPO_ROOT / "build" / (test_dir.name + ("_macros" if args.macros else ""))
    build_root = simrun.build_dir_from_env(default_build) / sim
    result = simrun.Result()

    # A unit without a RAM wrapper has nothing to run with the macros, which fails rather than passing empty
    if args.macros:
        runs = [(toplevel, test_module,
                 sources + [simrun.MACRO_MODELS[source] for source in sources if source in simrun.MACRO_MODELS])
                for toplevel, test_module, sources in runs
                if any(source in simrun.MACRO_MODELS for source in sources)]
        if not runs:
            print(f"no test module of {test_dir.name} builds a RAM wrapper")
            simrun.finish(simrun.Result(failed=[f"{test_dir.name}.no_ram_wrapper"]))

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
            defines={"AVP_RAM_MACROS": 1} if args.macros else None,
            seed=seed,
            test_dir=test_dir,
        )
    simrun.finish(result)
