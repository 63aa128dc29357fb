#!/usr/bin/env python3
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent


def main():
    # Report every model test by name, in the form the test runner reads
    process = subprocess.run(
        [sys.executable, "-m", "pytest", "-q", "-rA", "-p", "no:cacheprovider", str(HERE / "tests")],
        cwd=HERE.parent.parent,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        text=True,
    )
    passed, failed = [], []
    for line in process.stdout.splitlines():
        if line.startswith("PASSED "):
            passed.append(line.split()[1])
        elif line.startswith(("FAILED ", "ERROR ")):
            failed.append(line.split()[1])
    if process.returncode != 0:
        print(process.stdout)
    if process.returncode != 0 and not failed:
        failed.append(f"pytest_exit_{process.returncode}")
    for name in passed:
        print(f"PASSED {name}")
    for name in failed:
        print(f"FAILED {name}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    sys.exit(0 if not failed and passed else 1)


if __name__ == "__main__":
    main()
