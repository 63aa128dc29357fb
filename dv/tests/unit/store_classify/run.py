#!/usr/bin/env python3
import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[3]
SEED = 1

# Toplevel, its sources and its test module
BENCHES = [
    (
        "avp_event_store",
        ["rtl/avp_clock_gate.v", "rtl/avp_event_store.v", "dv/checkers/avp_event_store_chk.sv"],
        "test_event_store",
    ),
    (
        "store_classify_tb",
        [
            "rtl/avp_clock_gate.v",
            "rtl/avp_event_store.v",
            "rtl/avp_classify.v",
            "dv/checkers/avp_event_store_chk.sv",
            "dv/checkers/avp_classify_chk.sv",
            "dv/tests/unit/store_classify/store_classify_tb.v",
        ],
        "test_store_classify",
    ),
]


def main():
    sim = os.environ.get("SIM", "verilator")
    build_root = Path(os.environ.get("BUILD_DIR", ROOT / "build" / "store_classify")).resolve()
    build_args = ["--assert", "-Wno-SYNCASYNCNET"] if sim == "verilator" else []

    runner = get_runner(sim)
    passed = failed = 0
    for toplevel, sources, module in BENCHES:
        build_dir = build_root / toplevel
        try:
            runner.build(
                sources=[ROOT / source for source in sources],
                includes=[ROOT / "rtl" / "include"],
                hdl_toplevel=toplevel,
                build_dir=build_dir,
                build_args=build_args,
                waves=False,
            )
            results = runner.test(
                test_module=module,
                hdl_toplevel=toplevel,
                test_dir=HERE,
                build_dir=build_dir,
                results_xml=str(build_dir / "results.xml"),
                seed=SEED,
                waves=False,
            )
            total, errors = get_results(results)
        except Exception as error:  # a bench that cannot build or run counts as one failure
            print(f"{toplevel}: {error}")
            total, errors = 1, 1
        if total == 0:
            total, errors = 1, 1
        passed += total - errors
        failed += errors
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
