#!/usr/bin/env python3
import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[3]
TOPLEVEL = "avp_vertex"
SOURCES = [
    "rtl/avp_clock_gate.v",
    "rtl/avp_hist_bank.v",
    "rtl/avp_vertex_argmax.v",
    "rtl/avp_vertex.v",
    "dv/checkers/avp_vertex_chk.sv",
]
SEED = 1


def main():
    sim = os.environ.get("SIM", "verilator")
    build_dir = Path(os.environ.get("BUILD_DIR", ROOT / "build" / "vertex")).resolve()
    build_args = ["--assert", "-Wno-SYNCASYNCNET"] if sim == "verilator" else []

    runner = get_runner(sim)
    runner.build(
        sources=[ROOT / source for source in SOURCES],
        includes=[ROOT / "rtl" / "include"],
        hdl_toplevel=TOPLEVEL,
        build_dir=build_dir,
        build_args=build_args,
        waves=False,
    )
    results = runner.test(
        test_module="test_vertex",
        hdl_toplevel=TOPLEVEL,
        test_dir=HERE,
        build_dir=build_dir,
        results_xml=str(build_dir / "results.xml"),
        seed=SEED,
        waves=False,
    )
    total, failed = get_results(results)
    print(f"{total - failed} passed, {failed} failed")
    return 1 if failed or total == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
