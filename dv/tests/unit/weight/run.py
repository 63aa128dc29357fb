#!/usr/bin/env python3
"""Build and run the weight unit tests, from the repository root."""

import os
import pathlib
import sys
import xml.etree.ElementTree as ET

from cocotb_tools.runner import get_runner

UNIT = "avp_weight"
SEED = 5502

ROOT = pathlib.Path.cwd()
TEST_DIR = pathlib.Path(__file__).resolve().parent
SOURCES = [
    "rtl/avp_ram_1rw.v",
    "rtl/avp_weight.v",
    "dv/checkers/avp_weight_chk.sv",
]


def count_results(xml_path):
    passed = 0
    failed = 0
    for case in ET.parse(xml_path).getroot().iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
        else:
            passed += 1
    return passed, failed


def main():
    sys.dont_write_bytecode = True
    sys.path.insert(0, str(TEST_DIR))
    sim = os.environ.get("SIM", "verilator")
    build_dir = pathlib.Path(os.environ.get("BUILD_DIR", "build/weight")).resolve()
    build_args = []
    plusargs = []
    if sim == "verilator":
        build_args = ["--assert", "--x-assign", "unique", "--x-initial", "unique"]
        plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"]
    try:
        passed, failed = run(sim, build_dir, build_args, plusargs)
    except (RuntimeError, OSError, ET.ParseError) as error:
        print(f"run failed: {error}")
        passed, failed = 0, 1
    if passed + failed == 0:
        failed = 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def run(sim, build_dir, build_args, plusargs):
    runner = get_runner(sim)
    runner.build(
        sources=[ROOT / path for path in SOURCES],
        includes=[ROOT / "rtl/include"],
        hdl_toplevel=UNIT,
        build_args=build_args,
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        waves=False,
        always=True,
    )
    results = runner.test(
        test_module="test_weight",
        hdl_toplevel=UNIT,
        test_dir=build_dir,
        build_dir=build_dir,
        seed=SEED,
        plusargs=plusargs,
        extra_env={"PYTHONDONTWRITEBYTECODE": "1"},
        waves=False,
    )
    return count_results(results)


if __name__ == "__main__":
    sys.exit(main())
