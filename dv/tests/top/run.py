#!/usr/bin/env python3
import argparse
import os
import re
import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO_ROOT / "dv"))

import simrun  # noqa: E402

TOP = "avp_top"
FILE_LIST = Path("rtl") / "avp_top.f"
# The random regressions have suites of their own, every other module is directed
RANDOM = ["test_random", "test_random_recovery"]

# RAM MACROS
# With --macros the RAM wrappers take the PDK macro models that synthesis maps
# them to. The macro suite runs these tests, by module and test name.
MACRO_TESTS = {
    "test_top": ["DefaultModeOccupancies", "CdfBankSwap", "OutputBackpressure"],
    "test_interface": ["TableReadAcrossSwap", "ShadowBankFreeAfterSwap"],
    "test_median": ["FullSlotsMedian"],
    "test_ram": ["CdfEveryEntry", "CdfQuartersBothLanes", "DelayBufferFullRegions"],
}


def test_names(module):
    text = (Path(__file__).parent / f"{module}.py").read_text()
    return re.findall(r"^@pyuvm\.test\(.*\)\nclass (\w+)\(", text, re.M)


def main():
    parser = argparse.ArgumentParser(description="Top-level cocotb tests of the block.")
    parser.add_argument("tests", nargs="*", help="test names to run alone (default: all)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--module", default=os.environ.get("TOP_MODULE", "directed"),
                        help="one test module, directed for every module but the random regressions, random "
                        "for those, or macros for the tests of the macro suite")
    parser.add_argument("--macros", action="store_true", default=os.environ.get("TOP_MACROS") == "1",
                        help="map the RAM wrappers to the macro models (also TOP_MACROS=1)")
    args = parser.parse_args()
    directed = sorted(path.stem for path in Path(__file__).parent.glob("test_*.py") if path.stem not in RANDOM)
    modules = {"directed": directed, "random": RANDOM, "macros": sorted(MACRO_TESTS)}.get(args.module, [args.module])

    # Tests of a module that the suite names one by one
    def module_tests(module):
        return MACRO_TESTS[module] if args.module == "macros" else test_names(module)

    # A shard "i/N" takes every N-th test of the modules, starting with the i-th
    tests = args.tests
    shard = os.environ.get("TOP_SHARD")
    if shard and not tests:
        index, count = (int(part) for part in shard.split("/"))
        tests = [name for module in modules for name in module_tests(module)][index - 1::count]
        if not tests:
            simrun.finish(simrun.Result(failed=[f"top.empty_shard_{index}_of_{count}"]))

    # The macro suite names its tests, so a run of the whole suite passes them on
    if args.module == "macros" and not tests:
        tests = [name for module in modules for name in module_tests(module)]

    sim = simrun.sim_from_env()
    build_dir = simrun.build_dir_from_env("build/top_macros" if args.macros else "build/top")
    if "BUILD_DIR" not in os.environ:
        build_dir = build_dir / sim

    # DESIGN
    # simrun binds the checker of every listed module, the same set as the checker list
    if not (REPO_ROOT / FILE_LIST).is_file():
        print(f"design file list {FILE_LIST} is missing")
        simrun.finish(simrun.Result(failed=["top.file_list"]))
    sources, includes = simrun.filelist_sources(FILE_LIST)
    if args.macros:
        sources += [REPO_ROOT / model for model in simrun.MACRO_MODELS.values()]
    missing = [source for source in sources if not source.is_file()]
    if missing:
        for source in missing:
            print(f"missing design file {source.relative_to(REPO_ROOT)}")
        simrun.finish(simrun.Result(failed=["top.sources"]))

    result = simrun.run(
        sim=sim,
        toplevel=TOP,
        sources=sources,
        includes=includes or [REPO_ROOT / "rtl" / "include"],
        test_module=",".join(modules),
        build_dir=build_dir,
        seed=args.seed,
        test_dir=Path(__file__).resolve().parent,
        defines={"AVP_RAM_MACROS": 1} if args.macros else None,
        testcase=tests or None,
        model_dir=os.environ.get("MODEL_DIR"),
        optimize=True,
    )

    # A test that never reports, such as one lost when the simulator stops early, fails by name
    reported = {entry.split()[0].rsplit(".", 1)[-1] for entry in result.passed + result.failed + result.skipped}
    expected = tests or [name for module in modules for name in module_tests(module)]
    for name in expected:
        if name not in reported:
            print(f"simrun: top.missing_{name}: no result for {name} in results.xml")
            result.failed.append(f"top.missing_{name}")
    simrun.finish(result)


if __name__ == "__main__":
    main()
