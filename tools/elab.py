#!/usr/bin/env python3
import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parent.parent
MESSAGE = re.compile(r"^(Note|Warning|ERROR|Error|FATAL): \[([A-Z]+-\d+)(?:/\w+)?\] (.*)$")
BANNER = re.compile(r"^generated-by: gatesyn ")
# Latches, loops, undriven and multiply driven nets, as gatesyn lint reports them,
# and a combinational block that reads no signal (SV-222). An event-driven
# simulator never runs such a block, so its outputs stay unknown there.
DESIGN_FAULTS = {"SV-222", "SV-227", "SV-248", "LINT-001", "LINT-002"}


def main():
    parser = argparse.ArgumentParser(description="Read the whole design in gatesyn and refuse latches, loops and bad drivers.")
    parser.add_argument("--top", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--clock-gate", required=True)
    parser.add_argument("--build", required=True)
    args = parser.parse_args()

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    log = build / "elab.log"
    filelist = REPO_ROOT / args.filelist
    if shutil.which("gatesyn") is None:
        print("FAIL elab: gatesyn is not on PATH")
        return 1
    if not filelist.is_file():
        print(f"FAIL elab: {args.filelist} is missing")
        return 1

    # The clock gate wrapper is the one intended latch, so it stays a black box
    # and its instances are checked for open inputs only.
    command = [
        "gatesyn", "lint",
        "--top", args.top,
        "--rules", "chip",
        "--no-latches",
        "--blackbox", args.clock_gate,
        "-f", args.filelist,
    ]
    result = subprocess.run(command, cwd=REPO_ROOT, capture_output=True, text=True, errors="replace")
    output = result.stdout + result.stderr
    log.write_text(" ".join(command) + "\n" + output)

    # READ THE REPORT
    faults, other, unparsed = [], [], []
    for line in output.splitlines():
        if not line.strip() or BANNER.match(line):
            continue
        match = MESSAGE.match(line)
        if match:
            level, code, text = match.groups()
            if level.upper() in ("ERROR", "FATAL") or code in DESIGN_FAULTS:
                faults.append(line)
            elif level == "Warning":
                other.append(line)
            continue
        # Lines without a code follow an error and name the offending nets
        if faults:
            faults.append("    " + line.strip())
        else:
            unparsed.append(line)

    for line in other:
        print(f"elab warning: {line}")
    for line in faults:
        print(f"elab: {line}")
    for line in unparsed:
        print(f"elab unparsed: {line}")
    if result.returncode != 0 or faults or unparsed:
        print(f"FAIL elab of {args.top}: status {result.returncode}, {len(faults)} fault lines, {len(unparsed)} unparsed lines, log {log}")
        return 1
    print(f"PASS elab of {args.top}: no latch but {args.clock_gate}, no loop, no undriven or multiply driven net, "
          "no block that reads no signal")
    return 0


if __name__ == "__main__":
    sys.exit(main())
