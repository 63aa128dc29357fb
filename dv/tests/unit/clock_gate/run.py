#!/usr/bin/env python3
import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[3]
TOPLEVEL = "clock_gate_tb"
SOURCES = ["rtl/avp_clock_gate.v", "dv/tests/unit/clock_gate/clock_gate_tb.v"]
SEED = 1


def main():
    sim = os.environ.get("SIM", "verilator")
    build_dir = Path(os.environ.get("BUILD_DIR", ROOT / "build" / "clock_gate")).resolve()
    build_args = ["--assert", "-Wno-SYNCASYNCNET"] if sim == "verilator" else []

    runner = get_runner(sim)
    runner.build(
        sources=[ROOT / source for source in SOURCES],
        hdl_toplevel=TOPLEVEL,
        build_dir=build_dir,
        build_args=build_args,
        waves=False,
    )
    results = runner.test(
        test_module="test_clock_gate",
        hdl_toplevel=TOPLEVEL,
        test_dir=HERE,
        build_dir=build_dir,
        results_xml=str(build_dir / "results.xml"),
        seed=SEED,
        extra_env={"CLOCK_GATE_TRACE": str(build_dir / "trace.txt")},
        waves=False,
    )
    total, failed = get_results(results)
    print(f"{total - failed} passed, {failed} failed")
    return 1 if failed or total == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
